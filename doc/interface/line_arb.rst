Line arbiter and sequence tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The line arbiter merges the two feed lines into the three frame contexts of the merged stream. Lines
A and B carry the same sequenced datagrams, and the copy whose sequence field lands first wins. The
arbiter tracks every channel's next expected sequence number, drops copies it has already
delivered, and keeps the losing copy and any early frame in a replay buffer of its line
(``tbt_replay_buf``, one per line). A winner travels in its own line's live context while the other
line's frames travel beside it. Standby copies, held frames and winners that had to wait leave from
the buffers on the buffer context, one frame at a time.

Every word of a live frame passes with one cycle of latency: a beat that the receive MAC shows on
``mac_arb_beat`` in cycle 2 is in its line's live part of ``arb_ext_beat_c3`` in cycle 3, wherever
the frame starts and wherever its sequence field ends. Frames from a replay buffer leave at up to 16
bytes a cycle, in the room the live contexts leave.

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
     - Clock and reset (already synchronized). Reset clears every control flop. RAM contents are not
       reset and are never read before they are written.
   * - ``host_req``, ``host_rsp``
     - in, out
     - Host access to the WIN_ARB window, answered one cycle after the request is first seen.
   * - ``evt``, ``evt_valid``, ``evt_ready``, ``evt_drop``
     - out, out, in, out
     - Event records, see Events.
   * - ``mac_arb_beat_a_c2``, ``mac_arb_beat_b_c2``
     - in
     - Receive words of lines A and B (``tbt_rx_beat_t``). A frame runs from the beat with ``sof``
       to the beat with ``eof``, one beat a cycle. The beat with ``sof`` holds the first payload
       byte and the frame's channel.
   * - ``mac_arb_seq_a``, ``mac_arb_seq_b``
     - in
     - Sequence field of the frame on that line, valid in the cycle of the beat that holds its last
       byte. The low 32 bits are used.
   * - ``mac_arb_verdict_a``, ``mac_arb_verdict_b``
     - in
     - Verdict of the frame on that line, valid in cycle F+1, where F is the cycle of the word holding
       the last FCS byte on the feed port. When the verdict word (see Verdict in the receive MAC
       section) is the frame's first payload word or the next one, as for a frame cut short there,
       the verdict comes one cycle before the ``sof`` beat or with it. A verdict that finds no frame
       of its line waiting for one is kept for the line's next ``sof`` beat and applied there.
   * - ``mac_arb_frame_start_a``, ``mac_arb_frame_start_b``
     - in
     - Pulse with the ``sof`` beat of a matched frame.
   * - ``ext_arb_ready``
     - in
     - The extractor takes the buffer part of ``arb_ext_beat_c3`` in a cycle where its valid and
       ready are both high. The live parts are taken whenever they are valid.
   * - ``arb_ext_beat_c3``
     - out
     - Merged beat (``tbt_mrg_beat_t``), one registered part per context, see Frame contexts.
   * - ``arb_all_verdict``
     - out
     - Verdict broadcast (``tbt_verdict_t``): the ids whose frames ended good and bad in this
       cycle, see Epoch ids and verdicts.
   * - ``arb_all_chan_status[NUM_CHANNELS]``
     - out
     - Per channel: ``stale``, ``gap`` (gap window running or expired and not yet resolved) and
       ``verify_mode`` (CHAN_CTRL bit 0). Registered, except ``gap``, which follows the held frames
       of the previous cycle. ``gap`` stays low while the channel waits for a re-sort.
   * - ``arb_time_stat``
     - out
     - Error pulses for time and statistics (``tbt_arb_stat_t``), registered, see Error pulses.

Parameters are ``NUM_CHANNELS`` (at most 4), ``REPLAY_BYTES`` (a multiple of 256, default 16,384) and
``REPLAY_FRAMES`` (descriptor slots per line, a power of two, default 16). Frames must name channels
below ``NUM_CHANNELS``, because the arbiter reads only the low bits of a frame's channel when it has
fewer than four.

The RTL is split into the top (``tbt_line_arb``, id allocation and wiring), the sequence tracker
(``tbt_line_arb_route``: line records, descriptors and channels), one live context per line
(``tbt_line_arb_live``), the buffer context (``tbt_line_arb_buffer``), the held-frame searches
(``tbt_line_arb_table``), the gap and silence windows (``tbt_line_arb_gap``) and the registers
(``tbt_line_arb_regs``).

Frame contexts
^^^^^^^^^^^^^^

Each part of ``arb_ext_beat_c3`` carries one context's frame:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Context
     - Contents
   * - ``CTX_LIVE_A``, ``CTX_LIVE_B``
     - The winner of that line, one receive word a cycle. ``data[63:0]``, ``keep[7:0]`` and
       ``offset`` are the MAC's word of the cycle before, and the upper half has ``keep`` zero.
       ``replay`` is 0. The part is never held.
   * - ``CTX_BUF``
     - Replays of held frames, one frame at a time, two words a cycle at most. ``data[63:0]`` and
       ``keep[7:0]`` are the first word, ``offset`` is its offset, and the upper half is the next
       word. ``keep`` is formed from the payload length, so bytes before offset 0 and after the
       payload are never marked. ``replay`` is 1.

A live part *holds a frame* from the cycle its ``sof`` part is shown up to and including the cycle
its ``eof`` part is shown, except for the parts blanked after a withdrawal or a bad verdict, which
carry no byte and hold no room. Because the MAC sends a frame's beats back to back, the part is
valid in every one of those cycles. The buffer part may carry two words in a cycle in which no live part holds
a frame, one word when one live part does and none when both do. The only exception is the empty
closing part of a replay cut short (``eof`` set, ``keep`` zero), which carries no byte and is shown
whatever the live parts hold.

The room is decided in the cycle before the parts are shown, together with the live starts, so the
buffer part yields within a cycle when a live frame starts. A buffer part that is not taken is formed
again in the next cycle from the same first word: it keeps ``offset``, ``sof`` and its lower half,
and its upper word leaves or joins as the room changes.

A context *carries* a channel from the cycle its frame's first part is shown until its last part has
been shown and the frame's id, if it has one, has been broadcast. A live frame carries its channel
only once its sequence field has landed, and stops carrying it once its id has been broadcast and
its parts are blanked (a withdrawn or bad frame), because its remaining parts hold no byte. Until
the landing the frame is tentative, and the other line may start a frame of the same channel live
beside it. The landings keep at most one of the two and withdraw the other, line A first when both
land in one cycle. A buffer part that is still waiting for the extractor also carries
its channel. No two contexts carry one channel at a time.

For example, line B's copy of a frame that line A's winner has already closed starts live at its
``sof`` and is withdrawn at its landing as a duplicate. Line A's next frame of the channel starts
live at its own ``sof``, even one cycle after that copy's, and stays live at its landing.

Sequence numbers
^^^^^^^^^^^^^^^^

All compares are modular on 32 bits. With d = (seq - expected) mod 2^32, d = 0 is the expected frame,
0 < d < 2^31 is ahead and every other value is behind. Each channel holds its expected number and at
most one frame in flight, the frame that carries the expected number towards its verdict. When the
sequence field of a frame lands on line L, the frame is classified at once:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Case
     - Outcome
   * - frame already known bad (its verdict came first or in the landing cycle)
     - Dropped.
   * - behind
     - Dropped and counted in CHAN_DUPLICATES.
   * - expected, no frame in flight, no re-sort pending, no other context carries the channel
     - Winner, now in flight. It stays live if it started live (see Live frames), otherwise it
       goes into L's buffer, from which it is replayed.
   * - expected, a frame in flight, a re-sort pending or another context carrying the channel
     - Standby copy, held in L's buffer.
   * - ahead
     - Held in L's buffer.
   * - standby or ahead, and L already holds a copy of that number
     - Dropped and counted in CHAN_DUPLICATES.
   * - to be held, but L's buffer has no slot or page
     - Dropped and counted in LINE_OVERFLOW_A or _B, and a gap may be declared early (see Gaps).

When both lines land in the same cycle, line A is classified first, so A wins a tie and B's copy
becomes the standby.

Live frames
^^^^^^^^^^^

The arbiter decides at a frame's ``sof`` beat whether it starts in its line's live context, because
a lane-4 start puts only two payload bytes in the first word and the sequence field then lands one
word later. The frame starts live when all of these hold in the cycle of its ``sof`` beat:

* its channel has no frame in flight and no re-sort pending,
* no context carries its channel,
* its own line's live context holds no frame and no id,
* if the sequence field lands in the same cycle, the frame is the winner, and otherwise no landing
  of that cycle has just made another copy the channel's frame in flight,
* its verdict has not come yet.

Its first part, with ``sof``, is shown in the next cycle with a new epoch id, and every later word
follows one cycle after it arrives. The landing confirms the frame when it is the winner. Any other
outcome withdraws it. The part loaded in the landing cycle and all later parts up to ``eof`` are sent
with ``keep`` all zero, and the frame's id is broadcast in the bad mask in the cycle after the
landing. A frame whose verdict arrives before its landing is withdrawn in the same way, with its id
in the bad mask of the verdict cycle. The withdrawn frame is classified like any other frame, so it
may be held and replayed later from the buffer, then with a new id. Only the sequence header can
have reached the extractor before a withdrawal, because messages follow the sequence field, so the
bad mask squashes nothing that a message wrote.

A frame that does not start live at its ``sof`` beat never goes live. If it wins at its landing, it is
stored and replayed as soon as nothing carries its channel. That happens in two cases. The first is
a frame whose verdict has come by its ``sof`` beat. When that verdict is good, the frame carries at
most 10 payload bytes, too few for a message, so its wait delays no order. In the second, the
channel's previous frame closes in cycle c, the frame's ``sof`` beat comes in c+1, the cycle of the
channel's re-sort, and its sequence field lands one word later, in c+2. A ``sof`` beat in c+2 or
later starts live. This does not arise while every frame arrives good on both lines in sequence order
and nothing of the channel waits in a buffer. The copy that lands first also has its verdict first,
and a line's next ``sof`` beat comes more than five cycles after the verdict of its previous frame,
because the preamble and at least 42 header bytes come between them, so the previous frame has
closed and been re-sorted by then. Frames of one channel that start in the same cycle on both lines
both start live, and their landings keep at most one. A frame that starts while an earlier frame of
its channel waits in a buffer is not live in any case (see the allowed delays in the introduction). For example, line A carries a 1,500-byte
datagram of channel 0, and line B's first copy of the next frame of channel 1 arrives 10 cycles
later. Channel 1 is idle, so the frame starts in ``CTX_LIVE_B`` and each of its words is on the
merged stream one cycle after it arrives, beside channel 0's frame.

When the verdict of a live frame is good, it is broadcast in the cycle the MAC shows it, and the
frame's parts loaded from that cycle on carry ``open`` clear. When it is bad, it is broadcast in the
same cycle, and the frame's later parts are sent with ``keep`` all zero until its ``eof``, so no byte
of a bad epoch reaches the extractor after its verdict. A live frame's verdict can arrive one cycle
before its last beat. That beat still follows, with the id already given back.

Epoch ids and verdicts
^^^^^^^^^^^^^^^^^^^^^^

Every frame shown before its verdict is known takes an id of the pool (``NUM_EPOCHS`` = 4) when its
first part is shown: a live frame at its ``sof`` part, and a replay at its first part unless its own
verdict is already known good by then. A replay known good takes no id, carries ``open`` clear and
``epoch`` zero on every part, and is not broadcast. Each context holds one id at most, so at most
three are held and one id is always free.

The id is the lowest-numbered free one. In one cycle line A's start takes its id first, then line
B's, then the buffer's first part. An id is free again once its verdict has been broadcast, so an id
broadcast in cycle V can be given to a frame whose first part is shown in cycle V+1 (that is,
chosen in cycle V). Every part of a frame carries its ``epoch``, and ``open`` is set on the parts
loaded before the frame's id is broadcast.

.. list-table:: Broadcast of an id
   :header-rows: 1
   :widths: 36 64

   * - Frame
     - Broadcast
   * - live, landed as the winner
     - In the cycle the MAC shows its verdict (F+1), in the good or the bad mask.
   * - live, not the winner at its landing
     - Bad, in the cycle after the landing.
   * - live, verdict before its landing
     - Bad, in the verdict cycle.
   * - replayed with an id, verdict good
     - Good, in the cycle after the cycle in which its last part is taken, or in the verdict cycle
       if the verdict comes later.
   * - replayed with an id, verdict bad
     - The replay stops. Once no part of it waits for the extractor, the frame ends with one
       closing part (``eof``, ``keep`` all zero) instead of its remaining words, and the id is
       broadcast bad in the cycle that part is loaded. If the last part was already taken, the
       broadcast is in the verdict cycle and no closing part follows.
   * - replay whose verdict turns bad before its first part is shown
     - Dropped without a part, an id or a broadcast.

Two frames that end in one cycle are broadcast together, one bit each, and the good and bad masks
never share a bit. A frame's first part is never shown before the cycle after the broadcast of its
channel's previous frame, so a read in the first cycle of the next frame sees the committed state.

When the frame in flight closes good, its channel's expected number advances by one (only if it
still equals the frame's number, so a host write in between wins). When it closes bad, nothing
advances. In both cases the channel is re-sorted. A live frame closes with its verdict, a replay with
its broadcast, and a replay known good in the cycle after its last part is taken. A landing in the
same cycle as the close is classified against the number before the close.

Held frames and replay
^^^^^^^^^^^^^^^^^^^^^^

Each line has ``REPLAY_FRAMES`` descriptors in flops, each holding channel, sequence number, verdict
(unknown, good or bad) and whether the other line already held a copy of that number when it arrived.
Every frame takes a descriptor and its first page when its ``sof`` beat arrives, and releases them at
the landing unless it is held. A frame that starts live while its line has no free descriptor or
page goes on without them, and it is dropped at its landing only if it has to be held.

A re-sort of a channel runs in the cycle after its in-flight frame closes, its expected number is
written by the host, or a gap moves it. It compares every held descriptor of both lines at once,
as they were at the start of the cycle:
copies now behind are freed, and if no frame is in flight, a held copy of the expected number becomes
the frame in flight (the copy that arrived first, line A if both arrived together). The other line's
copy of that number stays held as its standby. One channel is re-sorted a cycle, lowest channel first.

A held frame is freed at its own bad verdict, whatever its role. A standby is freed by the re-sort
after its winner closes good. The frame in flight is freed when it closes.

When the buffer context carries nothing, the lowest channel whose frame in flight waits in a buffer
and that no context carries starts its replay. The start is put off by a cycle while a sequence field
lands on either line, or a verdict or a frame start arrives on the line of that buffer. A replay may
start while its frame is still arriving: it never reads a RAM line that is not yet written, and it
knows its last word only once the frame's ``eof`` is stored. The first replay part is on the merged
stream four cycles after the start at the earliest.

Replay timing
^^^^^^^^^^^^^

The cycle of every replay part follows from the rules below, so a model can place each part, the
replay's close and with it the next frame of the channel. A stored frame's words are numbered from 0
in the order they are shown on ``mac_arb_beat``, from its ``sof`` beat to its ``eof`` beat, and word k
is stored in the cycle it is shown. Four words make a RAM line (line i holds words 4i to 4i+3), and a
line is written in the cycle its last word (its fourth, or the frame's last) is stored. In cycle c the
reader knows the words stored before c, and it knows that the frame is complete from the cycle after
its last word was stored. Let n be the frame's word count.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Rule in cycle c
   * - start
     - A replay chosen in cycle c (see above) reads from c+1.
   * - read
     - The reader reads its next line when that line has been written (all four words known, or the
       frame complete), the buffer writes no line in c (a write of any frame stored on that feed
       line), and fewer than two lines are read and not yet sent (a line read in c-1 counts). The
       line's words can be offered from c+2.
   * - offer
     - The reader offers its next beat, words 2b and 2b+1 (one word if 2b+1 is past the end), when
       its line has been read and either the frame is complete or more than 2b+2 words are known.
       A line is sent once its last beat is taken.
   * - take
     - The buffer context takes the offered beat when its queue would hold at most two words after
       the words of this cycle's part that the extractor takes leave it. It holds up to four words.
   * - show
     - The part shown in c+1 carries the first words of the queue after c's take: two when the room
       of c+1 is two, at least two are queued and the first is not the frame's last, otherwise one
       when the room is at least one and a word is queued, and otherwise none.
   * - hold
     - A part that the extractor does not take is shown again, formed by the same rule from the same
       first word.

The room of the buffer part shown in cycle c is two words less one for every live part shown in c
that holds a frame. A withdrawn live frame's parts hold no room from the one shown in the cycle after
its landing, and a bad live frame's parts from the one shown in the cycle after its verdict, because
both carry ``keep`` zero from there on.

A replay that has caught up with its writer reads each line in the first cycle these rules allow.
With E the cycle of the frame's ``eof`` beat, such a replay has shown all but the last w words by the
end of cycle E, and its last part is shown and taken in E+d, with w and d from the table below, when
the room is two words in every cycle from E+1 to E+d and the extractor takes every part. The replay's good verdict has come by then unless the frame carries bytes past its
UDP length, so the replay closes in E+d+1 and the channel's re-sort runs in E+d+2. The channel's next
frame starts live at its ``sof`` beat (see Live frames) only if that beat comes in E+d+3 or later.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - n mod 4
     - w
     - d
   * - 0
     - 6
     - 5
   * - 1
     - 5
     - 6 (the beat before the last waits for the last word to be known)
   * - 2
     - 6
     - 4
   * - 3
     - 7
     - 5

For example, B's standby of a 450-byte datagram that starts in lane 0 has 57 words (n mod 4 = 1). If
A's copy failed and the replay has caught up, the last part is taken 6 cycles after B's ``eof`` beat,
the replay closes in E+7 and the re-sort runs in E+8. A copy of the channel's next frame whose
``sof`` beat comes in E+9 or later starts live. A copy of that frame whose ``sof`` beat came earlier, such
as A's when A leads, was stored and follows from the buffer.

Gaps and stale channels
^^^^^^^^^^^^^^^^^^^^^^^

A channel's gap window runs while it has no frame in flight and holds at least one frame. It counts
cycles and expires when the count reaches CHAN_GAP_WINDOW. The gap is then resolved by a walk over
all descriptors (``2 * REPLAY_FRAMES`` cycles) for the held frame with the smallest d. If that
frame's own verdict is known good, the expected number moves to it, the channel is marked stale, an
EVT_GAP event is raised and the channel is re-sorted, which sends the frame next and frees any copy
now behind. If its verdict is still unknown, the walk repeats until it is known. If it turns out
bad, it is freed and the next walk finds the next frame. If no frame is held any more, the expired
gap simply clears. A walk's result is not used, and the walk runs again, when in its last cycle a
sequence field of the channel lands, a verdict or frame start arrives on the line holding the frame,
or the channel is waiting for a re-sort.

The window also runs in the cycles between a close and the channel's re-sort, when the channel still
holds its next frame or a standby now behind. The ``gap`` status does not show those cycles, because
the pair lanes hold back every decision on a channel whose ``gap`` is high.

When a line has to drop a frame because it has no free descriptor or page, it looks at the channel
owning its oldest held ahead-frame (oldest by arrival, a standby copy does not count). That channel's
gap is declared early only if its window could run after the drop and a held ahead copy of the
channel, on either line, is already known good. The window could run when no frame of the channel is
in flight and no copy of its expected number is held. Both conditions are taken on the state after
the decisions of the drop's cycle, so a copy of the expected number that lands on the other line in
that cycle also prevents the early gap. When they hold, the window expires at the end of the cycle
after the drop and the walk above runs. A frame of the channel that goes in flight in that cycle, or
a host write of its CHAN_EXPECTED, cancels the declaration. Otherwise the frame is only dropped and
counted, and the window goes on as before. No other channel is touched.

We need both conditions because an early gap could otherwise move the expected number past a frame
that is still arriving on the other line, whose good verdict would then deliver it out of order. For
example, line A runs out of pages in the middle of N+2 while B's N+1 is still arriving and B's N
follows. No ahead copy is known good yet, so no gap is declared, and N and then N+1 are delivered. A
drop while the channel's window has already expired changes nothing, and the EVT_GAP that follows
has bit 0 of ``flags`` clear.

A channel that sees no ``mac_arb_frame_start`` on either line for CHAN_SILENCE_WINDOW cycles (0
turns it off) is marked stale and raises EVT_STALE. Stale clears only when the host writes 1 to
CHAN_STATUS bit 0. The window restarts only at a frame start of the channel. A channel that the host
clears while it stays silent is not marked again by its window until a frame start and a further
silent window, so its pairs trade on its last prices meanwhile.

Replay buffer
^^^^^^^^^^^^^

Each line's buffer is ``REPLAY_BYTES`` of single-port RAM, 256 bits a line, in 256-byte pages. A
frame's payload words are stored as received, four to a RAM line, so the RAM is written one cycle in
four and read in the others. A frame may use at most 8 pages (its payload words up to 2,048 bytes).
A longer frame, or one that finds no free page, is cut off: it counts as a bad copy for the
arbiter, is counted in LINE_OVERFLOW_A or _B and may declare an early gap. Pages come from a free
bitmap, lowest free page first, and a freed frame's pages can be taken again two cycles after the
frame is freed.

At full line rate one line fills its buffer with ahead frames of a single channel after about 1,900
cycles (4.9 us) of 1,500-byte datagrams, or 15 frames of any size, whichever comes first. One
descriptor is always taken by the frame arriving. A gap window longer than that ends early on
buffer exhaustion once a held ahead copy is known good.

When requests meet
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - both lines land the same number
     - A is classified first.
   * - the in-flight frame closes and the next number lands
     - The landing is classified against the number before the close, so the frame is held and
       the re-sort in the next cycle sends it from the buffer.
   * - a landing of the expected number while its channel waits for a re-sort
     - The copy is held, and the re-sort in that or the next cycle sends the first-arrived held
       copy.
   * - a live start and a replay on the buffer context
     - The live frame starts, and the buffer part shown in the next cycle has one word less.
   * - frames of one channel start on both lines
     - Both start live, each with its own id, and the landings keep at most one of them, line A
       first when both land in one cycle.
   * - verdicts of two frames
     - Both are broadcast in the cycle, one in each mask or both in one.
   * - a frame's bad verdict and the landing of its sequence field
     - The verdict is taken first and the frame is dropped. EVT_FRAME_BAD shows it not landed
       (flags bit 1 clear, data0 0).
   * - host write of CHAN_EXPECTED and any change of that channel's number
     - The host value wins. A host write takes effect at the end of the cycle in which its answer
       is given.
   * - host write of CHAN_EXPECTED during a walk
     - The walk's result is discarded and the gap window starts again.
   * - events of one source in consecutive cycles
     - See Events.
   * - events of several sources dropped in one cycle
     - Each is counted in ``evt_drop``, see Events.

Registers
^^^^^^^^^

Counters wrap, and each changes one cycle after the event it counts.

.. list-table:: Line arbiter window (0x3)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - LINE_BAD_A
     - RO
     - 0x00000000
     - Frames of line A with a bad verdict.
   * - 0x0004
     - LINE_BAD_B
     - RO
     - 0x00000000
     - Frames of line B with a bad verdict.
   * - 0x0008
     - LINE_OVERFLOW_A
     - RO
     - 0x00000000
     - Frames of line A dropped or cut off for lack of a descriptor or page.
   * - 0x000C
     - LINE_OVERFLOW_B
     - RO
     - 0x00000000
     - As LINE_OVERFLOW_A, line B.
   * - 0x0010
     - BUFFER_FREE_PAGES
     - RO
     - 0x00400040
     - Free pages of each line's buffer.
   * - 0x0100
     - CHAN_CTRL
     - RW
     - 0x00000000
     - Channel control. 4 entries, stride 0x20.
   * - 0x0104
     - CHAN_EXPECTED
     - RW
     - 0x00000000
     - Next expected sequence number. A write resynchronizes the channel: held frames are re-sorted
       against the new value. 4 entries, stride 0x20.
   * - 0x0108
     - CHAN_GAP_WINDOW
     - RW
     - 0x00000700
     - Gap window in cycles. 4 entries, stride 0x20.
   * - 0x010C
     - CHAN_SILENCE_WINDOW
     - RW
     - 0x00000000
     - Silence window in cycles, 0 for none. 4 entries, stride 0x20.
   * - 0x0110
     - CHAN_STATUS
     - W1C
     - 0x00000000
     - Channel status. 4 entries, stride 0x20.
   * - 0x0114
     - CHAN_DUPLICATES
     - RO
     - 0x00000000
     - Copies dropped as behind or as a second copy on one line. 4 entries, stride 0x20.
   * - 0x0118
     - CHAN_GAPS
     - RO
     - 0x00000000
     - Gaps resolved. 4 entries, stride 0x20.
   * - 0x011C
     - CHAN_REPLAYS
     - RO
     - 0x00000000
     - Frames whose first replay part was shown. 4 entries, stride 0x20.

.. list-table:: BUFFER_FREE_PAGES
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - 15:0
     - FREE_A
     - Free pages of line A.
   * - 31:16
     - FREE_B
     - Free pages of line B.

.. list-table:: CHAN_CTRL
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - 0
     - VERIFY
     - Verify mode, shown on ``arb_all_chan_status``. The arbiter itself behaves the same in both
       modes.
   * - 31:1
     - reserved
     - Read as 0.

.. list-table:: CHAN_STATUS
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - 0
     - STALE
     - Stale. Set by a resolved gap or an expired silence window, cleared by writing 1.
   * - 1
     - GAP
     - Gap window running or expired, as shown on ``arb_all_chan_status`` (read only).
   * - 2
     - IN_FLIGHT
     - A frame of the channel is in flight (read only).
   * - 31:3
     - reserved
     - Read as 0.

Error pulses
^^^^^^^^^^^^

``arb_time_stat`` reports, one cycle after the decision, what the arbiter counts as an error.
``duplicate[l]`` is set when the landing on line ``l`` is dropped and counted in CHAN_DUPLICATES,
so a cycle in which both lines drop a copy of one channel adds two there and sets both bits.
``gap`` is set with every count of CHAN_GAPS. ``stale`` stands for one channel whose stale flag
goes from clear to set. Because silence windows can expire on several channels in one cycle, the
markings of a cycle are queued and ``stale`` is set in that cycle and the following ones, once for
each marking. A stale flag set and cleared by the host in the same cycle is not a marking.

Events
^^^^^^

Every event has unit UNIT_ARB. An event passes a staging register and then waits in a one-record
holding register of its source, and the holding registers drain into the output register lowest
source first: line A's EVT_FRAME_BAD, line B's,
EVT_GAP, EVT_REPLAY, then EVT_STALE of channels 0 to 3. An event whose source register is still
full is dropped, and ``evt_drop`` (``tbt_unit_drop_t``) gives the number dropped in a cycle one
cycle later, from 0 to 4 + NUM_CHANNELS. For example, when two channels turn stale in one
cycle while the control unit holds back ``evt_ready`` and both their registers are still full,
``evt_drop`` is 2 in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 16 10 18 20 20

   * - Code
     - flags
     - id
     - aux
     - data0
     - data1
   * - EVT_FRAME_BAD
     - bit 0 line (1 = B), bit 1 sequence field landed
     - channel
     - bits 7:0 the MAC's reason
     - sequence number (0 if not landed)
     - 0
   * - EVT_GAP
     - bit 0 declared early
     - channel
     - 0
     - expected number before the gap
     - new expected number
   * - EVT_REPLAY
     - bit 0 line of the buffer
     - channel
     - epoch id of the replay, 0 for a replay known good (raised with its first part)
     - sequence number
     - 0
   * - EVT_STALE
     - 0
     - channel
     - 0
     - expected number
     - silence window

EVT_FRAME_BAD is raised for every bad verdict. A verdict that comes with or before its frame's
``sof`` beat is counted and raised in the cycle of that beat, with the frame's channel, bit 1 of
``flags`` clear and data0 zero. A frame on a line whose next ``sof`` arrives before its verdict is
treated as bad, with reason 0.

Tests
^^^^^

The unit testbench ``dv/unit/line_arb`` drives both lines with datagrams whose payload encodes channel,
sequence number and byte position. Its monitor keeps one frame record per context and checks every
frame committed by a good verdict (or shown known good) against that encoding. A frame must be
committed once, in sequence order, for every number that had at least one good copy, with one EVT_GAP
for every run of numbers with none. The monitor also checks that

* a context starts a frame only after its previous frame has ended and been broadcast, and no two
  contexts hold frames of one channel,
* no frame of a channel starts in the cycle of its channel's previous broadcast,
* every live part is its line's word of the cycle before,
* each new id is the lowest free one (held ids counted at the start of the cycle, line A before line
  B before the buffer), every mask bit names an open frame, and ``open`` is clear after the broadcast,
* the good verdict of a replay comes no earlier than the cycle after its last part is taken.

At the end both buffers must be empty, no buffer may have run out, and CHAN_REPLAYS and the
EVT_REPLAY events must add up to the replays the buffer context showed. The bound checker
(``tbt_line_arb_chk``) asserts the one-cycle live path, the room of the buffer part, the buffer part
held with its first word, disjoint masks naming held ids, at most three ids held, no id reused before
the cycle after its broadcast, and one context per channel.

In ``tbt_line_arb_standby_replay_trailing_its_copy`` both lines carry back-to-back datagrams of 380
to 619 bytes, B about 40 cycles behind A, and every second copy on A is bad. Each of B's standbys is
then replayed while its own copy is still arriving, so the replay catches up with the buffer's writer
and its last part is read only after the frame's ``eof`` is stored. Since A is always first and no
frame is lost, ``gap`` must stay low for the whole test. Every replay that has caught up with its
writer, with room for two words in its tail, must take its last part in the cycle that Replay timing
gives, and at least 8 such replays must be seen. The ``_backpressure`` variant also holds
back buffer parts at random.

At the end of every test the ``arb_time_stat`` pulses must add up to CHAN_DUPLICATES and CHAN_GAPS
and to the number of times a channel's stale flag rose, and LINE_BAD_A and LINE_BAD_B must equal the
bad copies sent on their line (except after the reset in ``tbt_line_arb_reset_mid_traffic``).

In ``tbt_line_arb_silence_together`` no frame arrives and the four silence windows are written so
that they run out in the same cycle, so four stale markings queue up and leave one a cycle.

In ``tbt_line_arb_events_dropped_together`` ``evt_ready`` is held low while the four silence
windows run out together twice, the second time after one short frame of each channel has started
them again. By then channel 0's first record has moved on to the output register, so the second
round finds the registers of channels 1 to 3 full and drops three events in one cycle. The
testbench models the holding registers, and ``evt_drop`` must show the model's count (3) in a
single cycle, add up over the run to the events lost, and with the EVT_STALE events delivered (5)
make up the 8 raised.

In ``tbt_line_arb_cut_frame_judged_at_start`` each line in turn carries frames cut short at 40 to
55 bytes after a lane-0 start and at 44 to 51 bytes after a lane-4 start, untagged with a 20-byte
IPv4 header, each right after a frame of another channel on that line. The verdict then comes one
cycle before the ``sof`` beat (lane 0, up to 47 bytes) or with it. Each cut frame carries the
channel's expected number, and that number and the next two follow good on the other line only.
Each cut frame must raise its own EVT_FRAME_BAD within 30 cycles of its ``sof`` beat, with its
channel and reason, and the three frames after it must be delivered.
``tbt_line_arb_short_frames_judged_at_start`` mixes datagrams of 4 to 10 payload bytes, whose
verdict comes with their ``sof`` beat, good or bad, into two channels on both lines with random
skew, so that they win, wait as standbys and are held ahead.

The directed tests of both lines live name the context each frame must be delivered from.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Expected
   * - ``tbt_line_arb_both_live_overlap``
     - Line A carries a 1,500-byte frame of channel 0, and 10 cycles later line B the first copy of
       channel 1's next frame. Channel 1's frame is delivered from ``CTX_LIVE_B``, channel 0's from
       ``CTX_LIVE_A``, ten rounds.
   * - ``tbt_line_arb_a12_other_line_live``
     - The same with the channels swapped and the later frame starting in lane 4, so that it starts
       live before its sequence field lands (rule A12).
   * - ``tbt_line_arb_a12_a13_wait_behind_replay``
     - N-1 of channel 0 is live on A, B holds N (known good before N-1 ends) and A's N is lost. N
       is replayed after N-1 closes, and N+1 lands on A during the replay. N+1 must come from the
       buffer after N (rules A12, A13).
   * - ``tbt_line_arb_a14_id_after_last_part``
     - B's standby of channel 0 is replayed while it still arrives, and its last part is held back
       until its good verdict has come, while frames of channel 1 start on A. The ids must differ
       and the replay's broadcast must follow its last part (rule A14).
   * - ``tbt_line_arb_two_verdicts_one_cycle``
     - Frames of two channels end in one cycle on both lines, one good and one bad, in both orders.
       Twelve cycles must show both masks, and the bad frame's other copy is delivered.
   * - ``tbt_line_arb_replay_beside_both_live``
     - A standby of channel 2 is replayed while both lines carry 1,500-byte frames of channels 0 and
       1. The buffer part must get no room for a while and full parts after, and three ids must be
       held at once.
   * - ``tbt_line_arb_exhaustion_both_lines_busy``
     - Channel 0 loses a frame while both lines also carry channel 1. The buffers run out and the
       gap is declared early, with nothing duplicated or reordered.
   * - ``tbt_line_arb_epoch_ids``
     - Two channels at a time, one first on each line, a quarter of the first copies bad. The id
       checks above run on every new frame, and three ids must be held at once.
   * - ``tbt_line_arb_start_at_first_word``
     - A's N is live and B has lost it. B's N+1 starts from two cycles before N's close to three
       after it, in lane 0 and in lane 4. It must come from ``CTX_LIVE_B`` when its ``sof`` beat is
       two or more cycles after the close and from the buffer otherwise. Then B leads by a frame,
       so that A's copy of N starts in the same cycle as B's N+1, in all four pairs of start lanes.
       B's N and N+1 must both come from ``CTX_LIVE_B``.
   * - ``tbt_line_arb_all_live_clean_lines``
     - 150 frames of two channels, good on both lines and in order, back to back at full rate in
       random start lanes, with one line 0 to 60 cycles behind. Every frame must come from a live
       context.
   * - ``tbt_line_arb_late_verdict_after_replay``
     - Line B's copies carry bytes past their UDP length, so their verdict comes 30 cycles after
       their last payload word. B's standby is replayed while it arrives and is taken whole before
       its good verdict, which is then broadcast in its own cycle.

A second testbench (``tb_line_arb_model``) runs the directed tests of the arbitration rules with two
descriptor slots and 1,024 bytes per line. The expected frames, gap events and overflow counts of
each test follow from the rules alone.

.. list-table::
   :header-rows: 1
   :widths: 45 10 45

   * - Test
     - Rule
     - Expected
   * - ``tbt_line_arb_model_a1_bad_winner_standby``
     - A1
     - A's bad frame reading N goes live, B's good N is replayed as the standby after A's verdict.
       N and N+1 are delivered once, with no gap.
   * - ``tbt_line_arb_model_a9_gap_waits_pending``
     - A9
     - The window expires while A's bad N+1 is pending, with no gap. After B's good N+1 there is
       one gap from N to N+1, then N+1 and N+2 are delivered.
   * - ``tbt_line_arb_model_a8_bad_ahead_freed``
     - A8
     - A's bad N+1 is freed at its verdict and never replayed. The gap goes to B's N+1.
   * - ``tbt_line_arb_model_a10_no_early_gap_in_flight``
     - A10
     - A holds N+1 and N+2 while B's N is live, so A's N is dropped (LINE_OVERFLOW_A is 1). There is
       no gap, and N, N+1 and N+2 are delivered.
   * - ``tbt_line_arb_model_a10_no_early_gap_pending``
     - A10
     - A runs out of pages in N+2 while B's N+1 is pending. There is no gap, and N and N+1 are
       delivered.
   * - ``tbt_line_arb_model_a7_replay_slot_reuse``
     - A7
     - A gap releases B's N+1 while B's N+2 and N+3 arrive back to back. Every replayed payload is
       intact, at most one frame of B overflows, and N+1 to N+3 are delivered.
