Order builder and transmit MAC
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The order builder turns the risk gate's passing leg orders into TCP frames on the order port.
Each order is one frame: the session's 54-byte header (Ethernet, IPv4 and TCP without options),
the instrument's 64-byte body with side, price, size and order ID written in, and the FCS. We keep
the issued orders in a 16-entry queue of flops until their frame has left or been aborted, because
the risk gate and the lanes count them as pending. An order carries the set of frames it depends on
(``dep``), and it may start before those frames are known to be good, so the queue is kept in
issue order but an entry starts as soon as it is ready, not when it reaches the head. The engine
owns each session's TCP sequence number (``snd_nxt``), so host frames for a session are patched to
follow the orders. The output register resets to error words, and idles follow reset.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``risk_ord_push[8]``
     - in
     - Up to eight ``tbt_order_entry_t`` a cycle in lane order, leg A before leg B (cycle 23, or
       22 with ``early`` set). ``started`` is ignored. ``dep`` holds the ids still without a
       verdict, ``verify`` marks an order of a channel in verify mode, ``last_leg`` marks the last
       order of its action and ``epoch`` is the deciding frame's id, reported in the events.
       ``replay`` marks an order decided on a frame delivered from a buffer.
   * - ``risk_ord_kill``
     - in
     - Level. Drops every entry that has not started, and every push while it is high.
   * - ``arb_all_verdict``
     - in
     - Good and bad masks over the epoch pool, applied in the cycle they are shown.
   * - ``s_axis_host_*``
     - in/out
     - Host frames without FCS. ``tuser`` = {sequence patch enable, session[1:0]}, sampled with
       the first beat. ``tkeep`` must be all ones except on the last beat, where it is contiguous
       from lane 0.
   * - ``time_all_tod``, ``time_all_cycle``
     - in
     - Time of day for the events, cycle counter for the tick-to-trade sample.
   * - ``ord_txd[63:0]``, ``ord_txc[7:0]``
     - out
     - Order port, registered. Reset value 0xFE in every lane with ``txc = 0xFF``.
   * - ``ord_all_queue[16]``
     - out
     - The queue in issue order, oldest entry first, each entry with its current ``dep``. An
       order stays listed up to and including the cycle in which ``ord_risk_done`` shows it.
       Entries that leave (done, bad verdict or kill) leave gaps for one cycle, which are closed up
       in the next cycle. ``early`` is shown only during the entry's one cycle of hold.
   * - ``ord_risk_free``
     - out
     - Free queue slots (0 to 16).
   * - ``ord_risk_done``
     - out
     - One-cycle record when an order's last FCS byte is on the port (``aborted = 0``) or its
       frame is aborted or cancelled (``aborted = 1``). ``dep`` is the order's dep with the
       verdicts up to the cycle before applied, as the entry is listed in that cycle.
   * - ``ord_lane_halt_valid``, ``ord_lane_halt_pair``
     - out
     - One pair a cycle to be set HALTED.
   * - ``ord_time_sample_valid``, ``ord_time_sample_cycles``
     - out
     - Tick-to-trade sample of each order with ``replay`` clear, one cycle after its start word.
   * - ``ord_time_stat``
     - out
     - Error pulses for time and statistics (``tbt_order_stat_t``), registered: ``aborted`` with
       every count of ORDERS_ABORTED, ``unverified`` with every count of UNVERIFIED_SENDS and
       ``parity`` with every count of PARITY_ERRORS, one cycle after the counter moves.
   * - ``host_req``, ``host_rsp``, ``evt*``
     - in/out
     - Register window WIN_ORDER and events, as for every unit.

Order timing
^^^^^^^^^^^^

An entry pushed in cycle t is in ``ord_all_queue`` from cycle t+1, and ``ord_risk_free`` drops in
the same cycle. When the port is idle and the entry is ready, the order starts in t+1. The start
word (/S/ in lane 0, six preamble bytes, SFD) is constant, so it goes straight into the transmit
MAC's input register and is on ``ord_txd`` in cycle t+3, which is cycle 26 of the main path. The
body is read in the start cycle and the header fields are needed only from the next word on. An
early entry (``early`` set, pushed in cycle 22) is held for one cycle in the queue, so it starts in
t+2 and its start word is on the port in t+4, again cycle 26. The frame's words follow one a cycle:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Word
     - Contents
   * - 0
     - Start word, ``txc = 0x01``
   * - 1 to 6
     - Frame bytes 0 to 47 (header)
   * - 7
     - Header bytes 48 to 53, body bytes 0 and 1
   * - 8 to 14
     - Body bytes 2 to 57
   * - 15
     - Body bytes 58 to 63, FCS bytes 0 and 1
   * - 16
     - FCS bytes 2 and 3, /T/ in lane 2, idles
   * - 17
     - Idles

The next frame can start in word 18, so back-to-back orders are 18 cycles apart. An order that
finds the port busy starts 18 cycles after the previous order's start, or at the earliest start
after a host frame. In general the words after a frame's last data word are a tail word (the rest
of the FCS and /T/, or idles) and one idle word, which keeps the inter-packet gap at 12 bytes or
more with every start in lane 0. An order that is ready always starts before a stored host frame,
but it never interrupts one.

Let S be the cycle of an order's start word. Its last FCS byte is on the port in D = S+16, which
is t+19 on an idle port, and ``ord_risk_done`` shows the order in that cycle. The session's
``snd_nxt`` holds the value moved on by 64 from cycle D, so the next order, chosen in D, reads
it. The entry is still listed in ``ord_all_queue`` in cycle D and is gone from D+1, when
``ord_risk_free`` goes up. This matches the risk gate: the committed position a lane sees in cycle
D (read in D-1) does not hold the order yet, and the one it sees in D+1 does, so a lane that
samples the queue and the position in one cycle counts the order exactly once. An aborted order
leaves in the same way, in the cycle after the ``ord_risk_done`` that reports the abort. The next
order is marked started from D+1, so at most one started entry is listed at a time.

The tick-to-trade sample is the cycle counter in the start word's cycle minus the entry's
``stamp``, shown one cycle later. With the stamp taken in cycle 0 of the main path it is 26 for an
order that found the port idle, early or not. An order with ``replay`` set belongs to a frame that
is not live, so it gives no sample, although its EVT_ORDER_SENT still reports its cycles.

Frame contents
^^^^^^^^^^^^^^

The stored header supplies every byte except these, which are written for each frame:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bytes
     - Field
     - Value
   * - 16, 17
     - IPv4 total length
     - 104
   * - 18, 19
     - IPv4 ID
     - The session's IP_ID at the order's start, which then counts up by one (wrapping)
   * - 24, 25
     - IPv4 header checksum
     - Over the stored header with the three fields above
   * - 38 to 41
     - TCP sequence number
     - The session's ``snd_nxt`` at the order's start
   * - 50, 51
     - TCP checksum
     - Over the pseudo-header (TCP length 84), the header and the patched body

Every multi-byte header field is big-endian. The body is the instrument's stored body with four
fields written in at offsets from the session's patch descriptor: the side byte (the buy code for
a positive quantity, the sell code for a negative one), the price (4 bytes), the size
(4 bytes, the absolute quantity) and the order ID (4 bytes). The descriptor's little-endian bit
picks the byte order of the three 4-byte fields. Bytes are ORed into the stored body, so the
stored body must hold zero at every patched position, and fields must not overlap. A 4-byte field
must start at offset 60 or lower. The order ID is ORDER_ID, which counts up by one at every order
start, aborted orders included.

For example, with the descriptor of session 0 in the unit test (side at 0, price at 1, size at 5,
order ID at 9, big-endian), a sell of 250 at price 0x01020304 with order ID 7 writes the sell code
to body byte 0, 01 02 03 04 to bytes 1 to 4, 00 00 00 FA to bytes 5 to 8 and 00 00 00 07 to bytes
9 to 12.

The FCS is the CRC-32 of IEEE 802.3 over frame bytes 0 to 117, sent least significant byte first.

Start order
^^^^^^^^^^^

The queue is kept in issue order, and pushes of one cycle are appended in lane order. An entry is
ready when all of these hold in the cycle:

* it has not started and its hold is over (an early entry is held for its first cycle in the
  queue),
* its ``dep`` is empty after this cycle's good mask, or its ``verify`` bit is clear,
* its ``dep`` does not meet this cycle's bad mask, and ``risk_ord_kill`` is low.

In a cycle in which the port is free, the oldest ready entry starts, with one exception: after a
first leg (an entry without ``last_leg``) has started, the next order to start is its partner,
the entry pushed right behind it. While the partner is listed and has not started, no other order
and no host frame starts, so the two legs go out back to back even when an older entry becomes
ready in between. The IPv4 ID, the TCP sequence number and the order ID are taken when an order
starts, so every session stays in sequence whatever order the entries start in.

For example, suppose an order X of a channel in verify mode, with ``dep`` = {1}, waits at the head.
Two cycles later an order Y of another channel, cut-through with ``dep`` = {2}, is pushed. Y is
the oldest ready entry, so it starts at once and shows its start word three cycles after its push.
X's good verdict comes while Y is on the wire, so X starts right after Y, 18 cycles after it. If X
and Y are for the same session, Y carries that session's IP_ID n and ``snd_nxt`` s, and X carries
n+1 and s+64.

Verdicts
^^^^^^^^

Every queued entry, the order being started and the order in flight apply ``arb_all_verdict`` in
the cycle it is shown. Two frames can end in one cycle, so several bits of either mask can be set
at once, and they are applied together.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Verdict in cycle v
     - Effect
   * - good id in an entry's ``dep``
     - The bit is cleared, as listed from v+1. A verify-mode entry whose ``dep`` empties is ready
       in v itself, so with the port idle its start word is on the port in v+2.
   * - bad id in the ``dep`` of an entry that has not started
     - The entry leaves the queue (a gap in v+1) with no ``ord_risk_done``. The risk gate takes
       back its position and tokens when the entry is cleared.
   * - bad id in the ``dep`` of the started order
     - The order is aborted or cancelled (see Bad verdict and abort).
   * - any verdict in the cycle of a push
     - The verdict applies to the push: a good id is cleared from its ``dep``, and a bad one drops
       the push, so it never starts and gives no ``ord_risk_done``. This covers a bad verdict in
       cycle 23 of the main path, after the risk gate's last squash.
   * - ``risk_ord_kill``
     - Every entry that has not started leaves, with no ``ord_risk_done``. No order starts while
       kill is high. Host frames still start, except in the first cycle of kill when it drops the
       listed partner of a started first leg. The order on the wire finishes, commits ``snd_nxt``
       and reports ``ord_risk_done`` with ``aborted = 0``.
   * - push beyond the free slots
     - Lost. The risk gate must never push more entries than ``ord_risk_free`` shows.

An id is reused only after its verdict has been applied everywhere, so the queue keeps no memory
of past verdicts and treats every bit of a pushed ``dep`` as a frame still open.

Standing orders
^^^^^^^^^^^^^^^

An order whose last FCS byte leaves (cycle D) while its ``dep`` is not empty, after the good mask
of cycle D, stands. It is kept with its pair, session, instrument, order ID and the remaining
``dep`` in a table of 16 standing orders. A good verdict clears its bits, and the entry retires
when the ``dep`` empties. A bad verdict that meets the remaining ``dep``, in cycle D or later, sets
the pair HALTED on ``ord_lane_halt`` and raises EVT_UNVERIFIED_SEND, and UNVERIFIED_SENDS counts
it. When the same verdict also aborts the order on the wire, its EVT_ORDER_ABORT comes first.

An order that stands while all 16 entries are taken at the start of cycle D is kept by its pair
instead. Each pair has one mask of the ids that its orders kept this way still wait for. The
order's remaining ``dep`` is ORed into it, good verdicts clear bits, and a bad verdict that meets
the mask clears it and marks the pair to be halted. A marked pair is halted once, however many of
its orders were kept by pair and however often it is marked again before its halt leaves. A mark
in the cycle its halt leaves starts a new one. The EVT_UNVERIFIED_SEND of such a halt has bit 0 of
``flags`` set, ``id`` 0, the pair in ``aux`` [7:0] and zero in the other fields, and it counts once
in UNVERIFIED_SENDS. A pair can have orders in the table and a mask at once, and it is then halted
once for each table entry and once for its mask.

The halts leave on ``ord_lane_halt`` one a cycle: a parity halt first, then the table's halted
entries, lowest entry first, then the marked pairs, lowest pair first. A halt waits while the event
register of unverified sends is still full. So nothing waits for room, and a cut-through order
starts as soon as it is the oldest ready entry, however long its frames stay open. For example, with
one id open for 400 cycles, 20 cut-through orders that depend on it, each pushed to an idle port,
start one cycle after their push (start word in t+3). The first 16 take the table and the other 4
are kept by pair. The bad verdict then halts the 16 table pairs and after them each marked pair
once.

Bad verdict and abort
^^^^^^^^^^^^^^^^^^^^^

With S and D as above, the order starts in S-2. A bad verdict on the order's ``dep`` shown in
cycle V has this outcome:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Verdict cycle
     - Outcome
   * - V <= S-2
     - The entry leaves the queue before it starts, with no ``ord_risk_done``.
   * - V = S-1
     - The start word is held back, so nothing of the frame reaches the port. ``ord_risk_done``
       shows the order with ``aborted = 1`` in V+1.
   * - S <= V < D
     - The word in cycle V+1 is the abort word and the frame ends there. ``ord_risk_done`` with
       ``aborted = 1`` in V+1. ``snd_nxt`` is unchanged, so the next order of the session reuses
       the sequence number.
   * - V >= D
     - The order stands. Its pair is halted and EVT_UNVERIFIED_SEND is raised.

The abort word holds four data bytes (the running CRC, not inverted, so the FCS check fails too)
in lanes 0 to 3, /E/ in lane 4, /T/ in lane 5 and idles in lanes 6 and 7 (``txc = 0xF0``). Two idle
words follow it before the next start. A frame cut by reset ends in the reset's error words.

A parity error in the body word or in the session header bank, or a session with no committed
header, is found in S-1, the cycle in which the body word arrives and the start word waits in the
MAC's input register. The start word is held back, so the port shows nothing of the frame.
``ord_risk_done`` shows the order with ``aborted = 1`` in S, two cycles after the start. For a
parity error the pair is halted and EVT_PARITY is raised after EVT_ORDER_ABORT. The
EVT_ORDER_ABORT of such an order carries the order's own ``epoch`` as pushed in [39:32] and in
[47:40] its ``dep`` with the good verdicts up to cycle S-1 cleared, the same ``dep`` that
``ord_risk_done`` shows. A bad verdict that meets the ``dep`` in S-1 takes precedence, so the
abort then has reason 1 and the parity error is not reported. A cancelled order
has taken its session's IP_ID and its ORDER_ID, so the next order carries the following values,
but it leaves ``snd_nxt`` unchanged. A parity error in a host frame's store word aborts that frame
with the abort word in place of the word.

After an order is cancelled before its start word, by its start check or by a bad verdict in S-1,
the next frame can start in the cycle of the cancelled order's ``ord_risk_done``, and its start
word is on the port two cycles later. For a cancellation at the start check that is two cycles
after the cancelled start word would have been, so an order pushed in cycle t behind an order with
a bad body has its start word in t+5 instead of t+21. Nothing of the cancelled frame reaches the
port, so no idle words are added for it.

Host frames
^^^^^^^^^^^

Host frames are written into a 4 KB store, packed four beats to a 256-bit row, and are sent only
when whole. Every frame starts on a new row, so a frame takes its length rounded up to 32 bytes.
The store holds up to eight frames. A row is written in one cycle once its fourth beat (or the
frame's last) is in, and the transmit side reads one row for every four words it sends, so
writing and reading share the RAM. When both want it in the same cycle the read goes first and the
write waits one cycle. ``s_axis_host_tready`` is low in reset, while the store or its frame list is
full, and while a finished row still waits for its write. A frame is listed, and can start, in the
cycle after its last row is written, and it waits while a ready order or the partner of a started
first leg waits. A frame longer than 4,096 bytes is dropped: the rest of its
beats are taken and thrown away, and HOST_FRAMES_DROPPED and EVT_HOST_FRAME_DROP report it. The host
must pad frames to 60 bytes.

A frame flagged for a session must be untagged Ethernet, IPv4 with IHL 5 and TCP, and at least 54
bytes long (a shorter one is sent unpatched). The TCP sequence number (bytes 38 to 41) is replaced
with the session's ``snd_nxt`` and the TCP checksum (bytes 50 and 51) is updated incrementally from
the host's checksum. ``snd_nxt`` then moves on by the TCP payload length, which is the IPv4 total
length minus 20 minus four times the TCP data offset, when the frame's last FCS byte leaves. SYN and
FIN are not counted, so the host must not flag such segments. Unflagged frames go out unchanged.

Register window (WIN_ORDER)
^^^^^^^^^^^^^^^^^^^^^^^^^^^

A body is written by filling BODY_STAGE and writing the instrument number to BODY_COMMIT. The unit
sums the staged body (ones'-complement over its 32 big-endian halfwords) in 17 cycles and writes
body, sum and parity in one RAM write, so an order reads either the old or the new body whole. A
session header is written the same way through HEADER_STAGE, PATCH_SIDE and PATCH_FIELDS and a
write of the session number to HEADER_COMMIT, which sums the fixed fields in 21 cycles and writes
the session's inactive bank. The banks swap at the first cycle in which no order frame of that
session is in flight. Staging words hold bytes little-endian: byte 4i of the body or header is in
bits [7:0] of word i.

Accesses are answered one cycle after the request is first seen, except for those in the table,
whatever the traffic.

.. list-table::
   :header-rows: 1
   :widths: 35 15 50

   * - Access
     - Answered after (cycles)
     - One cycle later when
   * - BODY_COMMIT
     - 20
     - an order start reads the body RAM in the cycle of the RAM write
   * - BODY_LOAD
     - 4
     - an order start reads the body RAM in the cycle of the RAM read
   * - HEADER_COMMIT
     - 23
     - never
   * - Write of SND_NXT, IP_ID or ORDER_ID
     - 1
     - the order path changes the same counter in that cycle (Where requests meet)

Order starts are at least two cycles apart, and so are the changes of one counter, so none of these
waits more than one cycle.

.. list-table:: Order window (0x8)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - ORDER_STATUS
     - RO
     - 0x00000000
     - Queue entries in bits [4:0], listed host frames in bits [12:8], store space taken in
       words (a multiple of 4) in bits [25:16].
   * - 0x0004
     - ORDER_ID
     - RW
     - 0x00000000
     - Order ID of the next order.
   * - 0x0008
     - ORDERS_SENT
     - RO
     - 0x00000000
     - Orders whose last FCS byte left, wrapping.
   * - 0x000C
     - ORDERS_ABORTED
     - RO
     - 0x00000000
     - Orders aborted or cancelled after their start, wrapping.
   * - 0x0010
     - HOST_FRAMES_SENT
     - RO
     - 0x00000000
     - Host frames sent, wrapping.
   * - 0x0014
     - HOST_FRAMES_DROPPED
     - RO
     - 0x00000000
     - Host frames too long for the store, wrapping.
   * - 0x0018
     - PARITY_ERRORS
     - RO
     - 0x00000000
     - Frames aborted by a parity error, wrapping.
   * - 0x001C
     - UNVERIFIED_SENDS
     - RO
     - 0x00000000
     - Orders found standing by a bad verdict, wrapping.
   * - 0x0020
     - PARITY_INJECT
     - RW
     - 0x00000000
     - Bit 0 inverts the parity stored by the next body commit, bit 1 that of the next header
       commit and bit 2 that of the next host frame store row. Each bit clears itself when its
       write is made.
   * - 0x0100
     - BODY_STAGE
     - RW
     - 0x00000000
     - Body staging, 16 entries, stride 0x4.
   * - 0x0140
     - BODY_COMMIT
     - WO
     - 0x00000000
     - Instrument in bits [9:0]: writes BODY_STAGE with its sum and parity to that body.
   * - 0x0144
     - BODY_LOAD
     - WO
     - 0x00000000
     - Instrument in bits [9:0]: reads that body into BODY_STAGE and its sum into BODY_SUM.
       Answers with an error on a parity error.
   * - 0x0148
     - BODY_SUM
     - RO
     - 0x00000000
     - Sum of the last body committed or loaded, in bits [15:0].
   * - 0x0200
     - HEADER_STAGE
     - RW
     - 0x00000000
     - Header staging, 14 entries, stride 0x4. Bytes 54 and 55 are ignored.
   * - 0x0238
     - PATCH_SIDE
     - RW
     - 0x00000000
     - Staging of the side patch: offset in bits [5:0], buy code in bits [15:8], sell code in
       bits [23:16].
   * - 0x023C
     - PATCH_FIELDS
     - RW
     - 0x00000000
     - Staging of the field patch (fields below).
   * - 0x0240
     - HEADER_COMMIT
     - WO
     - 0x00000000
     - Session in bits [1:0]: writes the staged header and patch to that session's inactive bank.
   * - 0x0400
     - SND_NXT
     - RW
     - 0x00000000
     - The session's next TCP sequence number, 4 entries, stride 0x20.
   * - 0x0404
     - IP_ID
     - RW
     - 0x00000000
     - The session's next IPv4 ID in bits [15:0], 4 entries, stride 0x20.
   * - 0x0408
     - SESSION_STATUS
     - RO
     - 0x00000000
     - Active bank in bit 0, swap pending in bit 1, header committed in bit 2, 4 entries, stride
       0x20.
   * - 0x040C
     - SESSION_SUMS
     - RO
     - 0x00000000
     - Sums of the active bank: TCP in bits [15:0], IPv4 in bits [31:16], 4 entries, stride 0x20.

.. list-table:: PATCH_FIELDS fields
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 5:0
     - PRICE_OFFSET
     - Body offset of the price.
   * - 13:8
     - SIZE_OFFSET
     - Body offset of the size.
   * - 21:16
     - ID_OFFSET
     - Body offset of the order ID.
   * - 24
     - LITTLE_ENDIAN
     - The 4-byte fields are little-endian when set.

The IPv4 sum covers header bytes 14 to 33 without the total length, ID and checksum. The TCP sum
covers bytes 34 to 53 without the sequence number and checksum, plus the addresses, protocol 6 and
TCP length 84. Any offset not listed, a session number past the last session and an instrument
past the last instrument answer with an error.

Parity errors can be injected for tests. While bit 0 of PARITY_INJECT is set, the next body write
(the RAM write of a BODY_COMMIT) stores its parity inverted, and the bit clears in the cycle of that
write. Bit 1 does the same for the next header commit, whose bank then fails its parity check. An
order that reads the body or the bank is cancelled before its start word, its pair is halted and
EVT_PARITY and EVT_ORDER_ABORT are raised, exactly as for a real parity error. A BODY_LOAD of that
body answers with an error. Committing the body or header again, with the bit clear, repairs it.
Writing 0 takes back an injection that has not been used.

Bit 2 inverts the parity of the first beat of the next row written to the host frame store, and
clears in the cycle of that row's write. The frame that holds the row is aborted at that beat's
word, with the abort word in place of the word, and EVT_PARITY reports the host store with the
frame's session, as for a real fault. The beat of row r of a frame is its data word 4r, so a fault
in the first row aborts the frame right after its start word. Only the stored row is wrong, so the
next frame written over that row is good.

Where requests meet
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Order start and a body commit or load in the same cycle
     - The order reads the RAM. The host access waits for the next free cycle.
   * - Body commit for an instrument whose order is queued or on the wire
     - An order that starts before the RAM write uses the old body whole, any later one the new
       body.
   * - Header commit for a session with a frame in flight
     - The frame keeps its bank. The new bank becomes active after the frame.
   * - Host write of SND_NXT while an order or a flagged host frame of that session commits
     - The commit goes first and the host write lands one cycle later, so the host's value stays.
       The same holds for IP_ID and ORDER_ID against an order start. Write these only while the
       session is quiet.
   * - Verdict in the cycle an order is chosen to start
     - The masks apply to the choice: an entry with a bad id is dropped and does not start, and
       an entry whose last open id turns good can start in that cycle.
   * - Bad verdict that drops the listed partner of a started first leg in the cycle it would be
       chosen
     - Nothing starts in that cycle, not even a host frame. The next ready order starts one cycle
       later.
   * - Bad verdict in the cycle an order's last FCS byte is loaded (V = D-1)
     - The order is aborted.
   * - Verdicts in the cycle an order's last FCS byte is on the port (V = D)
     - A good id counts as seen, and the order stands only if bits remain. A bad id halts the pair
       at once.
   * - Good and bad ids in one cycle
     - Both apply. An entry whose ``dep`` holds a bad id is dropped or aborted whatever else turns
       good.
   * - Order ready and host frame stored in the same cycle
     - The order starts first.
   * - Host row write and transmit row read in the same cycle
     - The read goes first. The write waits one cycle.

Events
^^^^^^

The instrument, session and pair of an order are packed in ``aux`` as pair in bits [7:0], session
in bits [9:8] and instrument in bits [25:16].

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 20 18 18

   * - Code
     - flags
     - id
     - aux
     - data0
     - data1
   * - EVT_ORDER_SENT
     - bit 0: sent before its verdict (below)
     - order ID [15:0]
     - pair, session, instrument
     - time of day at the start word
     - order ID in [31:0], stamp in [47:32], tick-to-trade cycles in [63:48]
   * - EVT_ORDER_ABORT
     - reason: 1 bad verdict, 2 body parity, 3 header parity, 4 no header
     - order ID [15:0]
     - pair, session, instrument
     - time of day at the start word, 0 if it never left
     - order ID in [31:0], epoch in [39:32], ``dep`` in [47:40]
   * - EVT_UNVERIFIED_SEND
     - bit 0: pair kept by mask
     - order ID [15:0]
     - pair, session, instrument
     - epoch in [7:0], ``dep`` at the bad verdict in [15:8]
     - order ID
   * - EVT_PARITY
     - 2 body, 3 header, 5 host store
     - instrument (body) or session
     - pair, session, instrument (orders), session in [9:8] (host frames)
     - 0
     - 0
   * - EVT_HOST_FRAME_DROP
     - 0
     - session
     - bytes taken when the drop began
     - 0
     - 0

Bit 0 of EVT_ORDER_SENT is set when the order's ``dep`` still holds an id after the good mask of
cycle D, the cycle of its last FCS byte. Good verdicts shown in any cycle up to D, D included,
clear it, even when they came after the start word. The bit is therefore set for exactly the
standing orders, and a bad verdict after the event can halt the pair only of an order whose bit
is set. The ``dep`` of EVT_ORDER_ABORT is the order's remaining ``dep`` in the cycle of the abort,
which for a bad verdict holds the bad id.

Each event source has one holding register ahead of the event output. An event that finds its
register still full is dropped, and ``evt_drop`` (``tbt_unit_drop_t``) gives the number of events
dropped, one cycle after the cycle in which they were raised. Unverified sends wait instead of
being dropped, which leaves three sources that can drop, and the count ranges from 0 to 3. For
example, an order aborted on parity raises EVT_ORDER_ABORT and EVT_PARITY in the cycle of its
``ord_risk_done``. If a host frame drop is raised in the same cycle while the registers of all
three are still full, ``evt_drop`` shows 3 in the next cycle.
