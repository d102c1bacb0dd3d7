Protocol models
~~~~~~~~~~~~~~~

Two protocols in this block carry ordering and ownership rules that are easy to get wrong. One is
the line arbitration with its replay buffers, the other the speculative update of market state
with its rollback. Both are checked with small Murphi models, which live in ``model/`` and run
under rumur (Debian package ``rumur``). ``make model`` generates the checkers, compiles them with
``-O2 -mcx16`` and runs each one with a limit of five minutes. It fails when a checker reports an
error, a deadlock, a liveness failure or a cover point that was never hit, and when it runs out of
time.

Each model is cut to the smallest size at which the requests we care about still collide. The
rules below settle what the architecture description leaves open, and they are part of this
specification.
Every counterexample we met calls for a directed test, which is listed with it.

The sections from here to Results check the earlier design, with one epoch open at a time, whose
rules the design with both lines live keeps. The models of the design that carries both lines at
once on the merged stream, which the RTL now builds, are ``tbt_arb_live.m`` and ``tbt_spec_live.m``.
They also run under ``make model`` and are described in `Models of the design with both lines
live`_.

Arbitration model
^^^^^^^^^^^^^^^^^

``tbt_arb.m`` models one channel fed by lines A and B. Each line has a receiver, and each
receiver has a replay buffer with two descriptor slots. The arbiter keeps the expected number,
the frame in flight, the merged stream and the descriptors. An environment publishes frames and
puts a copy of each on each line, good, bad or lost, and the copies on one line arrive in any
order. A bad copy may carry any sequence number, since its sequence field may be the corrupted
part. The gap window is not timed. Its expiry is a step that can happen whenever the window runs.

The units talk only through the messages below. A message takes effect in the step that sends it,
because the arbiter routes a frame in the cycle its sequence field lands and the buffer takes
commands on a fixed-latency port. The order of independent events (arrivals on the two lines,
verdicts, replay ends, slot returns, gap expiry) is free. Every receiver asserts that its state
expects the message, so a message that arrives in the wrong state is an error.

.. list-table:: Arbitration messages
   :header-rows: 1
   :widths: 18 20 62

   * - Message
     - From, to
     - Expected by the receiver when
   * - sequence landed
     - receiver, arbiter
     - the line has no open frame
   * - route (drop, live, store in slot)
     - arbiter, receiver
     - the receiver waits for a route
   * - frame end with verdict
     - receiver, arbiter
     - the line has an open frame
   * - allocate
     - arbiter, buffer
     - the slot holds nothing and nobody reads it
   * - write done
     - arbiter, buffer
     - the slot is being written
   * - replay
     - arbiter, buffer
     - the slot holds the frame the arbiter names, is not freed and is not being read
   * - free
     - arbiter, buffer
     - the slot holds the frame the arbiter names and is not freed yet
   * - replay done
     - buffer, arbiter
     - that slot is on the merged stream and its verdict is known
   * - slot free
     - buffer, arbiter
     - the arbiter no longer holds a descriptor for the slot

.. list-table:: Arbitration checks
   :header-rows: 1
   :widths: 35 65

   * - Property
     - How it is checked
   * - delivery once and in order
     - The extractor side keeps the next frame due. A good verdict on the merged stream must deliver
       exactly that frame, and after a gap the frame the gap moved to.
   * - storage ownership
     - A slot is allocated only when empty and not being read. A receiver writes only its own slot
       and a replay reads only its own slot. Descriptor and slot always name the same frame.
   * - descriptors
     - No line holds two copies of one number, and no copy is held behind the expected number.
   * - no deadlock
     - From every reachable state a quiescent state can be reached (nothing on the wires, no open
       frame, no descriptor, every slot free). A state with no enabled rule is a deadlock.

The model publishes three frames and starts the expected number at 3, so the 2-bit number wraps
at the first advance. Three frames are the fewest in which one line holds a slot for a replay that
is still reading, a second slot for an ahead copy, and receives a third copy that finds no slot.
It also publishes a frame only while it is at most one ahead of the expected number, and drops a
copy from the wire once it is more than two behind, so that the 2-bit compare sees what the 32-bit
compare sees.

The model leaves out the second channel, which shares the buffers in the design, the silence
window and the stale flag, the host, the 256-byte pages (a frame takes one slot) and the data rate
of a replay. A tie between the lines is covered because both orders of two arrivals are explored.

Speculation pipeline model
^^^^^^^^^^^^^^^^^^^^^^^^^^

``tbt_spec.m`` models one pair of instruments X (leg A) and Y (leg B) and is stepped one clock
cycle at a time. It has the book row of X, the pair row with both leg mirrors, the pair flops
(trigger state and action flag in two slots with a committed pointer and a speculative flag, plus
the halt flag), a two-entry order queue, the order whose header is being built, the order on the
wire and one session's snd_nxt. Each cycle it chooses what enters the lane (a price on X or Y, a
late size of the last X message, a host command, or nothing), whether the open frame's verdict
arrives and whether it is good, the decision or the risk result, and one event of the order port
(start, FCS left, or kill). A token and a port event never share a cycle, because neither reads
what the other writes.

We shortened the pipeline to four stages and kept the distances that make requests collide.

.. list-table:: Model stages
   :header-rows: 1
   :widths: 10 50 40

   * - Stage
     - Work in the model
     - In the design
   * - 1
     - book read of X, forwarded from the writes in stages 2 and 3, newest first
     - book read and merge
   * - 2
     - pair row read, forwarded from the write in stage 3
     - pair row read and operand select
   * - 3
     - book write, pair row write, decision on the pair flops, host command
     - mirror write stage, and the decision after the math
   * - 4
     - risk result, two leg orders into the queue or the action undone
     - risk gate
   * - port
     - queue, header build with its sequence number, wire, FCS left or abort
     - order builder and transmit

Two book writes are in flight at every read, so forwarding must pick the newer. The eleven
cycles of math between the pair row read and the decision are cut to one, which is safe for the
flops because they are read and written in one cycle and an action in flight blocks the next
decision. The verdict that the receive MAC registers in cycle F+1 is applied at the end of the
model cycle in which it arrives, and the next cycle reads the committed state, as cycle F+2 does
in the design.

.. list-table:: Speculation checks
   :header-rows: 1
   :widths: 35 65

   * - Property
     - How it is checked
   * - rollback
     - A reference copy of the committed state follows every committed write. After a bad verdict
       the book row, the pair row (in-flight writes included) and the pair flops must equal it, no
       order of the bad frame may remain, and the next sequence number must follow the orders still
       in use.
   * - no read of a squashed write
     - A reference copy of the latest state follows every write in message order. Every book read,
       pair row read and decision must see it.
   * - one action per pair
     - Every queued, built and sent order belongs to the newest action, and the action flag is set
       exactly while an action is in flight.
   * - snd_nxt
     - An order leaves with exactly the committed snd_nxt, which then advances by one, and the
       numbers in use are always contiguous.
   * - late writes
     - A write of a closed epoch never finds a speculative copy in its entry.
   * - no deadlock
     - From every reachable state, a state with no open frame, an empty pipeline and no order can
       be reached.

The model leaves out verify mode, shadow and lead-leg-only modes (every action sends both legs),
cooldown and pending deadlines with their timeout, positions and token buckets, parameter banks
and swaps, parity, the book row of Y and the other lanes. Host frames on the order port appear
only as a delay before an order starts. Prices and sizes are one bit wide, which is enough because
every value that a stale read could return differs from the right one on some explored path.

Rules settled by the models
^^^^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table:: Arbitration rules
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Statement
   * - A1
     - A frame's sequence number counts only once its own verdict is good. Until then a bad frame is
       routed like any other, so a corrupted number can make it the winner, a standby or a held
       copy, and it is never delivered.
   * - A2
     - A copy whose number is already held or in flight from the same line is dropped. Only a
       corrupted frame can cause this, because a line carries each number once.
   * - A3
     - A copy of the expected number that arrives while another copy is in flight, or held on the
       other line, is stored as the standby.
   * - A4
     - A winner that finds the merged stream busy with a replay whose epoch has already closed is
       stored and goes next.
   * - A5
     - A held frame may start its replay before its own verdict. The replay follows the write, the
       verdict comes from the receiver when the FCS passes, and the replay ends after it.
   * - A6
     - A replay whose verdict is already good may close its epoch when it starts or after its last
       beat. Both pass the checks. Closing at the start advances the expected
       number and frees the descriptor at once, while the slot stays busy until the read ends.
   * - A7
     - A freed descriptor leaves every compare at once. Its slot returns to the free list only
       after the slot's write and its replay have both ended.
   * - A8
     - Every held frame is freed at its own bad verdict, whatever its role.
   * - A9
     - The gap window runs while no copy of the expected number is in flight or held. On expiry
       the expected number moves only to a held frame whose own verdict is known good. A frame
       whose verdict is still pending is never a target, and without a target the gap waits with
       no event. With 2-bit numbers there is only one ahead distance, so the model cannot tell
       waiting for the nearest pending frame from skipping to a farther good one. The RTL waits
       for the nearest, which never skips a frame that may still prove good.
   * - A10
     - A copy that finds no free slot on its line is dropped and counted. The gap is declared early
       only if its window is running and a good ahead copy is held.
   * - A11
     - Whenever the expected number advances or the frame in flight fails, all descriptors are
       compared in one step and copies now behind are freed. When two held copies of the expected
       number wait, either may go first and the other stays as the standby. Both orders are
       checked, so the RTL takes the first arrival, and A on a tie.

.. list-table:: Speculation rules
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Statement
   * - S1
     - Every item in flight (token, action, queued order, order being built, order on the wire)
       knows whether its own epoch is still open. Its writes pick their slot from that, never from
       whether some epoch is open now. Epoch tags compared with the open epoch must be wide enough
       that no closed epoch still held in a stage or in the order queue can alias the open one.
   * - S2
     - Size writes travel in stream order behind their price and through the same write stage. A
       late write therefore lands before the next epoch's first write to the row, and it goes to
       the committed slot only.
   * - S3
     - A late risk result goes to the committed slot only. The open epoch cannot have written the
       pair's flops then, because the action in flight blocks its decisions.
   * - S4
     - The pair flops are read and written in the decision cycle. A decision does not see a risk
       result of the same cycle, and it triggers only if the action flag is clear.
   * - S5
     - Host commands write both slots, each from its own value, and never change the action flag.
       When a host command and a risk result land in one cycle, the risk result is applied first
       and the host command wins the state field.
   * - S6
     - The action flag is set by the decision and cleared by a risk failure in the failing item's
       slot. When the action's last order leaves the port or is dropped by kill, the flag clears
       in both slots. A bad verdict removes a speculative action with the rest of the speculative
       state.
   * - S7
     - An order whose last FCS byte leaves in the cycle of a bad verdict stands.
   * - S8
     - A standing order halts its pair through the halt flag, which lies outside the two slots, so
       the rollback of the same verdict keeps it. Only clear halt resets it.
   * - S9
     - An order takes its sequence number when its header is built, and that number is the
       committed snd_nxt plus the orders built and not yet sent. snd_nxt commits when the FCS
       leaves. A bad verdict that aborts the order on the wire and drops the one being built
       returns the next number to the committed value plus the orders still in use.
   * - S10
     - Kill drops the queued orders and the one whose header is being built, and returns its
       sequence number. The order on the wire finishes and commits.
   * - S11
     - A token that enters in the cycle its epoch closes good is committed, and one that enters in
       the cycle its epoch closes bad is dropped. The next frame's first token enters no earlier
       than the cycle after the verdict has been applied.

Counterexamples and directed tests
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The first row came up while we wrote the arbitration model. For each of the others we ran the
model once with the rule replaced by the obvious alternative, and the row is what the checker
reported. The other failures we met on the way were errors in the models themselves.

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Counterexample
     - Rule
     - Directed test
   * - A bad frame whose corrupted sequence field read as the expected number became the winner
       and went live, which broke our first invariant that the frame in flight is the expected
       one.
     - A1
     - With N expected and nothing in flight, line A sends a frame whose sequence field is
       corrupted to N and whose FCS is bad, and line B sends a good N during it. N must be
       delivered once, from B's standby after A's verdict, with no gap event.
   * - The gap window expired while the only held ahead copy was a bad frame with a corrupted
       field and its verdict still pending. The expected number moved to a number nobody had
       sent. With 32-bit numbers such a jump leaves every real frame behind, and the channel
       discards them all.
     - A9
     - With a short gap window and N lost on both lines, line A sends a long frame whose sequence
       field is corrupted to N+1 and whose FCS is bad. The window must expire before its FCS
       without a gap event. After a good N+1 on line B there must be one gap event and N+1 must be
       delivered once.
   * - A held ahead copy kept after its bad verdict became the gap target. Its number was the
       corrupted part, so the expected number again moved to a number nobody had sent.
     - A8
     - With N lost on both lines, line A sends N+1 with a bad FCS and line B sends a good N+1 later.
       A's copy must be freed at its verdict and never replayed, and the gap must go to B's copy.
   * - A standby copy found both slots of its line still draining. The early gap moved the
       expected number past the frame that was live on the other line, whose good verdict then
       delivered it out of order.
     - A10
     - With two descriptor slots, fill line A's slots while N is live from line B, then send A's
       copy of N. It must be dropped and counted, no gap may be declared, and N must be delivered
       once.
   * - A replay whose verdict was already good freed its descriptor at its start. The slot
       returned to the free list while the replay still read it, and a new arrival could overwrite
       it.
     - A7
     - With two descriptor slots, let a gap release a good held frame from line B while B's next
       two frames arrive back to back. The replayed payload must reach the extractor intact, and
       the new frames must be stored in the other slot or dropped.
   * - The late size write of a frame that had closed good landed after the next frame had opened.
       The write went to the speculative slot, and the next frame's bad verdict threw it away.
     - S1
     - Replay frame K, whose last message ends with its size field, back to back with frame K+1,
       which updates the same instrument and has a bad FCS. After K+1 is rolled back the book
       must hold K's size.
   * - Kill dropped both queued legs of an action taken by the open epoch. The action flag was
       cleared in the committed slot only, the good verdict swapped in the speculative slot with
       the flag still set, and the pair never traded again.
     - S6
     - In cut-through mode, kill while both legs of an action from the open frame are queued, then
       let the frame end good and release kill. The next crossing message must trigger. Repeat
       with both legs leaving the port before the frame's FCS.
   * - With the action flag cleared at the risk pass, a host confirm-fill that came while the
       entry's two legs were still queued let the next message decide an exit, and the pair had
       two actions in flight.
     - S6
     - Hold the order port with a long host frame, let an entry pass risk so that both legs wait
       in the queue, send CONFIRM_FILL, then a message that crosses the exit threshold. No exit
       may be decided until both entry legs have left the port.
   * - A host command written to the committed slot only was missed by the open epoch, whose
       decision read the speculative slot, and the good verdict would have dropped it. This is the
       design review's DR-7, found again by the model.
     - S5
     - The confirm-fill test of DR-7, followed by a good and by a bad verdict.

Some alternatives passed the checks, so those rules stand as choices rather than fixes. A replay
whose verdict is already good may close its epoch at either end (A6). Kill may also abort the order
on the wire without breaking any property, and we let it finish (S10). A late risk result written
into both slots is also correct, but it is never needed (S3).

Results
^^^^^^^

The figures come from ``make model`` on an 8-core machine that other jobs shared at the time, so
the run times are only a guide. Every cover point in both models was hit.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Model
     - States
     - Run time
     - Checks
   * - ``tbt_arb.m``
     - 743,795
     - 22 s
     - 6 invariants, liveness, 10 cover points
   * - ``tbt_spec.m``
     - 909,344
     - 145 s
     - 3 invariants, liveness, 13 cover points

To see that the checks can fail, we ran ``make model`` once on temporary copies with a deliberate
fault in each model. In ``tbt_arb.m`` a freed slot returned to the free list while its replay was
still reading, and the checker stopped on the invariant that a replay reads only its own slot. In
``tbt_spec.m`` the book read forwarded the older of two in-flight writes, and the checker stopped
on a book read that saw a wrong value. Both runs failed ``make model``, and neither copy was kept.

Models of the design with both lines live
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The merged stream carries three frame contexts (live A, live B and buffer), so a winner on one line
never waits for a frame on the other. Every frame on the merged stream takes an epoch id from a
pool of four, and a decision carries a dependency mask over the pool. The two models below were
written and checked before the RTL of this design. The RTL refines them in places that the unit
sections state (the line arbiter decides a live start at a frame's first word and can withdraw a
tentative frame, which the arbitration model does not cover).

Arbitration with both lines live
""""""""""""""""""""""""""""""""

``tbt_arb_live.m`` extends the arbitration model to two channels (X and Y) on lines A and B, and to
three in a second build. The arbiter keeps per channel the expected number, the frame in flight and
its verdict, and per line the two descriptor slots, which the channels share. The merged stream is
three context records, each holding the channel, the frame and the epoch id of what it carries. An
epoch pool of four ids hands out the lowest free id. The messages are those of the arbitration
model, plus one more.

.. list-table:: Added arbitration message
   :header-rows: 1
   :widths: 18 20 62

   * - Message
     - From, to
     - Expected by the receiver when
   * - verdict broadcast (good mask, bad mask)
     - arbiter, every state unit
     - every frame named has its verdict, a good verdict of a replay has its last beat behind it,
       and its id is held by exactly that frame

A winner goes live in its own line's context when its channel is not busy and no copy of its
number is held. A channel is busy from the cycle its frame starts on a context until its verdict
has been broadcast and its last beat has left the context. Otherwise the winner is stored, as a
standby or behind its channel's frame. The buffer context takes the next frame of any channel that
is not busy, one frame at a time. A replay whose verdict is already good delivers its frame and
advances the expected number at its start and takes no id, but its channel stays busy until its
last beat. The verdict broadcast step may apply any set of ready verdicts at once, and each channel
named in it is re-sorted in the same step. When a line finds no free slot, any channel with a held
ahead frame on that line may take the early gap, which includes the owner of the oldest one.

.. list-table:: Added arbitration checks
   :header-rows: 1
   :widths: 35 65

   * - Property
     - How it is checked
   * - one open frame per channel
     - No two contexts carry one channel, and a context that carries a channel with a frame in
       flight carries that frame.
   * - epoch ids
     - No two frames in flight hold one id, an id is taken exactly while a frame in flight holds it,
       and every open context carries its frame's id.
   * - live winner never waits
     - At every landing, a copy of the expected number whose channel is not busy and has no held
       copy must go live.

The checks of the arbitration model (delivery once and in order per channel, storage ownership,
descriptors, no deadlock) are kept, each taken per channel.

In the main build, channel X publishes two frames and Y one, both starting at number 3, so X's
number wraps at its first advance. Y never sends a bad copy. With two frames on each channel the
model passed 19 million states in ten minutes without finishing. With one frame on Y, whose bad
copies carried their own number, it finished at 4.6 million states in 929 s on the loaded machine.
Y's bad copies add nothing that X's do not already exercise, because a bad verdict takes the same
path on every channel. Two channels fill at most two contexts at once.

The three-channel build (``make model`` sets ``CHANNEL_COUNT`` to 3 and ``FRAME_COUNT`` to 1) adds
channel Z, whose one frame is bad on line A and good on line B. Z's standby then replays on the
buffer context while X and Y are live, and three ids are held at once. Every channel has a single
frame there, so no winner can be stored behind its own channel's replay and no early gap can go to
another channel, and the build drops those two cover points. The cover point for three busy contexts
counts only in this build. With two frames on X as well, the three-channel model passed 25 million
states in seven minutes without finishing.

Besides what the arbitration model leaves out, both builds leave out the data rate of the contexts,
so the buffer context's yield to a live winner appears only as a free order of steps. They also
leave out the host's write of the expected number and the rule that re-sorts one channel a
cycle.

The line arbiter's RTL follows these rules with three refinements that the model does not show.
The RTL decides at a frame's first word whether it starts live, because a lane-4 start lands the
sequence field one word later and a live context carries 8 bytes a cycle, so it cannot catch up.
A frame whose channel is busy at its first word is stored even when the channel frees before its
landing, which with the usual header is the same cycle or the next. The model's check that a live
winner never waits takes the state at the landing, so it allows those frames to go live. A frame
started live that is not the winner at its landing is withdrawn, and its id is broadcast in the bad
mask. The model has no step between a frame's start and its landing, so neither the withdrawal nor
its id is modelled. A replay known good takes no id, as A13 says, but its channel advances after its
last part rather than at its start, which is the other choice of A6. The model checks only the
start choice with both lines live. We did not change the model or run it again for these.

Speculation with two open frames
""""""""""""""""""""""""""""""""

``tbt_spec_live.m`` is stepped one cycle at a time like the speculation model. It has one pair whose
legs are instrument X of channel X and instrument Y of channel Y, so a frame of each channel can be
open on it at once. It holds one leg mirror entry per leg (two slots, committed pointer, flag and
writer id), the pair's trigger state as the committed version plus up to two speculative versions
with their masks, the halt flag, a one-entry order queue, the order being built, the order on the
wire, snd_nxt and the mask of the orders that left before their frames closed. Each cycle it chooses
what enters the lane (a price on X or Y, a host command, the timeout scan, or nothing), a verdict
for each open frame (none, good or bad), the decision or the risk result, and one event of the order
port. Channel X runs cut-through and channel Y verify.

The pipeline has three stages. Stage 1 reads the other leg's mirror, forwarded from the write in
stage 2. Stage 2 writes the message's own leg mirror, and makes the decision from the newest pair
version. Stage 3 is the risk result. The message's mask is its own id, the writer's id of the
mirror it read when that entry is flagged or the forwarded write is open, and the newest version's
mask at the decision.

We check rollback against reference worlds. For each set of open frames (none, X, Y, both) the model
keeps the pair state as it would be had only the closed frames and the frames of that set been
received, with everything that read another frame left out. A write that depends on a set of
frames goes into every world that contains that set, and a write to every version goes into every
world. A bad verdict keeps only the worlds without the bad frame, and a good one keeps the worlds
with it. The reference tracks which open frames each value came from by channel, not by id, so a
mask that names the wrong frame is found.

.. list-table:: Checks of the two-frame speculation model
   :header-rows: 1
   :widths: 35 65

   * - Property
     - How it is checked
   * - rollback
     - After every verdict, the mirror and pair state seen in each world (the newest version whose
       mask lies within it, and a flagged mirror slot only when its writer lies within it) equal
       that world's reference.
   * - masks
     - Every mirror read returns the reference value, and the message's mask names exactly the
       open frames that the reference says it read. A decision reads the reference state of the
       newest world, with the same set of frames. No mask anywhere names a free id.
   * - versions
     - At most two speculative versions, the older mask a strict subset of the newer, none empty.
   * - orders
     - At most one action of the pair in flight, the action flag of the newest version and of the
       newest world set exactly while one is, snd_nxt contiguous, and a verify-mode order leaves
       the queue only with an empty mask.
   * - no deadlock
     - From every reachable state a state with no open frame, an empty pipeline and no order can
       be reached.

The model leaves out the book rows, late size writes, the second leg of each action, the host
commands other than confirm fill and clear halt, verify mode on channel X and cut-through on
channel Y, and host commands in the cycle of a verdict. A frame of channel X has at most two
messages and one of channel Y only one. The book keeps one open writer per row in this design too,
so the speculation model above still covers its forwarding and late writes. Both legs of an action
carry one mask, so the second leg adds no case to the mask rules. Two ids of the pool are enough,
because two channels never hold more than two at once and the lowest free id is reissued at once.
Like the speculation model, it also leaves out shadow and lead-leg-only modes, cooldown, positions
and token buckets, parameter banks and swaps, parity, the other lanes and the order port's host
frames, and a token and a port event never share a cycle.

Rules for the design with both lines live
"""""""""""""""""""""""""""""""""""""""""

These rules come on top of those above. A12 takes the place of A4, A13 narrows A6, and S14 takes
the place of the width rule in S1.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Rule
     - Statement
   * - A12
     - A winner goes live in its own line's context unless its channel is busy or a copy of its
       number is held. A channel is busy from its frame's first beat until the frame's verdict has
       been broadcast and its last beat has left its context. Nothing on the other line or on the
       buffer context holds a winner back.
   * - A13
     - A replay whose verdict is already good delivers its frame at its start and takes no epoch
       id, and its beats are marked committed. Its channel stays busy until the last beat.
   * - A14
     - An epoch id returns to the pool when its verdict has been broadcast, never when the frame
       ends or its verdict arrives. Any free id may be given out.
   * - A15
     - Verdicts that are ready in one cycle are broadcast together as a good and a bad mask, and the
       re-sort of every channel named follows as in A11.
   * - A16
     - The buffer context carries one frame at a time and starts a held frame only for a channel
       that is not busy.
   * - A17
     - When a line has no free slot, the early gap of A10 goes to the channel that owns the line's
       oldest held ahead frame, which can be a channel other than the dropped copy's.
   * - S12
     - A message carries its own epoch for its own row writes and a dependency mask for its
       decision. A bad verdict squashes the messages of the bad frame. A message that only read
       the bad frame keeps its own row writes and loses its decision, which is not made again.
   * - S13
     - Each leg mirror is an entry of its own with its flag and writer id, so it has one open
       writer. A read of the other leg's mirror adds the writer's id to the mask when the entry is
       flagged or the forwarded write's epoch is open.
   * - S14
     - A good verdict clears its id's bit in every mask (messages, actions, versions, queued orders,
       the order being built, the order on the wire and the mask of standing orders) in the cycle it
       is applied, so a reissued id never names an older frame.
   * - S15
     - A decision whose mask equals the newest version's overwrites that version, and one with a
       larger mask adds a version. Two speculative versions are enough for two open frames.
   * - S16
     - Risk results, host commands, the timeout scan and the end of an action write the committed
       version and every speculative one, each from its own value.
   * - S17
     - When verdicts meet in one cycle, everything whose mask meets the bad mask is dropped first,
       then the good bits are cleared. A version whose mask becomes empty becomes the committed one,
       and of two versions left with equal masks the newer is kept.
   * - S18
     - A bad verdict drops the queued orders and the order being built whose masks meet the bad
       mask, and aborts such an order on the wire. An order whose FCS leaves while its mask is not
       empty stands, and its pair is halted when any id of that mask later turns bad.
   * - S19
     - An order in verify mode starts only when its mask is empty, so it waits for the good verdict
       of every frame in it, whichever channel the frame belongs to.

Counterexamples and directed tests for both lines live
""""""""""""""""""""""""""""""""""""""""""""""""""""""

The first row came up in the first run of the speculation model. For each of the others we ran the
model once with the rule replaced by the obvious alternative. A risk failure written only into the
newest version also passed every check, because an older version never holds the action (S16 stands
as a choice).

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Counterexample
     - Rule
     - Directed test
   * - A Y message read X's mirror through forwarding, one cycle behind an X message, and X's frame
       then failed. Squashing the whole Y message dropped its own write of leg Y, so the pair row
       lost a price of a good frame.
     - S12
     - Line A carries a frame of channel X with a message on leg X of pair P, and line B a frame of
       channel Y whose message on leg Y of P reaches the lane one cycle later. X's FCS is bad and
       Y's good. The next message on leg X must compute its z from Y's new price, and the Y message
       must not trigger.
   * - With the current design's rule, a winner of X on line B was stored because line A's frame
       of Y was live, and its messages missed the fixed latency. This is the design review's
       DR-15.
     - A12
     - Line A streams a 1,500-byte datagram of channel Y while the first copy of channel X's next
       frame lands on line B 10 cycles later. X's frame must go live and its order start in cycle
       26. The unit test is ``tbt_line_arb_a12_other_line_live``.
   * - A channel counted as free once its replay's epoch had closed at the start. The next frame
       of the channel went live beside the replay, so two frames of one channel were open and their
       messages interleaved.
     - A12, A13
     - With N-1 of channel X live on line A, line B holds N, whose verdict is good before N-1 ends.
       When N-1 closes good, N replays from B's buffer, and N+1 lands on line A during the replay.
       N+1 must be stored and delivered after N's last beat, and every message of N must reach the
       extractor before any of N+1. The unit test is ``tbt_line_arb_a12_a13_wait_behind_replay``.
   * - The id of a live frame returned to the pool when the frame ended. The first copy of Y's
       frame then went live before that verdict was broadcast, and took the same id.
     - A14
     - Channel X's frame N is replayed while it still arrives, and its good verdict comes before
       the last replay beat is taken (hold ``ext_arb_ready`` low). In that window the first copy
       of a Y frame lands on the other line. Its epoch id must differ from N's, N's verdict must be
       broadcast after its last beat, and both frames must be delivered once. The unit test is
       ``tbt_line_arb_a14_id_after_last_part``.
   * - A good verdict left its id's bit in a mask. The id was reissued to the next frame of X, whose
       bad verdict then dropped state and an action of the closed frame.
     - S14
     - Hold the order port with a long host frame. Frame N of X triggers pair P and closes good
       while P's order waits. Frame N+1 of X, which takes the same id, fails its FCS. The order of
       N must be sent with the next sequence number and P must stay in ENTRY_PENDING.
   * - A decision with a larger mask overwrote the newest version. When the Y frame in the larger
       mask failed, X's own state went with it.
     - S15
     - A message of X's open frame triggers P's entry and the host confirms the fill. A message
       of Y, whose frame is also open, reads that state and triggers P's exit. Y's FCS fails and
       then X's frame closes good. P must be LONG, and the exit's order must be dropped or
       aborted.

Results for both lines live
"""""""""""""""""""""""""""

The figures come from ``make model`` on the same 8-core machine, which other jobs loaded heavily at
the time, so the run times are only a guide. Every cover point was hit.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Model
     - States
     - Run time
     - Checks
   * - ``tbt_arb_live.m``
     - 1,242,660
     - 89 s
     - 8 invariants, liveness, 6 cover points
   * - ``tbt_arb_live.m``, three channels
     - 343,978
     - 30 s
     - 8 invariants, liveness, 5 cover points
   * - ``tbt_spec_live.m``
     - 254,872
     - 131 s
     - 7 invariants, liveness, 10 cover points
