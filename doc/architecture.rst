Tabiteuea-T2T architecture
==========================

Tabiteuea-T2T is a tick-to-trade engine for 25 Gb/s Ethernet. Two redundant market data lines come
in, quotes update a speculative top of book for 1,024 instruments, four lanes evaluate 256
cointegrated pairs exactly, and orders leave on a third port over four TCP sessions whose sequence
numbers the hardware owns. The path from the last byte of a price to the first word of an order is a
fixed 26 cycles at 390.625 MHz. This page explains how the block is built, for a colleague who is new
to it. The interface specification gives every port, register and rule that a test can see.

The main idea
-------------

Orders leave before the frame that triggered them has been checked. The FCS of a 1,500-byte datagram
arrives about 190 cycles after its first price, so waiting for it would cost far more than the
whole path. We therefore let every frame write speculatively, and keep enough of the old state to undo
it when the frame turns out bad. Each frame on the merged stream opens an epoch, named by one of four
ids. Both lines can have a frame open at once, each of its own channel, and a replay can run beside
them, so up to three epochs are open. An instrument belongs to one channel, so a book row or a leg
mirror has at most one open writer. Such an entry is kept twice, as a committed and a speculative
copy, with a pointer, a flag and the writer's id per entry in flops. A good verdict flips the pointer
of every entry flagged with its id in one cycle, and a bad one clears those flags in one cycle. No
RAM is rewritten, so rollback costs two cycles whatever the frame did.

A pair can have its legs on two channels, so its decision may read state that another open frame
wrote. Each decision therefore carries a dependency mask: its own frame and every open frame whose
speculative state it read. The pair's trigger state is kept as a committed version and up to two
speculative versions with their masks. A good verdict clears its bit in every mask, and a bad one
drops every version, action and queued order whose mask holds it. The other frame keeps its own
writes and loses only what it decided on the bad frame's state.

State that an order owns (positions, tokens and the TCP sequence number) is never speculative. It is
committed when the order's last FCS byte leaves the port. Until then the order waits in a flop queue
with its dependency mask, and every check adds the queued orders that match it. A bad verdict drops
the queued orders that depend on it and aborts the one on the wire if it does.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Module
     - Cycles
     - Job
   * - ``tbt_rx_mac`` (2)
     - 2
     - XGMII receive, starts in lane 0 or 4, 802.1Q, IPv4 and UDP parse, channel match, running
       CRC-32, header checks, the frame's verdict in the cycle after its FCS word
   * - ``tbt_line_arb``, ``tbt_replay_buf`` (2)
     - 1
     - Sequence tracking per channel, first arrival wins, standby and held copies in a paged
       replay buffer per line, replay, gaps and stale channels, epochs and the verdict broadcast
   * - ``tbt_msg_extract``
     - 3
     - 16 programmable templates, one frame state per context, a token as soon as the deciding
       price has landed, the merge of the contexts' tokens, sizes on a path of their own
   * - ``tbt_book``
     - 2
     - Top of book with two slots per row, forwarding of in-flight writes, band, crossed and parity
       checks, the instrument table and the limit fan-out
   * - ``tbt_pair_lane`` (4)
     - 13
     - Leg mirrors, double-buffered parameters, exact r and z, trigger state machines, risk
       pre-checks
   * - ``tbt_risk``
     - 2
     - Combines the lanes' actions of one message in lane order, positions, token buckets, kill and
       heartbeat
   * - ``tbt_order_tx``
     - 3
     - Order queue, oldest ready order first, bodies and session headers, patching, checksums, snd_nxt, host frames, FCS and
       abort
   * - ``tbt_time_stats``
     - 
     - Time of day, cycle stamps, tick-to-trade histogram
   * - ``tbt_ctrl``
     - 
     - AXI4-Lite, register windows, event queue, interrupt

The budget adds up to 26. A unit that could finish early pads inside itself, so the figure does not
depend on the template, the start lane or the load.

Feed path
---------

Each receive MAC passes the words of a matched frame on exactly as received, two cycles later, with a
byte mask of the UDP payload lanes and the payload offset of lane 0. Nothing is realigned, so no field
waits for the rest of its word. A frame may start in lane 0 or lane 4, because a 25GBASE-R sender
aligns starts to four bytes and about half the frames of a busy line start in lane 4. The MAC also
pulls the datagram's sequence number out of the payload and forms the verdict in the cycle of the
last FCS byte.

The arbiter compares each copy's sequence number with its channel's expected number, modulo 2^32.
The first copy of the expected number wins and goes onto the merged stream live, one cycle later, in
its own line's context. The merged stream has three frame contexts: live A, live B and buffer. Line A
can be in the middle of a 1,500-byte frame of one channel when line B's first copy of another
channel's frame arrives, and both must be decided at the fixed latency, so they travel side by side.
The other line's copy of the winner's number is stored as a standby in its line's replay buffer until
the winner's verdict. Copies from the future are held there too. The buffer context carries standby
replays and held frames in the space the live contexts leave, up to 16 bytes a cycle when neither
line has a live frame. When the winner fails, the standby replays ahead of later frames of its
channel, because a channel has at most one open frame. The replay buffers are paged with a free
list, so a frame held for a long time on a quiet channel does not block a busy one. A gap waits for a
programmable window and then moves the channel on, with an event and a stale mark.

The extractor walks the merged stream byte by byte, finds the messages of each datagram from their
length fields and matches each message's type against 16 templates. Each template gives the offset,
width and byte order of its fields. A token leaves as soon as the deciding price has landed. The
extractor keeps one frame state per context and merges their tokens into one a cycle. The two live
contexts can each decide a price token in the same cycle, so the merge has a nominal cycle of its own,
and when both do, line A's token skips it and its orders are held a cycle at the order port instead.
Everything else (buffer tokens and templates whose price ends early in the message) takes the free
cycles in order. Sizes never enter the decision path. They go to the book's own size array as they
land.

Decision path
-------------

The book merges each token into its instrument's row and hands every lane, two cycles later, the new
top, the committed top and the instrument's pair slot in that lane. An instrument is a leg of at most
one pair per lane, so a message reaches at most four pairs and each lane handles at most one pair
per message.

The host shares the book's RAM read ports with the tokens and has no ready towards the extractor.
A live token always goes first. A host table read or slot refresh takes a cycle without a token,
and while it waits the book raises ``book_ext_hold``, a flop that keeps the extractor's waiting
tokens off the port after each cycle that shows a token, so only live tokens can delay it. Each such
access can take one cycle from the waiting tokens, and the book allows two per stretch of waiting
tokens, so an access beyond that waits for the extractor's queues to empty. The instrument table keeps each entry's channel, session and slots twice, each copy with its
own parity bit, so a single fault still tells the book which pairs to inhibit.

A lane keeps its own copy of both legs' prices for each pair, written at one fixed stage, so it needs
no second read port on the book. It forms each leg's price in half ticks and computes
r = P_A * 2^24 - beta * P_B - mu in 66 bits and z = r * (1/sigma) in 98 bits, exactly. Each
multiplier forms its 16x16 partial products in one stage and adds them, with the addends, as one sum
in the next, which synthesis builds as an adder tree with a carry network timed for the path. The
stages that remain only delay the result (three for r, two for z). The
thresholds are compared with the exact z, so every decision is exact. Only the z reported in events
is rounded to Q8.16.

During the math the lane also pre-checks every order it could send against its legs' limits, and it
samples the committed positions and the queued orders. The risk gate then has two cycles to settle
what the lanes share. It resolves the lanes of one message in lane order, so a failing lane never
delays the one above it, and it subtracts the orders it passed after a lane took its position sample.
In the first cycle it registers, for every set of lower lanes that could pass, what each leg's
position, the buckets and the queue have left. The orders pushed in cycles 19 to 21 are summed
apart, once for each leg, so that no position sum of that cycle has more than a dozen terms. The
second cycle then holds one sum and compare per result ahead of the choice by the passes of the
message just ahead and the lane-order muxes.

Order path
----------

The order builder keeps issued orders in a 16-entry flop queue. An order to an idle port starts three
cycles after it enters the queue. The oldest order that is ready starts next, so an order waiting for
its frame's verdict in verify mode never holds back a later one in cut-through mode, and the IPv4 ID
and snd_nxt are given at the start so that every session stays in sequence. The frame is the session's header, the instrument's 64-byte body
with side, price, size and order ID patched in, and the FCS. Each body is one RAM word with its
ones'-complement sum and parity, so the header checksums are finished from stored sums and patched
values while the first header words stream. The engine owns each session's snd_nxt, and host frames
from the AXI4-Stream port are patched to follow the orders.

When a bad verdict arrives while its order is on the wire, the rest of the frame is replaced by an
/E/ word and a corrupted FCS, and snd_nxt is not advanced. An order whose last FCS byte has already
left stands. We keep up to 16 standing orders whole in a table, with their order IDs for the
event, and beyond that only a mask of open ids per pair, so a standing order never has to wait for
room. A bad verdict halts every pair that depends on it and an event reports each unverified send.

Control
-------

The control unit decodes AXI4-Lite into one window per unit and holds each access on the unit's host
port until the unit answers, so a unit's datapath always goes first. A write to the risk window is
taken beside such an access, so a kill or heartbeat never waits on traffic. Wide table entries are
staged and committed with one write. Every unit's events are merged into one queue of 64 records and leave on
``m_axis_evt`` four beats a record, with the time of day when they were queued.

Memories
--------

Every RAM sits behind ``tbt_ram_1rw`` or ``tbt_ram_1r1w``. The behavioural models are used in
simulation. For synthesis, arrays over 4,096 bits map to the ASAP7 ``fakeram7`` and ``fakeregfile``
macros, tiled in width and depth, and smaller arrays stay in flops. A 1R1W array that only fits a
single-port macro is split into register-file tiles.

Reset
-----

There is one clock and one reset. The reset input is asynchronous and its release passes through a
two-flop synchronizer. Every control flop is reset, RAM contents are not, so every table row carries a
valid state in flops or is written before use. The order port's output register resets to error
words, so a frame cut by reset is seen as aborted.

Where the design stands
-----------------------

The known issues list in the README says which parts of the plan are not yet built or not yet
measured.
