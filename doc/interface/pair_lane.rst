Pair lanes
~~~~~~~~~~

Four lanes evaluate the pairs. Pair p lives in lane p mod 4 at row p div 4, so each lane has 64 rows
(``NUM_ROWS``, smaller in the formal builds). A message whose instrument is a leg of a pair in a lane
reaches that lane in cycle 8 on ``book_lane_msg``. The lane updates its copy of the leg's prices,
computes the residual r and the z-score exactly, compares z with the pair's thresholds, runs the
pair's trigger state machine and, when the pair must trade, hands the risk gate an action in cycle
21. Every message takes exactly 13 cycles through the lane, whatever it carries and whether or not it
acts. An early message (``early`` set) arrives in cycle 7 and leaves in cycle 20, and the lane only
passes the bit on to its action. Messages can follow each other in consecutive cycles, from either
line and any channel. The book also sends refresh records on the same port when the host moves a
leg to another instrument (see Leg remaps). They take the same path and make no decision.

Each lane keeps three RAMs, all ``tbt_ram_1r1w``: the leg mirrors (both legs' prices in two slots per
row), the parameters (two banks per row) and the leg limits (one RAM per leg). The trigger state of
every pair is held in flops.

Since both feed lines are live at once, two frames can be open on one pair, one for each leg's
channel. We therefore keep the speculative state per writer. Each leg mirror entry has its own
open writer, and the trigger state is a committed version plus up to two speculative versions.
Every message, decision and action carries a dependency mask over the epoch pool, and every record
applies the verdict masks in the cycle they are shown (see Dependencies).

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 6 68

   * - Port
     - Dir
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronized active-low reset.
   * - ``host_req``, ``host_rsp``
     - in, out
     - Host window WIN_LANE (see Host window).
   * - ``evt``, ``evt_valid``, ``evt_ready``, ``evt_drop``
     - out, out, in, out
     - Events (see Events).
   * - ``book_lane_msg``
     - in
     - The message in cycle 8 (cycle 7 when ``early`` is set). It is used when ``valid`` and
       ``slot.valid`` are set and the slot's row is below ``NUM_ROWS``. ``epoch`` and ``open`` name
       the message's own frame.
   * - ``book_lane_limit``
     - in
     - Limit update for one row and leg.
   * - ``book_lane_remap``
     - in
     - A leg whose instrument changes (valid, row, leg). See Leg remaps.
   * - ``arb_all_verdict``
     - in
     - Good and bad masks over the epoch pool, applied in the cycle they are shown.
   * - ``arb_all_chan_status[4]``
     - in
     - Stale and gap status per channel, sampled in cycle 19 for the decision in cycle 20.
   * - ``risk_lane_result``
     - in
     - Pass or fail of the lane's action in cycle 23, with the action's dependency mask. The gate
       clears good ids from it as they come, like every record, since the lane matches it against
       its versions' masks.
   * - ``risk_lane_pos``
     - in
     - Committed positions of the pair's legs, in cycle 19.
   * - ``ord_all_queue[16]``
     - in
     - The order queue, sampled in cycle 19 for the position and in cycle 20 for the pair's own
       orders.
   * - ``ord_lane_halt_valid``, ``ord_lane_halt_pair``
     - in
     - Halt request for a pair. The lane takes it when the pair is one of its own.
   * - ``lane_risk_action``
     - out
     - The action in cycle 21, registered, with ``early``, ``replay`` and ``dep``.
   * - ``lane_risk_pos_rd``
     - out
     - Position read request (valid and row) in cycle 18, registered.
   * - ``lane_time_parity``
     - out
     - One-cycle pulse, registered, in cycle 11 of every message that met a parity error. The
       statistics unit counts it.

The module is ``tbt_pair_lane #(LANE, NUM_ROWS, CYCLE_START)``. ``CYCLE_START`` is the value the
lane's 32-bit cycle count takes at reset (0 in the block). The unit testbench starts it 4,096 cycles
before its wrap so that every test runs across the wrap.

Pipeline
^^^^^^^^

A message is followed cycle by cycle below. Cycle numbers are those of the main path, so the message
is on ``book_lane_msg`` in cycle 8. An early message is one cycle ahead all the way.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 8
     - The row's mirror word, its parameters in the bank that is active now, and both leg limits
       are read. The message takes the bank here and keeps it to the end.
   * - 9
     - The message's leg is merged into the mirror and written back. The other leg's writer joins
       the message's mask. Leg prices in half ticks are selected.
   * - 10 to 14
     - r = P_A * 2^24 - beta * P_B - mu. In cycle 10 the selected sides of both legs are tested for
       zero.
   * - 15 to 18
     - z = r * (1/sigma). The position read is requested in cycle 18.
   * - 19
     - Exact compares of z with the thresholds, the reported z, the position sample, and the
       cooldown compare of the pair's deadlines.
   * - 20
     - Decision on the newest trigger-state version, its write-back and the choice of the two leg
       orders.
   * - 21
     - ``lane_risk_action`` shows the action, when there is one.
   * - 23
     - ``risk_lane_result`` returns the gate's answer and updates the pair.

Dependencies
^^^^^^^^^^^^

A message carries its own frame's ``epoch`` and ``open``. Its mask (``dep``) starts with its own id
when ``open`` is set. In cycle 9 it gains the writer's id of the other leg's mirror entry when that
entry is flagged, and in cycle 20 the mask of the trigger-state version the decision reads. The
action carries the result as ``dep``. A pair's legs belong to at most two channels, each with at
most one open frame, so a mask holds two ids at most.

Every stage applies the verdict masks in the cycle they are shown:

* Good ids leave the mask, and a message whose own id turns good writes the committed state from
  then on.
* A message whose own id turns bad in cycle 8 or 9, up to its mirror write, is squashed and
  writes nothing.
* A message whose mask meets the bad mask later, or whose mask meets it through the other leg or
  the version it read, keeps its own mirror write and loses its decision and its trigger-state
  write. The decision is not made again.

A bad verdict that comes after the action has left is for the gate to act on. The lane then finds
the action's version gone with the frame, so the risk result of that action changes nothing.

For example, a message of frame X (id 1) on leg A and, one cycle behind it, a message of frame Y
(id 2) on leg B of the same pair reach the lane. The Y message reads X's leg A by forwarding, so its
mask is 0110. If X turns bad and Y good before cycle 20 of the Y message, leg B keeps Y's prices
and the pair does not act on the Y message. The next leg A message computes z from Y's leg B.

Leg mirrors
^^^^^^^^^^^

Each row holds, for both legs, the last message seen on that leg: instrument, session, channel, the
inhibit bit, bid and ask, their sum (added up in cycle 8) and a parity bit. Each leg has two slots
of this in the row's RAM word. In flops, each row and leg has a committed pointer, a speculative
flag and the epoch id of its open writer, like a book row. The view of a leg is its speculative slot
while its flag is set and its committed slot otherwise. Since an instrument belongs to one channel
and a channel has one open frame, a leg has at most one open writer.

In cycle 9 the message's own leg replaces that leg in the view and only that leg is written back:

* to its speculative slot, setting the leg's flag and writer id, when the message is open,
* to its committed slot when it is not. While the leg's flag is set, the message's leg is also
  written into the speculative slot, so it survives either verdict of the open writer.

A good verdict moves the pointer of every flagged leg whose writer is in the good mask to the
speculative slot and clears the flag. A bad verdict clears the flag of every leg whose writer is in
the bad mask. The other leg of the row keeps its own state, so a bad frame on one leg never rolls
back the other. A message one cycle behind another on the same row gets the newer word by
forwarding, so both legs of one datagram, or two frames on two lines, can update one pair back to
back. The flags and writer ids are flops and are always current. Farther apart, the RAM already
holds the newer word.

A row that was never written (after reset, or after the host's MIRROR_RESET) reads with both legs
absent. A leg whose parity fails reads as absent and raises EVT_PARITY, unless the message replaces
that leg itself. The next message on that leg writes it again with good parity. A leg is also
absent while a side that its price select uses is zero: the bid for PRICE_SEL_BID, the ask for
PRICE_SEL_ASK, and either side for PRICE_SEL_MID. A leg moved to an instrument that was never quoted,
or quoted on one side after its book row was cleared, is therefore absent. While either leg is
absent, z is not valid and the pair does not act.

Math
^^^^

P is a leg price in half ticks, chosen per leg by the parameter bank: 2 * bid, 2 * ask or bid + ask
(33 bits). With beta in signed Q8.24 (32 bits) and mu signed with 24 fraction bits (48 bits), the
residual is exact in 66 bits with 24 fraction bits:

   r = P_A * 2^24 - beta * P_B - mu

Then z is exact in 98 bits with 40 fraction bits, using the host's unsigned Q16.16 reciprocal of
sigma:

   z_exact = r * recip

The thresholds entry, exit and hysteresis are unsigned Q8.16 (24 bits). They are shifted to 40
fraction bits and compared with z_exact exactly:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Compare
     - Meaning
   * - z >= entry
     - Short entry level reached.
   * - z <= -entry
     - Long entry level reached.
   * - z >= -exit
     - A long position may exit.
   * - z <= exit
     - A short position may exit.
   * - -(entry - hysteresis) < z < entry - hysteresis
     - Rearm window. It is empty when hysteresis is not below entry.

Only the reported z is rounded. It is z in signed Q8.16 (24 bits), rounded to the nearest step of
2^-16 with ties away from zero, so it is within 2^-17 of the exact value. When the rounded value lies
outside -128 to 128 - 2^-16, the report saturates to 0x7FFFFF or 0x800000 and ``z_saturated`` is set.
The decision always uses the exact compares.

For example, with beta = 1.0, mu = 0, recip = 1.0 and both legs priced at mid, a leg A quote of
1001/1003 against a leg B quote of 1000/1002 gives P_A = 2004, P_B = 2002 and z = 2.0, which the
report shows as 0x020000. A z of -0.5 - 2^-17 exactly reports as -0.5 - 2^-16 (0xFF7FFF).

Trigger state machine
^^^^^^^^^^^^^^^^^^^^^

Every pair has a state (FLAT, ENTRY_PENDING, LONG, SHORT, EXIT_PENDING, HALTED), a direction bit, an
armed flag, a halt flag, an action-in-flight flag and one deadline with its active bit. The deadline
is the cooldown end in FLAT and the pending timeout in the two pending states. The pair is HALTED
whenever its halt flag is set, whatever its stored state, and CLEAR_HALT returns it to FLAT.

All of it is kept in flops as versions. Version 0 is the committed state. Up to two speculative
versions follow, each with the mask of open frames it depends on, and the newer mask is a strict
superset of the older one. The newest version is the pair's view.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Event
     - Versions
   * - Decision write
     - The decision reads the newest version, so its mask contains that version's mask. When the
       two masks are equal, the write replaces the newest version. When the decision's mask is
       larger, the write adds a version with that mask. A mask has two ids at most, so a third
       speculative version is never needed. A leg moved to another channel holds its pair until
       the frames it depended on have closed (see Leg remaps), so no decision meets a third id.
   * - Bad verdict
     - Every version whose mask holds a bad id is dropped.
   * - Good verdict
     - Good ids leave every mask. The newest version whose mask becomes empty becomes the committed
       one, with the versions older than it. Of two versions left with equal masks, the newer is
       kept.
   * - Both in one cycle
     - The bad mask is applied first, then the good one.
   * - Risk result
     - Written into every version that holds the action: its mask contains the result's ``dep``
       and its action flag is set. Each version is updated from its own value.
   * - Host command, halt, timeout scan
     - Written into every version, each from its own value.

For example, frame X (id 1) enters long in version 1 with mask 0010, the gate passes it and the host
confirms the fill, so version 1 is LONG while version 0 is still FLAT. A message of frame Y (id 2)
reads version 1 and exits, which adds version 2 with mask 0110 in EXIT_PENDING. When Y turns bad,
version 2 is dropped, and when X then turns good, version 1 becomes the committed state, so the pair
is LONG. Had X turned bad, both versions would have gone and the pair would be FLAT.

A message decides in cycle 20 on the newest version of its pair. The pair may act only if every one
of these holds:

* the message is valid and its mask meets no bad id, and z is valid (both legs present, the active
  bank committed and its parity good, no parity error in the message, neither leg marked by a
  remap and the pair not held after one),
* neither leg's inhibit bit is set (crossed or parity error in the book),
* neither leg's channel is stale or in a gap on ``arb_all_chan_status`` in cycle 19,
* the mode is not off, no action is in flight and the pair is not halted,
* no valid entry of ``ord_all_queue`` in cycle 20 carries the pair's number.

The channel status is registered in the lane before the decision, so a change of ``stale`` or
``gap`` shown in cycle N takes effect on decisions from cycle N+1. For example, a gap that rises in
the cycle a message decides does not hold back that message, only the next one. Only the pairs with
a leg on the channel are held back. The lane keeps nothing of the status beyond that register, so a
gap shown for a single cycle holds back the decisions of exactly one cycle.

The actions are then:

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - State
     - Condition
     - Action
   * - FLAT
     - armed, no cooldown running, z >= entry
     - Enter short: sell leg A, buy leg B.
   * - FLAT
     - armed, no cooldown running, z <= -entry (and not z >= entry)
     - Enter long: buy leg A, sell leg B.
   * - LONG
     - z >= -exit
     - Exit: sell leg A, buy leg B.
   * - SHORT
     - z <= exit
     - Exit: buy leg A, sell leg B.

A message that does not act sets the armed flag when z is valid and inside the rearm window,
whatever the mode and inhibits. A z taken while a leg is marked by a remap is not valid, so it arms
nothing. Every action clears the armed flag, so after an exit, a risk failure
or a rejected entry the pair needs z to come back inside the rearm window before it can enter again.
The pair leaves reset disarmed.

When the pair acts outside shadow mode, it moves to ENTRY_PENDING or EXIT_PENDING with the action in
flight and the pending deadline set to the decision cycle plus the timeout (none when the timeout
is 0), and the action goes to the gate. In shadow mode it moves at once as if filled (entry to LONG or SHORT, exit to FLAT with
the cooldown started), raises EVT_SHADOW and sends nothing. In lead leg only mode the action carries
leg A only.

The remaining updates are:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Source
     - Effect
   * - Risk pass (cycle 23)
     - Clears the action-in-flight flag. The action's orders then hold the pair through the queue.
   * - Risk fail (cycle 23)
     - Clears in flight and armed. ENTRY_PENDING returns to FLAT and EXIT_PENDING to LONG or SHORT,
       with no deadline running.
   * - Host CONFIRM_FILL
     - ENTRY_PENDING goes to LONG or SHORT. EXIT_PENDING goes to FLAT, disarmed, with the cooldown
       starting in the command's cycle. Other states are unchanged.
   * - Host REJECT
     - ENTRY_PENDING returns to FLAT, disarmed. EXIT_PENDING returns to LONG or SHORT. Other states
       are unchanged.
   * - Host CLEAR_HALT
     - A halted pair goes to FLAT, disarmed, with no deadline. Other pairs are unchanged.
   * - Host FORCE_STATE
     - HALTED sets the halt flag. Any other state clears it, clears armed and becomes the state. LONG
       and SHORT set the direction, and the pending states start the timeout unless it is 0.
   * - ``ord_lane_halt``
     - Sets the halt flag.
   * - Timeout scan
     - Visits one row a cycle. A deadline that has passed is cleared. In a pending state it also sets
       the halt flag and raises EVT_PENDING_TIMEOUT, once for the newest version that the cycle's
       bad mask leaves.

Deadlines
^^^^^^^^^

The lane counts cycles in 32 bits (``now``), and a deadline is the count at which a cooldown or a
pending timeout ends. A deadline D counts as reached in the cycle with count N when (N - D) mod
2^32 is below 2^31, and as still ahead otherwise. Cooldown and timeout must therefore stay below
2^31 cycles.

The cooldown is compared exactly at the decision. A cooldown of C started in cycle S has the
deadline S + C, and it holds back every entry decided in cycles S + 1 to S + C - 1. An entry decided
in cycle S + C or later may act, so a cooldown of 0 or 1 holds back nothing. S is the decision cycle
for a shadow exit, and for CONFIRM_FILL of an exit it is the cycle in which the command's write is
answered. For example, with a cooldown of 40 and the command answered in cycle A, a message reaching
its decision (cycle 20) in cycle A + 39 cannot enter and one in cycle A + 40 can. We compare the
cooldown one cycle before the decision, on the deadlines of every version as they stand then, so
that the decision only selects the result. A verdict or a decision in that cycle can move a version
to another index, and each result follows its version. A deadline written in that cycle always
comes with the armed flag cleared, so the older value cannot let an entry through.

A pending timeout of T set in cycle S (the decision, or the answer of FORCE_STATE) has the deadline
S + T. The scan visits every row once every ``NUM_ROWS`` cycles, in a fixed order and without ever
waiting, and fires the timeout in the first visit of the pair's row in a cycle whose count has
reached the deadline. A timeout therefore fires 0 to ``NUM_ROWS`` - 1 cycles after its deadline (63
at the full size). The halt flag is set at the end of that cycle, so the decision of the next cycle
sees the pair halted. A timeout of 0 starts no deadline, and the pending state then waits for the
host (CONFIRM_FILL, REJECT or FORCE_STATE) however long it takes.

The scan also clears every cooldown that has passed. The decision does not need this, but it keeps
a finished cooldown from counting as ahead again once the count has moved on by 2^31.

Updates of one cycle
^^^^^^^^^^^^^^^^^^^^

A host command, the halt input and the scan are written to every version, and a result from the
gate to every version that holds its action, so none of them is lost at the next verdict. All
updates of one cycle are applied to a pair in this order, each on the result of the previous one:
timeout scan, verdict, decision, risk result, host command, halt. The decision itself reads the
pair as it was at the start of the cycle, less the versions that the cycle's bad mask drops. For example, a risk failure and the decision of a later message on
the same pair in one cycle leave the pair FLAT and disarmed with no new action, because the decision
still saw the action in flight.

A pair has at most one action in flight, from its decision until its last order has been sent or
dropped. The action flag covers the action up to its risk result in cycle 23, and a passed action's
orders are listed in the queue from cycle 24 on. They stay listed while they wait, while their
headers are built and while they are on the wire, up to the cycle in which ``ord_risk_done`` reports
them, so the flag and the queue leave no cycle uncovered. A message on the pair one to three cycles
behind an action therefore cannot act, and neither can any later one while a leg of the action is
still in the queue.

This matters when the host confirms a fill early. For example, an entry passes risk and both legs
wait behind a long host frame on the order port. The host sends CONFIRM_FILL, so the pair is SHORT,
and a message crossing the exit threshold arrives. The lane must not decide the exit until both
entry legs have left the queue. The first message that decides after that exits. When kill or a
bad verdict drops the legs instead, the pair is free again in the cycle after the last entry has
gone.

Actions and pre-checks
^^^^^^^^^^^^^^^^^^^^^^

``lane_risk_action`` is valid in cycle 21 only when the decision acts outside shadow mode. It carries
the message's ``early`` and ``replay`` bits, epoch, channel and stamp, the decision's mask
(``dep``), with the good ids of cycle 20 already cleared, the pair number (row * 4 + lane), the
action, the reported z with its saturation flag, and one leg order per leg (``leg[0]`` is leg A).
``shadow`` is always clear. The leg B order is valid only in both legs mode. Each leg order carries
its instrument, session, side, the pair's quantity for that leg, the price, the headroom and the
pre-check failures.

The price is the opposite touch moved by the pair's aggression (in ticks): a buy at ask + aggression
and a sell at bid - aggression, from the leg's mirror after the merge. The pre-checks, against the
leg's limits from the last ``book_lane_limit`` update for that row and leg, are:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Reason bit
     - Fails when
   * - inhibit
     - No limit update has been received for the leg since reset.
   * - price
     - The leg is absent, the buy price passes 2^32 - 1, or the sell price is below 1.
   * - qty
     - quantity > ``max_qty``.
   * - notional
     - quantity * price > ``max_notional`` (64 bits, exact).
   * - collar
     - The leg has no committed top, or \|2 * price - (committed bid + committed ask)\| >
       ``collar`` (half ticks).
   * - position
     - headroom < quantity.

The collar is centred on the leg's committed mid, taken in cycle 9. The message's own leg uses the
committed top that the message carries. The other leg uses the bid and ask of its entry in the
mirror's committed slot, which hold its last message whose epoch closed good. A leg has no committed
top when its committed bid or ask is zero, when its committed entry is absent, or when that entry
fails parity, and both its orders then fail the collar. This is the case for the first message of
an instrument after reset (the book has committed nothing yet), so a pair does not trade on a leg
until one of that leg's frames has been verified. A centre taken from the view would let an order
through on prices that no frame has verified yet.

For example, leg B's first quote (1000/1002) arrives in an open frame with no committed top and
that frame then closes good. A later message on leg A finds leg B's committed entry at 1000/1002,
so leg B's buy at 1002 is 2 half ticks from its centre. Had leg B moved to 1005/1007 in a frame
that is still open, its buy at 1007 would be 12 half ticks from the same centre.

The position is sampled in cycle 19 from ``risk_lane_pos`` (requested in cycle 18) and the valid
``ord_all_queue`` entries on the leg's instrument. A queued order never gives credit, because a bad
verdict or an abort can still remove it, so queued buys count only against the long limit and
queued sells only against the short one. The headroom in the order's direction is

* ``max_position - (position + queued buys)`` for a buy,
* ``max_position + (position + queued sells)`` for a sell, the queued sells being negative,

saturated to 33 bits signed. For example, with a limit of 100, a position of +100 and a sell of 50
queued, a buy has a headroom of 0 and a buy of 50 fails, while a sell has a headroom of 150. The
gate subtracts the orders it passed on the same side after cycle 19. The lane sets no other reason
bits.

Leg remaps
^^^^^^^^^^

When the host moves a pair's leg to another instrument, the mirror still holds the old
instrument's prices, and the limits and the position mirror still belong to it. The lane holds the
pair until all of it has been copied for the new instrument. The book drives the copy:

#. It sends ``book_lane_remap`` for the row and leg in one cycle. The lane marks the leg from the
   next cycle on.
#. The risk gate reloads the leg's position mirror, and the book sends the new instrument's limits
   on ``book_lane_limit`` as for any limit update.
#. The book then sends a refresh record on ``book_lane_msg`` with ``refresh`` set and ``slot``
   naming the row and leg. Its ``top`` is the book row's view, ``committed`` its committed top,
   ``epoch`` the writer epoch of the speculative slot, ``open`` whether that epoch is still open,
   and ``speculative`` is set while that slot is live. The other fields are those of a message of
   the instrument.

No leg is marked after reset. A decision in cycle 20 finds the pair marked when either leg was
marked at the start of the cycle or the pair was held (see below), and a z taken while marked is
not valid. The pair then neither acts nor arms. The trigger state is not touched.

The refresh takes the 13-cycle path of a message and occupies its own slot only. In cycle 9 it
writes its leg into the mirror:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Refresh
     - Mirror write
   * - ``speculative`` clear
     - The committed top, written as a message with ``open`` clear writes its leg.
   * - ``speculative`` and ``open`` set, epoch without a verdict
     - The view, written as an open message of that epoch writes its leg, and the committed top into
       the leg's committed slot.
   * - ``speculative`` set, ``open`` clear or epoch good
     - The view, written as a message with ``open`` clear writes its leg.
   * - ``speculative`` and ``open`` set, epoch bad
     - The committed top, as for ``speculative`` clear. The refresh is never squashed.

A bad verdict for the refresh's epoch therefore always leaves the new instrument's committed top in
the committed slot. The refresh makes no decision, requests no position, counts no parity error and
raises no event. It clears the mark of its leg at the end of its cycle 20, so every message that
entered ahead of it decides while the mark is set, and every message behind it sees the new prices
(by forwarding when it follows one cycle behind). A remap and a clear of one leg in the same cycle
leave the leg marked.

A second remap of the leg before its refresh has cleared the mark keeps the leg marked. A refresh
clears the mark only when no remap of its leg came between its entry in cycle 8 and its cycle 20
(both included), because it may carry the instrument that the leg has just left. The book must
therefore send a refresh after the last remap of a leg, and every refresh must carry the
instrument that the slot names when the refresh is sent. It may send one refresh after every
remap, and then the refresh that follows the last remap clears the mark.

While a leg is marked, the lane also collects the open frames that its pair depends on: every id
in the masks of the pair's speculative versions, and the open writer of the marked leg's mirror
entry up to the cycle in which the leg's refresh writes the mirror. Each collected id leaves at its
verdict, good or bad. The pair is held, as if marked, from the second cycle after the remap until
the refresh has cleared the mark and every collected id has had its verdict. A frame of the leg's
old channel therefore never meets a frame of its new channel in one decision, and no mask needs a
third id. A marked pair writes no version, so the set only grows by the leg's writers up to the
refresh, and the hold ends when the last of them has had its verdict. The writer of the refresh
itself and the frames of the new instrument behind it are not collected.

For example, leg A is on channel 0 and leg B on channel 1, frames X (id 1) and Y (id 2) are open,
and the pair holds a version with mask 0110. The host moves leg B to an instrument of channel 2.
After the refresh, a message of frame Z (id 3) on the new instrument crosses the entry level, and
its mask would be 1110. The pair is held, so it neither acts nor arms. Once both X and Y have their
verdicts the hold ends, and the next such message enters with the mask 1000.

An action decided before the leg was marked goes on. It keeps the old instrument, takes its risk
result in cycle 23, and its orders hold the pair through the queue as usual. A pair in a pending
state stays there until its fill, reject or timeout, so the host usually remaps a leg while its pair
is flat. The host should also remap a leg only while no frame of its old or new channel is open.
The hold keeps the decisions to two ids, but the leg's mirror entry can still see a second open
writer, whose data the first writer's verdict then decides.

Parameters
^^^^^^^^^^

Each pair has two parameter banks in the RAM and an active-bank bit, a swap request bit and a valid
bit per bank in flops. The host fills the lane's staging registers, then writes PAIR_CONTROL of the
pair with COMMIT, which writes the staging registers to the pair's inactive bank and marks it valid,
and usually SWAP_REQUEST. A write to SWAP then swaps the banks of every pair with a request, in one
cycle, and clears the requests. The staging registers and SWAP are common to the four lanes, so one
SWAP write swaps every requested pair of the block at the same time.

A message takes its bank in cycle 8 and carries every parameter it needs from there, so a swap
between the two legs of one datagram gives each message one consistent bank, and a commit never
touches a bank that a message in flight is using. A pair whose active bank was never committed has
mode off and does not compute a valid z.

Host window
^^^^^^^^^^^

The control unit sends an offset below 0x4000 to the lane of its pair, and an offset from 0x4000 on
to all four lanes (writes) or to lane 0 (reads). Pair p's registers are at p * 0x40. An offset of a
pair whose row is at or past ``NUM_ROWS`` answers with an error, as does any offset not listed.

PAIR_BETA to PAIR_CONFIG read the pair's active bank. They use the parameter RAM's read port in a
cycle without a message, and answer with an error when the bank's parity fails. A bank never
committed reads as zeros. A PAIR_COMMAND write also reads the active bank (for the cooldown and the
timeout). The command acts on the pair at the end of the cycle in which the write is answered, so
the decision of the next cycle sees it. A COMMIT writes the RAM in the cycle of the write, since
only the host writes that RAM.

Let s be the first cycle in which a request is on the lane's host port. Every access other than a
parameter read or a PAIR_COMMAND write is answered in s + 1. A parameter read or command looks for
a free cycle from s + 1 on and is answered two cycles after the one it finds. When messages take
every cycle up to s + 255 (s + ``HOST_WAIT_CYCLES`` - 1), it gives up and is answered in s + 256
with an error and read data 0. It then changes nothing, and a command does not reach the pair.
Every request is therefore answered by s + 257 (s + ``HOST_WAIT_CYCLES`` + 1), whatever the
traffic. For example, a command that finds its free cycle in s + 255 is answered in s + 257 and
acts as usual.

.. list-table:: Pair lane window (0x6)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - PAIR_BETA
     - RO
     - undefined
     - beta, signed Q8.24. 256 entries, stride 0x40.
   * - 0x0004
     - PAIR_MU_LOW
     - RO
     - undefined
     - mu bits [31:0]. 256 entries, stride 0x40.
   * - 0x0008
     - PAIR_MU_HIGH
     - RO
     - undefined
     - mu bits [47:32] in bits [15:0]. 256 entries, stride 0x40.
   * - 0x000C
     - PAIR_RECIP
     - RO
     - undefined
     - 1/sigma, unsigned Q16.16. 256 entries, stride 0x40.
   * - 0x0010
     - PAIR_ENTRY
     - RO
     - undefined
     - Entry threshold, unsigned Q8.16 in bits [23:0]. 256 entries, stride 0x40.
   * - 0x0014
     - PAIR_EXIT
     - RO
     - undefined
     - Exit threshold, unsigned Q8.16 in bits [23:0]. 256 entries, stride 0x40.
   * - 0x0018
     - PAIR_HYSTERESIS
     - RO
     - undefined
     - Hysteresis, unsigned Q8.16 in bits [23:0]. 256 entries, stride 0x40.
   * - 0x001C
     - PAIR_QTY_A
     - RO
     - undefined
     - Leg A order quantity, which must be below 2^31 (a pushed quantity is signed 32 bits). 256
       entries, stride 0x40.
   * - 0x0020
     - PAIR_QTY_B
     - RO
     - undefined
     - Leg B order quantity, which must be below 2^31. 256 entries, stride 0x40.
   * - 0x0024
     - PAIR_AGGRESSION
     - RO
     - undefined
     - Aggression in ticks, bits [15:0]. 256 entries, stride 0x40.
   * - 0x0028
     - PAIR_COOLDOWN
     - RO
     - undefined
     - Cooldown in cycles. 256 entries, stride 0x40.
   * - 0x002C
     - PAIR_TIMEOUT
     - RO
     - undefined
     - Pending timeout in cycles. 256 entries, stride 0x40.
   * - 0x0030
     - PAIR_CONFIG
     - RO
     - undefined
     - Mode and price selects. 256 entries, stride 0x40.
   * - 0x0034
     - PAIR_CONTROL
     - WO
     - 0x00000000
     - Commit, swap request, mirror reset. 256 entries, stride 0x40.
   * - 0x0038
     - PAIR_COMMAND
     - WO
     - 0x00000000
     - Trigger state command. 256 entries, stride 0x40.
   * - 0x003C
     - PAIR_STATUS
     - RO
     - 0x00000000
     - Committed trigger state and lane flags. 256 entries, stride 0x40.
   * - 0x4000
     - STAGE_BETA
     - RW
     - 0x00000000
     - Staging of PAIR_BETA.
   * - 0x4004
     - STAGE_MU_LOW
     - RW
     - 0x00000000
     - Staging of PAIR_MU_LOW.
   * - 0x4008
     - STAGE_MU_HIGH
     - RW
     - 0x00000000
     - Staging of PAIR_MU_HIGH.
   * - 0x400C
     - STAGE_RECIP
     - RW
     - 0x00000000
     - Staging of PAIR_RECIP.
   * - 0x4010
     - STAGE_ENTRY
     - RW
     - 0x00000000
     - Staging of PAIR_ENTRY.
   * - 0x4014
     - STAGE_EXIT
     - RW
     - 0x00000000
     - Staging of PAIR_EXIT.
   * - 0x4018
     - STAGE_HYSTERESIS
     - RW
     - 0x00000000
     - Staging of PAIR_HYSTERESIS.
   * - 0x401C
     - STAGE_QTY_A
     - RW
     - 0x00000000
     - Staging of PAIR_QTY_A.
   * - 0x4020
     - STAGE_QTY_B
     - RW
     - 0x00000000
     - Staging of PAIR_QTY_B.
   * - 0x4024
     - STAGE_AGGRESSION
     - RW
     - 0x00000000
     - Staging of PAIR_AGGRESSION.
   * - 0x4028
     - STAGE_COOLDOWN
     - RW
     - 0x00000000
     - Staging of PAIR_COOLDOWN.
   * - 0x402C
     - STAGE_TIMEOUT
     - RW
     - 0x00000000
     - Staging of PAIR_TIMEOUT.
   * - 0x4030
     - STAGE_CONFIG
     - RW
     - 0x00000000
     - Staging of PAIR_CONFIG.
   * - 0x4034
     - SWAP
     - WO
     - 0x00000000
     - Bit 0 swaps the banks of every pair with a swap request.
   * - 0x4038
     - PARITY_INJECT
     - RW
     - 0x00000000
     - Error injection, one bit per RAM.

.. list-table:: PAIR_CONFIG and STAGE_CONFIG
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [1:0]
     - MODE
     - 0 off, 1 shadow, 2 lead leg only, 3 both legs.
   * - [5:4]
     - SELECT_A
     - Leg A price: 0 bid, 1 ask, 2 and 3 mid (bid + ask).
   * - [9:8]
     - SELECT_B
     - Leg B price, as SELECT_A.

.. list-table:: PARITY_INJECT
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [0]
     - MIRROR
     - The next mirror write stores the parity of the message's leg inverted, in every slot it
       writes that leg to.
   * - [1]
     - PARAMETERS
     - The next COMMIT stores the bank's parity inverted.
   * - [2]
     - LIMITS
     - The next ``book_lane_limit`` write, of either leg, stores its parity inverted.

Each bit clears itself in the cycle of the write it armed, so exactly one entry is stored with bad
parity. A write to PARITY_INJECT replaces all three bits. Like the other common registers it is
written in all four lanes at once, so each lane corrupts its own next write, and it is read from
lane 0.

.. list-table:: PAIR_CONTROL
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [0]
     - COMMIT
     - Write the staging registers to the inactive bank and mark it valid.
   * - [1]
     - SWAP_REQUEST
     - Request a swap at the next SWAP.
   * - [2]
     - MIRROR_RESET
     - Mark both legs of the row absent. A message writing the row in the same cycle wins.

.. list-table:: PAIR_COMMAND
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [2:0]
     - CMD
     - 1 CONFIRM_FILL, 2 REJECT, 3 CLEAR_HALT, 4 FORCE_STATE. Other values do nothing.
   * - [6:4]
     - STATE
     - State for FORCE_STATE: 0 FLAT, 1 ENTRY_PENDING, 2 LONG, 3 SHORT, 4 EXIT_PENDING, 5 HALTED.

.. list-table:: PAIR_STATUS
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [2:0]
     - STATE
     - Committed state, 5 (HALTED) while the halt flag is set.
   * - [3]
     - SHORT
     - Direction bit.
   * - [4]
     - ARMED
     - Armed flag.
   * - [5]
     - IN_FLIGHT
     - An action is waiting for its risk result.
   * - [6]
     - HALT
     - Halt flag.
   * - [7]
     - DEADLINE
     - A cooldown or pending timeout is running.
   * - [8]
     - ACTIVE_BANK
     - Bank used by new messages.
   * - [10:9]
     - BANK_VALID
     - Bank 1 and bank 0 have been committed.
   * - [11]
     - SWAP_REQUEST
     - A swap is requested.
   * - [12]
     - SPECULATIVE
     - The pair's trigger state has a speculative version.
   * - [13]
     - MIRROR_VALID
     - The mirror row has been written since reset or MIRROR_RESET.
   * - [15:14]
     - LIMIT_VALID
     - Leg B and leg A limits have been received.
   * - [23:16]
     - PARITY_ERRORS
     - Messages of this lane that met a parity error, saturating.
   * - [28:24]
     - EVENT_DROPS
     - Events this lane dropped, saturating at 31.
   * - [29]
     - REMAP_A
     - Leg A is marked by a remap.
   * - [30]
     - REMAP_B
     - Leg B is marked by a remap.
   * - [31]
     - REMAP_WAIT
     - The pair is held after a remap until the frames it depended on have their verdicts.

Events
^^^^^^

Each lane queues four events. The decision raises at most one event per message, and the scan at
most one pending timeout a cycle. The queue takes both in one cycle, the decision's first. An event
that finds the queue full is dropped. ``evt_drop`` pulses once for every dropped event, one pulse
a cycle, so the second of two drops in one cycle is signalled in a later cycle. In every event ``unit`` is UNIT_LANE and ``id`` is the pair number.

.. list-table::
   :header-rows: 1
   :widths: 20 14 24 20 22

   * - Code
     - Flags
     - Aux
     - Data0
     - Data1
   * - EVT_SHADOW
     - bit 0: z saturated
     - new state in bits [6:4], action in bits [1:0]
     - reported z, sign-extended
     - message epoch, channel and stamp
   * - EVT_PARITY
     - 0
     - bit 0 mirror, bit 1 parameters, bit 2 limits
     - 0
     - as EVT_SHADOW
   * - EVT_PENDING_TIMEOUT
     - 0
     - the pending state
     - the deadline
     - the cycle count when it fired

Data1 of EVT_SHADOW and EVT_PARITY holds the message's epoch id in bits [31:24], its channel in bits
[17:16] and its stamp in bits [15:0]. The action in EVT_SHADOW's aux [1:0], and in the risk gate's
EVT_RISK_FAIL flags, is coded 0 none, 1 enter long, 2 enter short and 3 exit.

Meetings on one resource
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - Two messages on one row, one cycle apart
     - The second sees the first's mirror write by forwarding.
   * - ``book_lane_limit`` and a message on the same row and leg in cycle 8
     - The message uses the new limits.
   * - SWAP and a message in cycle 8
     - The message uses the bank that was active before the swap.
   * - COMMIT and a message on the same pair
     - They never meet: the commit writes the inactive bank.
   * - Host parameter read or PAIR_COMMAND write and a message in cycle 8
     - The message goes first and the access waits for a free cycle, up to s + 255 (see Host
       window).
   * - MIRROR_RESET and a message writing the row
     - The message wins and the row stays valid.
   * - Host command, risk result, halt, decision, verdict and scan on one pair
     - All apply in one cycle, in the order given under Trigger state machine.
   * - Verdict and a message of its epoch
     - Applied in the same cycle: bad squashes the message, good closes it.
   * - Verdict on a frame whose state a message read
     - Applied in the same cycle: bad takes the decision away, good leaves the mask.
   * - Good and bad verdicts in one cycle
     - The bad mask is applied first, then the good one (see Trigger state machine).
   * - A decision and an order of the same pair in ``ord_all_queue``
     - The pair does not act. The message may still set the armed flag.
   * - ``book_lane_remap`` and a decision on the pair in one cycle
     - The decision is not held. The next one is.
   * - ``book_lane_remap`` and the refresh of the same leg in its cycle 20
     - The leg stays marked.
   * - A decision, the pair's cooldown deadline and the scan of its row
     - The decision compares the deadline itself, so the scan's clear changes nothing for it.
   * - A parity event and a pending timeout in one cycle
     - Both are queued, the parity event first.

Errors and limits
^^^^^^^^^^^^^^^^^

Every RAM entry carries one parity bit, generated on write and checked on every read. A message
that meets a parity error does not act, raises EVT_PARITY, counts in PARITY_ERRORS and pulses
``lane_time_parity`` once, whatever the number of RAMs at fault. Only the message's own pair is
affected, since every entry belongs to one pair. A mirror leg with bad parity is dropped until its
instrument writes it again, a parameter bank with bad parity stays bad until the host commits a
bank and swaps it in, and a limit entry with bad parity stays bad until the next
``book_lane_limit`` for it. Each message on the pair meets the error again and raises its own
event. A host read of a parameter with bad parity answers with an error, and a command on such a
pair is refused with an error. PARITY_INJECT stores one bad entry in a chosen RAM for tests.

The lane trusts the host to place an instrument on at most one leg of one pair per lane.

Verification
^^^^^^^^^^^^

The unit testbench is ``dv/unit/pair_lane``. Its cases come from
``dv/unit/pair_lane/gen_math_cases.py``, which computes r, z, the compares and the report with Python
integers and fractions and writes ``dv/tests/cases/pair_lane_math.txt``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it shows
   * - tbt_pair_lane_exact_math
     - 1,448 results equal to the exact model (r, z, every compare, the report and its saturation
       flag): thresholds hit exactly at the widest prices and one step either side, saturation both
       ways, random parameters, both legs of a datagram back to back (forwarding), a swap between
       the two legs, bursts over several rows.
   * - tbt_pair_lane_trigger_fsm
     - Every state, command and mode; cooldown, timeout with its event, rearm after exit and risk
       failure, inhibits, shadow events, a risk failure with four later messages on the pair in
       flight, confirm fill in an open epoch followed by a good and by a bad verdict, and a bad
       verdict squashing an entry.
   * - tbt_pair_lane_precheck
     - Leg order prices, quantity, collar and position failures, and headroom from the position and
       the queue (a queued buy of 50 gives a sell no credit).
   * - tbt_pair_lane_all_with_reset
     - The three above in one run with a reset between them and a host read in the first cycles
       after it.
   * - tbt_pair_lane_host_window
     - Staging and bank read-back, the swap, error answers, and parity errors injected into the
       parameter and mirror RAM models (error answers, EVT_PARITY, no action, recovery).
   * - tbt_pair_lane_host_wait
     - A message in every cycle from s - 1 to s + 260: a parameter read, CONFIRM_FILL of an entry
       and of an exit, REJECT, CLEAR_HALT and FORCE_STATE give up in s + 256 with an error, data 0,
       and the pair's versions, status, events and actions unchanged. With s + 255 left free each is
       answered in s + 257 and acts. Afterwards a quiet read is answered in s + 3 and the pair
       enters and fills as usual.
   * - tbt_pair_lane_random_traffic
     - Random messages, epochs and verdicts (one in ten bad), risk results, host commands, halts,
       stale channels and event backpressure. Every action must come from the message 13 cycles
       earlier with its epoch, stamp and ``replay`` bit, and none from a message whose epoch turned
       bad first.
   * - tbt_pair_lane_verdict_cycles
     - A bad verdict in each of the 13 cycles of a message, of its own epoch (no action) and of
       another one (action), and a good verdict in each cycle of a rearm, of its own epoch (the
       rearm outlives a later bad verdict) and of another one (the rearm goes with its bad
       verdict).
   * - tbt_pair_lane_queue_confirm_fill
     - An entry's legs are listed in the queue from the cycle after its risk pass, for 2 to 20
       cycles, while CONFIRM_FILL is answered at 11 different cycles around the risk result and a
       message crossing the exit threshold comes every other cycle. The exit must come from the first
       message that decides after the last leg has left and after the command's answer, and from no
       earlier one. Queue entries of the same row in another lane, of another row and invalid ones
       never block.
   * - tbt_pair_lane_queue_kill
     - An entry of the open frame with both legs queued and the fill confirmed: an exit crossing
       must wait. The legs are then dropped by kill, or sent one after the other before the frame's
       FCS, or dropped at a bad verdict. After a good verdict the confirmed state is committed and
       the next crossing exits, and after the bad verdict the entry is rolled back and the next
       crossing enters.
   * - tbt_pair_lane_deadline
     - Shadow cooldowns of 0, 1, 2, 3 and 17 cycles, the last with its deadline across the count's
       wrap: the entry comes from the first message allowed and no earlier one. Cooldowns of 13,
       14, 15 and 40 cycles started by CONFIRM_FILL, against a crossing every cycle. Pending
       timeouts of 30 to 37 cycles while another pair raises a parity event every other cycle:
       each deadline as specified, each timeout 0 to 7 cycles late and in the same scan phase, the
       pair halted. A timeout of 0 in both pending states never fires.
   * - tbt_pair_lane_queue_credit
     - The review case (limit 100, position +100, a queued sell of 50: a buy of 50 fails with no
       headroom) and both sides of both legs with buys and sells queued, invalid entries and
       another instrument, against a model of the headroom rule.
   * - tbt_pair_lane_remap
     - No rearm while marked, a refresh that decides nothing, a crossing just ahead of the refresh
       held and the first one behind it acting on the new instrument and prices, a refresh
       overtaken by a second remap that clears nothing, speculative refreshes whose epoch turns bad
       (committed top left) and closes good (view kept), and an action decided before the remap
       that takes its risk result. No event is raised.
   * - tbt_pair_lane_remap_hold
     - The example under Leg remaps: leg B moved to channel 2 while X and Y are open, with the
       pair's versions at 0100 and 0110. REMAP_B and REMAP_WAIT are read back, a crossing of Z is
       held after the refresh while X and Y are open and while X alone is, and once both have
       closed good the next crossing enters with the mask 1000 on the new instrument.
   * - tbt_pair_lane_absent_leg
     - For each price select in lead leg only, shadow and both legs mode, with the pair armed: a
       one-sided quote on leg B and then a leg A crossing, a one-sided leg A crossing and then a leg B
       message, and leg B moved by a refresh of zeros to an instrument never quoted and then a leg A
       crossing. None of them acts or raises an event, and the pair stays armed. With beta 0, a z
       inside the rearm window while leg B is absent leaves the pair disarmed. Each case ends with
       the absent leg quoted again and the pair entering short.
   * - tbt_pair_lane_gap
     - Pairs with leg A, leg B or both on channel 1 and one pair on channel 2. A gap on channel 1
       shown for one cycle holds back the decision of the next cycle only, through either leg,
       while the decisions one cycle before and after it act and the held pair acts on its next
       message. A gap shown for four cycles holds back four cycles of decisions on the channel,
       while the pair on channel 2 decides and acts inside them.
   * - tbt_pair_lane_parity_inject
     - PARITY_INJECT for the limits, a parameter bank and the mirror: read-back and self-clearing,
       EVT_PARITY with its RAM bit for every message on the pair, the PARITY_ERRORS count and one
       ``lane_time_parity`` pulse per message, another pair trading meanwhile, and recovery once
       the entry is written again.
   * - tbt_pair_lane_collar
     - Collar centres from the committed tops: a leg whose first quote came in a frame that then
       closed good passes, a message with no committed top fails on its own leg only, and a leg
       moved in an open frame is measured from its committed entry.
   * - tbt_pair_lane_live_s12
     - The S12 counterexample of the protocol models: a leg A message of frame X, then one cycle
       later a leg B message of frame Y that would enter. X turns bad and Y good in four orders and
       cycles (one with X's message early): Y's message does not act, and the next leg A message
       enters with leg B at Y's prices and an empty mask. With both verdicts after Y's decision,
       the action carries the mask 0110.
   * - tbt_pair_lane_live_s15
     - The S15 counterexample: X enters long, passes risk and is confirmed, and Y's message exits
       in a second version. Y bad then X good, X good then Y bad, both in one cycle either way,
       and both good: the pair ends LONG, LONG, LONG, FLAT and EXIT_PENDING, with the version
       masks checked after each step.
   * - tbt_pair_lane_live_versions
     - Committed state plus two versions in shadow mode (LONG with mask 0010, FLAT with mask
       0110), collapsed by every order of verdicts: promotion, equal masks, one dropped, both
       dropped, both promoted at once. A halt given under the chain stays through the rollback.
   * - tbt_pair_lane_live_early
     - An early message on one pair and a message of another frame on another pair in the next
       cycle: both actions 13 cycles after their messages, with their own ``early`` bit and mask.
   * - tbt_pair_lane_live_random
     - Two channels (leg A on one, leg B on the other) with a frame of each open at once, 300
       frames with ids from the pool, replays with ``open`` clear and ``replay`` set, verdicts of
       both frames in one cycle, one in eight bad, risk results, host commands and halts. Every
       action comes 13 cycles after its message with its ``replay`` bit, its mask holds the
       message's own id and the other leg's writer while their frames are open, and no id that had
       a verdict or was given out after the message. At the end no version and no mirror flag is
       left.

The bound checker ``tbt_pair_lane_chk`` asserts the 13-cycle budget of every action, the cycle of
the position read, one action in flight per pair (no second action in the three cycles after an
action unless a bad verdict has removed the first, and no action while ``ord_all_queue`` holds an
order of the pair), no action from a refresh record or from a decision in the cycle after a remap of
the pair's row, no action or arming from a message whose leg had a zero selected side in cycle 10,
at most two ids in an action's mask, versions nested (at most two, none with an empty mask, the
older mask strictly inside the newer), verdict masks that share no bit, the host and event
handshakes, and an answer to every host request by s + 257. It also asserts that every update
writing a cooldown deadline leaves its version disarmed, which the cooldown compare taken one cycle
early relies on, that the gap bits of ``arb_all_chan_status`` are known in every cycle, that no
decision acts on a pair whose leg's channel showed a gap in the cycle before, and that the status
register the decision uses holds the stale and gap bits of exactly the cycle before, so that a
one-cycle gap holds back the decisions of one cycle.

In every test the testbench also checks that the cooldown compare taken one cycle early equals the
compare of the version the decision reads, whenever that version is armed and has a deadline
running.

The expected values of the newer tests are worked out in the testbench from the rules above: the
first entry a cooldown allows, the deadline and the lateness bound of a timeout, the headroom from
the position, the limit and the queue, and the order prices of a remapped leg.
