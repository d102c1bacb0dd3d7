Line arbiter and sequence tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The line arbiter merges the two feed lines into one stream for the message extractor. Lines A and B
carry the same sequenced datagrams, and the copy whose sequence field lands first wins. The arbiter
tracks every channel's next expected sequence number, drops copies it has already delivered, and keeps
the losing copy and any early frame in a replay buffer of its line (``tbt_replay_buf``, one per line).
Every frame it puts on the merged stream opens an epoch, and the frame's verdict, broadcast on
``arb_all_verdict``, closes it. At most one epoch is open at a time.

A live winner passes with one cycle of latency: a beat that the receive MAC shows in cycle 2 is on
``arb_ext_beat_c3`` in cycle 3. Frames from the replay buffer leave at up to 16 bytes a cycle.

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
       to the beat with ``eof``. The beat with ``sof`` holds the first payload byte.
   * - ``mac_arb_seq_a``, ``mac_arb_seq_b``
     - in
     - Sequence field of the frame on that line, valid in the cycle of the beat that holds its last
       byte. The low 32 bits are used.
   * - ``mac_arb_verdict_a``, ``mac_arb_verdict_b``
     - in
     - Verdict of the frame on that line, valid in cycle F+1, where F is the cycle of the word holding
       the last FCS byte on the feed port.
   * - ``mac_arb_frame_start_a``, ``mac_arb_frame_start_b``
     - in
     - Pulse with the ``sof`` beat of a matched frame. Restarts the silence window of the beat's
       channel.
   * - ``ext_arb_ready``
     - in
     - The extractor takes ``arb_ext_beat_c3`` in a cycle where both valid and ready are high. Ready
       may be low only for replayed frames. A live frame never waits (the bound checker asserts it).
   * - ``arb_ext_beat_c3``
     - out
     - Merged stream (``tbt_mrg_beat_t``), driven from a register.
   * - ``arb_all_verdict``
     - out
     - Verdict broadcast (``tbt_verdict_t``): valid for one cycle with the epoch it closes and good or
       bad.
   * - ``arb_all_chan_status[NUM_CHANNELS]``
     - out
     - Per channel: ``stale``, ``gap`` (gap window running or expired and not yet resolved) and
       ``verify_mode`` (CHAN_CTRL bit 0). Registered, except ``gap``, which follows the held frames
       of the previous cycle. ``gap`` stays low while the channel waits for a re-sort.
   * - ``arb_time_stat``
     - out
     - Error pulses for time and statistics (``tbt_arb_stat_t``), registered, see Error pulses.

Parameters are ``NUM_CHANNELS`` (at most 4), ``REPLAY_BYTES`` (a multiple of 256, default 16,384) and
``REPLAY_FRAMES`` (descriptor slots per line, a power of two, default 16).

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
   * - frame already known bad (its verdict came first)
     - Dropped.
   * - behind
     - Dropped and counted in CHAN_DUPLICATES.
   * - expected, no frame in flight, no re-sort pending
     - Winner, now in flight. It goes live if the merged stream is free (see below), otherwise into
       L's buffer, from which it is replayed.
   * - expected, a frame in flight or a re-sort pending
     - Standby copy, held in L's buffer.
   * - ahead
     - Held in L's buffer.
   * - standby or ahead, and L already holds a copy of that number
     - Dropped and counted in CHAN_DUPLICATES.
   * - to be held, but L's buffer has no slot or page
     - Dropped and counted in LINE_OVERFLOW_A or _B, and a gap may be declared early (see Gaps).

The merged stream is free when no frame is on it, its output register can load, and no epoch is open
after the verdicts of this cycle. A winner also goes live only if the sequence field landed while the
skid still held every earlier word of the frame (the field ends within the first four payload words).
When both lines land in the same cycle, line A is classified first, so A wins a tie and B's copy
becomes the standby.

Live frames and latency
^^^^^^^^^^^^^^^^^^^^^^^

Until its sequence field lands, each line keeps the words of its frame in a four-word skid. A live
winner then leaves the skid two words at a time, as one 16-byte merged beat whose lower half is the
older word: ``data[63:0]`` and ``keep[7:0]`` are the first word, ``offset`` is its offset, and the upper
half is the next word. A word that arrives when the skid holds at most one word leaves in the next
cycle. With the sequence field in the first payload word, every word leaves one cycle after it
arrived. With the field ending in the second word (a lane-4 start puts only two payload bytes in the
first word), the first merged beat holds words 0 and 1 and every later word again leaves one cycle
after it arrived. The main-path budget of one cycle therefore holds when the sequence field ends
within the first two payload words.

Beats keep the receive MAC's ``keep`` and ``offset`` and carry the channel, the epoch and
``replay = 0``. When the verdict of a live frame is bad, every later beat of that frame is sent with
``keep`` all zero until its ``eof``, so no byte of a bad epoch reaches the extractor after its verdict.

Epochs and verdicts
^^^^^^^^^^^^^^^^^^^

The epoch counter is ``EPOCH_W`` bits wide and wraps. A frame opens the next epoch in the cycle its
first beat is loaded into ``arb_ext_beat_c3``, live or replayed. A replay whose frame turns out bad
before its first beat is loaded is dropped without a beat, an epoch or a broadcast. The verdict of the
open epoch is broadcast as follows:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Frame
     - Broadcast
   * - live
     - In the cycle the MAC shows its verdict (F+1), with the same good or bad.
   * - replayed, verdict known when the replay starts
     - Good, in the cycle after the cycle in which its last beat is taken.
   * - replayed, verdict still to come
     - In the cycle the MAC shows the verdict (F+1 of its line) if the last beat has been taken by
       then. A good verdict that comes earlier is held until the cycle after the last beat is taken.
       A bad one stops the replay: the frame ends with one closing beat (``eof``, ``keep`` all zero)
       instead of its remaining beats, and the verdict is broadcast in the cycle that beat is
       loaded. That is the cycle the verdict arrives, unless a replay beat is still waiting for
       ``ext_arb_ready``, in which case it is the cycle that beat is taken.

A frame's first beat is never on ``arb_ext_beat_c3`` before the cycle after the previous epoch's
broadcast, so a read in the first cycle of the next frame sees the committed state. A live frame's verdict can arrive one
cycle before its last beat. That beat still follows, with the epoch already closed.

When the frame in flight closes good, its channel's expected number advances by one (only if it still
equals the frame's number, so a host write in between wins). When it closes bad, nothing advances.
In both cases the channel is re-sorted. A landing in the same cycle as the close is classified
against the number before the close.

Held frames and replay
^^^^^^^^^^^^^^^^^^^^^^

Each line has ``REPLAY_FRAMES`` descriptors in flops, each holding channel, sequence number, verdict
(unknown, good or bad) and whether the other line already held a copy of that number when it arrived.
Every frame takes a descriptor and its first page when its ``sof`` beat arrives, and releases them at
the landing unless it is held.

A re-sort of a channel runs in the cycle after its in-flight frame closes, its expected number is
written by the host, or a gap moves it. It compares every held descriptor of both lines at once,
as they were at the start of the cycle:
copies now behind are freed, and if no frame is in flight, a held copy of the expected number becomes
the frame in flight (the copy that arrived first, line A if both arrived together). The other line's
copy of that number stays held as its standby. One channel is re-sorted a cycle, lowest channel first.

A held frame is freed at its own bad verdict, whatever its role. A standby is freed by the re-sort
after its winner closes good. The frame in flight is freed when its epoch closes.

When the merged stream is free and no epoch is open, the lowest channel whose frame in flight waits
in a buffer starts its replay. The start is put off by a cycle while a sequence field lands on either
line, or a verdict or a frame start arrives on the line of that buffer. A replay may start while its frame is still arriving: it never reads
a RAM line that is not yet written, and it knows its last beat only once the frame's ``eof`` is
stored. The first replay beat is on the merged stream four cycles after the start at the earliest. Replay beats carry two
words (16 bytes), ``replay = 1``, and a ``keep`` formed from the payload length, so bytes before
offset 0 and after the payload are never marked. A replay beat waits while ``ext_arb_ready`` is low.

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
CHAN_STATUS bit 0.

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
       the re-sort in the next cycle sends it from the buffer. After a live frame the stream is
       still busy with its last beat in that cycle anyway.
   * - a landing of the expected number while its channel waits for a re-sort
     - The copy is held, and the re-sort in that or the next cycle sends the first-arrived held
       copy.
   * - a live landing and a waiting replay
     - The live winner takes the stream.
   * - host write of CHAN_EXPECTED and any change of that channel's number
     - The host value wins. A host write takes effect at the end of the cycle in which its answer
       is given.
   * - host write of CHAN_EXPECTED during a walk
     - The walk's result is discarded and the gap window starts again.
   * - events of one source in consecutive cycles
     - See Events.

Registers
^^^^^^^^^

A read or write of an offset not in the table, or a write to a read-only register, answers with an
error and changes nothing. Counters wrap, and each changes one cycle after the event it counts.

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
     - Frames whose first replay beat was loaded. 4 entries, stride 0x20.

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
full is dropped and ``evt_drop`` pulses in the next cycle.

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
     - epoch of the replay (raised with its first beat)
     - sequence number
     - 0
   * - EVT_STALE
     - 0
     - channel
     - 0
     - expected number
     - silence window

EVT_FRAME_BAD is raised for every bad verdict. A frame on a line whose next ``sof`` arrives before
its verdict is treated as bad, with reason 0.

Tests
^^^^^

The unit testbench ``dv/unit/line_arb`` drives both lines with datagrams whose payload encodes channel,
sequence number and byte position, and checks every frame committed by a good verdict against that
encoding. A frame must be committed once, in sequence order, for every number that had at least one
good copy, with one EVT_GAP for every run of numbers with none. At the end both buffers must be empty
and no buffer may have run out. The good verdict of a replayed frame must come no earlier than the
cycle after its last beat is taken.

In ``tbt_line_arb_standby_replay_trailing_its_copy`` both lines carry back-to-back datagrams of 380
to 619 bytes, B about 40 cycles behind A, and every second copy on A is bad. Each of B's standbys is
then replayed while its own copy is still arriving, so the replay catches up with the buffer's writer
and its last beat is read only after the frame's ``eof`` is stored. Since A is always first and no
frame is lost, ``gap`` must stay low for the whole test. The ``_backpressure`` variant also holds
back replay beats at random.

At the end of every test the ``arb_time_stat`` pulses must add up to CHAN_DUPLICATES and CHAN_GAPS
and to the number of times a channel's stale flag rose. In ``tbt_line_arb_silence_together`` no frame
arrives and the four silence windows are written so that they run out in the same cycle, so four
stale markings queue up and leave one a cycle.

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
