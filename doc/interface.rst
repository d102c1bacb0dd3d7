Tabiteuea-T2T interface specification
=====================================

Tabiteuea-T2T takes two redundant market data lines, A and B, from 25GBASE-R PCS receive interfaces,
keeps a speculative top of book for the instruments in the firm's quote messages, evaluates the
cointegrated pairs that each quote touches and sends orders on a third 25GBASE-R port. This document
specifies what is seen at the ports and in the registers, fully enough to write a reference model from
it. The design behind it is described in the architecture description.

Everything runs on one clock at 390.625 MHz (2.56 ns), the 64-bit word rate of 25GBASE-R. Numbers in
this document are decimal unless written with ``0x``. Multi-byte register fields are little-endian in
the 32-bit registers. Bytes on the XGMII-style interfaces are numbered by lane, lane 0 first on the wire.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 22 6 72

   * - Port
     - Dir
     - Meaning
   * - ``clk``
     - in
     - The one clock, 390.625 MHz.
   * - ``rst_n``
     - in
     - Asynchronous active-low reset. Assertion takes effect at once; release is synchronized
       inside the block and takes effect on the third rising edge of ``clk`` after ``rst_n`` rises.
   * - ``feed_a_rxd[63:0]``, ``feed_a_rxc[7:0]``
     - in
     - Line A receive, XGMII style. ``rxc[i]`` marks lane ``i`` (``rxd[8i+7:8i]``) as a control
       character. No valid signal and no backpressure: one word every cycle.
   * - ``feed_b_rxd[63:0]``, ``feed_b_rxc[7:0]``
     - in
     - Line B receive, as line A.
   * - ``ord_txd[63:0]``, ``ord_txc[7:0]``
     - out
     - Order port transmit, XGMII style, driven from a register. Frames start with /S/ in lane 0.
       During reset every lane carries /E/ (``0xFE``, ``txc = 0xFF``). Idles follow reset.
   * - ``s_axil_*``
     - slave
     - AXI4-Lite, 20-bit byte address, 32-bit data: ``awvalid``, ``awready``, ``awaddr[19:0]``,
       ``awprot[2:0]``, ``wvalid``, ``wready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``bvalid``,
       ``bready``, ``bresp[1:0]``, ``arvalid``, ``arready``, ``araddr[19:0]``, ``arprot[2:0]``,
       ``rvalid``, ``rready``, ``rdata[31:0]``, ``rresp[1:0]``.
   * - ``s_axis_host_*``
     - slave
     - Host frames for the order port: ``tvalid``, ``tready``, ``tdata[63:0]``, ``tkeep[7:0]``,
       ``tlast``, ``tuser[2:0]`` = {sequence patch enable, session[1:0]}, sampled with the first beat.
   * - ``m_axis_evt_*``
     - master
     - Events: ``tvalid``, ``tready``, ``tdata[63:0]``, ``tlast``. Four beats a record.
   * - ``irq``
     - out
     - Level interrupt, registered.

The constraints assume the following port timing, which the integration must meet. The feed
inputs (``feed_a_rxd``, ``feed_a_rxc``, ``feed_b_rxd`` and ``feed_b_rxc``) arrive at most 204.8 ps
(8% of the period) after the rising edge of ``clk``, and every other input at most 768 ps (30%).
Every output is valid at least 768 ps before the next rising edge. Every input and output has a
minimum delay of 20 ps. ``rst_n`` is not timed, because only the reset synchronizer takes it.

The order port's receive direction does not enter the block. The host's TCP stack sees it elsewhere on
the card.

Parameters
----------

Every size is a parameter of ``tbt_top``. The block is specified and tested at the default sizes. The
formal proofs run at the small sizes.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Proof size
     - Meaning
   * - ``NUM_INSTRUMENTS``
     - 1024
     - 4
     - Instruments in the book and the instrument table
   * - ``NUM_PAIRS``
     - 256
     - 2
     - Pairs, pair ``p`` in lane ``p mod 4`` at row ``p div 4``
   * - ``NUM_LANES``
     - 4
     - 4
     - Pair lanes
   * - ``NUM_SESSIONS``
     - 4
     - 2
     - TCP sessions on the order port
   * - ``NUM_CHANNELS``
     - 4
     - 4
     - Sequenced feed channels
   * - ``REPLAY_BYTES``
     - 16384
     - 16384
     - Replay buffer per line
   * - ``REPLAY_FRAMES``
     - 16
     - 2
     - Held frame descriptors per line
   * - ``NUM_TEMPLATES``
     - 16
     - 16
     - Message templates

Clock and reset
---------------

There is one clock domain and one reset. While reset is asserted, and until its synchronized release
has taken effect, every AXI port refuses transfers (``awready``, ``wready``, ``arready`` and
``s_axis_host_tready`` are low, ``m_axis_evt_tvalid`` is low), the order port sends error words and
feed words are ignored. If ``rst_n`` is high from cycle r on, the synchronized reset deasserts in cycle r+2. The
AXI4-Lite port accepts its first transfer in cycle r+3 at the earliest, and the other ports follow
their sections. A frame that was on a feed line when reset ended is
ignored up to its end. A frame that was on the order port when reset asserted ends in error words, so
the far end sees it aborted.

After reset every flag, pointer and counter is known and every register holds its reset value. RAM
contents are not known, so every table row is invalid until the host writes it, and no pair trades
until the host enables it.

Latency, verdict and rollback
-----------------------------

These cycle definitions are the ones every test measures.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Figure
     - Definition
   * - Cycle 0
     - The cycle in which the receive word holding the last byte of the deciding price is on
       ``feed_a_rxd`` or ``feed_b_rxd``. The deciding price is the price field of a one-sided
       message, or the later-ending of the two price fields of a two-sided message.
   * - Cycle 26
     - The cycle in which the transmit word holding the order's /S/ is on ``ord_txd``. With the
       order port idle, every order of a live frame starts in cycle 26, whatever the template's
       placement, start lane, feed load and the other line's traffic, for templates that follow the
       latency rule below.
   * - F
     - The cycle in which the receive word holding the last byte of a frame's FCS is on the port.
   * - Verdict
     - Formed in cycle F and broadcast to every state unit in cycle F+1, as a bit of the good or
       the bad mask of ``tbt_verdict_t`` (see Frame contexts and epochs).
   * - Rollback
     - After a bad verdict, every read in cycle F+2 or later sees the committed state, and the next
       frame's first message sees it too. A good verdict commits the frame's updates in the same way.

Latency rule. A template qualifies when its instrument, side and type fields end no later than its
price field and its price ends at message offset 15 or later. Messages are at least 16 bytes long, so
two price ends of one frame of qualifying templates are then at least 16 bytes apart, and a live
context decides at most one price token every two cycles. The 26-cycle figure holds for messages of
qualifying templates. Other templates are still processed, and their tokens take free cycles of the
decision path in order. The message extractor section states their latency.

Allowed delays. An order waits for a host frame or an earlier order already on the order port; the
figure applies when the port is idle. A frame whose channel already has an earlier frame open or
waiting in a replay buffer is delivered behind it from the buffer, because order within a channel
comes first. Such a frame is not live, and the figure does not apply to its orders. Nothing else
delays a live frame: the other line's frames travel beside it.

Main path cycles
^^^^^^^^^^^^^^^^

The main path has a fixed budget of 26 cycles. A unit that finishes early pads inside itself. The
cycle of each interface for a message whose deciding price is on the feed port in cycle 0:

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Interface
     - Cycle
     - Note
   * - ``mac_arb_beat``
     - 2
     - Receive MAC: input register, parse, CRC.
   * - ``arb_ext_beat``
     - 3
     - Line arbiter: the word in its line's live context.
   * - price token decided
     - 5
     - Extractor: field window and field mux, two cycles.
   * - ``ext_book_token``
     - 6
     - Extractor: the merge register. An early token is shown in cycle 5.
   * - ``book_lane_msg``
     - 8
     - Book: row read, merge, leg price (cycle 7 for an early token).
   * - ``lane_risk_action``
     - 21
     - Pair lane: 13 cycles (cycle 20 for an early token).
   * - ``risk_ord_push``
     - 23
     - Risk gate: 2 cycles (cycle 22 for an early token).
   * - ``ord_txd`` with /S/
     - 26
     - Order builder and transmit: 3 cycles, and 4 for an early order (held one cycle).

Frame contexts and epochs
-------------------------

The merged stream from the line arbiter to the extractor has three frame contexts: live A, live B
and buffer. Their codes, which a price token's ``ctx`` and the context field of the book's
price-path events carry, are ``CTX_LIVE_A`` = 0, ``CTX_LIVE_B`` = 1 and ``CTX_BUF`` = 2. A merged
beat (``tbt_mrg_beat_t``) has one part per context. A live context carries its own line's winner, 8
bytes a cycle in lanes 0 to 7, and is never held. The buffer context carries standby replays and
held frames, one frame at a time, in the space the live contexts leave: 16 bytes when neither live
context holds a frame, 8 when one does and none when both do. Only the buffer part is backpressured
(``ext_arb_ready``), and it yields within a cycle when a live winner starts.

A winner goes live in its own line's context when nothing of its channel is open or waits ahead of
it in either replay buffer. Otherwise it is stored and delivered from the buffer behind those frames.
A channel has at most one open frame: a frame is not delivered, live or from a buffer, before the
verdict of its channel's previous frame has been applied. The line arbiter decides at a frame's first
part, before its sequence field has landed, whether it starts live, so a live frame is tentative
until that landing. Each line may start a tentative frame of one channel, and the landings keep at
most one of them. The other is withdrawn: its later parts carry no byte and its id is shown in the
bad mask, although the frame itself is not bad. Only datagram header bytes can reach the extractor
before the landing, so no message of two frames of one channel is ever open at once.

Every frame delivered on the merged stream before its verdict is known takes an epoch id from a
pool of NUM_EPOCHS = 4 ids (``EPOCH_W`` = 2 bits), the lowest-numbered free one. At most three are
open at once, one per context. Each part carries its frame's ``epoch`` and ``open``, which is set
while the epoch has no verdict applied. A frame whose verdict is already known when its first part
is shown (a replay from a buffer of a frame checked good) takes no id and carries ``open`` clear on
every part (``epoch`` zero), so its writes go straight to the committed state.

Verdicts are broadcast on ``arb_all_verdict`` (``tbt_verdict_t``) as a good mask and a bad mask over
the pool, so that two frames ending in one cycle are applied together. The masks never share a bit.
Every record that holds an id or a mask, in every unit and pipeline stage, applies the masks in the
cycle they are shown:

* a record with ``open`` set and its ``epoch`` in the good mask has ``open`` clear from then on, and
  a write it makes in that cycle goes to the committed state;
* a record with ``open`` set and its ``epoch`` in the bad mask is squashed: it writes nothing and
  sends nothing;
* a dependency mask loses every bit of the good mask, and a record whose dependency mask meets the
  bad mask is squashed, with the exceptions the order builder states for orders already started.

An id shown in a verdict in cycle V is given to a new frame no earlier than a part shown in cycle
V+1, so no record still holds it when it is reused.

Merge order
^^^^^^^^^^^

The extractor keeps one frame state per context and sends at most one price token a cycle on
``ext_book_token``. A token is *decided* in the cycle in which it leaves the field stages, two
cycles after the beat holding its deciding byte was shown on ``arb_ext_beat`` (cycle 5 of the main
path). Each context has a wait queue. In each cycle:

1. A token decided by a live context is *live* when its template qualifies and its context's wait
   queue is empty at the start of the cycle (a waiting token shown in that cycle still counts). Every other token (of a non-qualifying template, of a
   context with tokens waiting, or of the buffer context) joins its context's wait queue in message
   order.
2. A live token is shown one cycle after it was decided, through the merge register. When both live
   contexts decide a live token in the same cycle, line A's token is shown in the cycle it was
   decided, with ``early`` set, and line B's token one cycle later through the register. Neither
   live context decided a token in the cycle before, so the register then holds no live token.
3. In a cycle in which no live token is shown, the oldest waiting token is shown: the one decided
   first, then line A's before line B's, then the buffer's. A waiting token is shown one cycle after
   it was decided at the earliest. No waiting token is shown in a cycle that follows a cycle with
   ``book_ext_hold`` set and a token shown. The book keeps that cycle for a host access unless a
   live token takes it. A cycle with the hold set and no token shown is the host's, and the cycle
   after it is free.

The order of tokens on ``ext_book_token`` is therefore by the cycle of their landing, line A before
line B, then buffered tokens, except that tokens of one context never pass each other. An early
token's orders are held one cycle before they start, so every live order still starts in cycle 26.
The reference model follows these rules.

Sizes take their own path. Each message with size fields gives one size token
(``tbt_size_token_t``) on ``ext_book_size``, once its last size field, its price fields and its
instrument, side and type fields have landed. The size token carries the message's prices (zero for
a side the message does not carry), so it is decided in the same cycle as its message's price token
or later, never before. Size tokens never enter the decision path. The book writes sizes into an
array of their own with its own slots and flags, under the same rules as the prices, and drops the
sizes of a message whose prices are outside the band, so a quote that the band check drops leaves
the book unchanged, sizes included (see the book section).

A live token is never moved by a host access. A host access to the book's tables (an instrument
table read, and the old-entry read and the refresh of a slot commit) can raise ``book_ext_hold``
while it waits, and then takes the first cycle that no live token takes, ahead of every waiting
token and every buffer token. Such an access costs the waiting tokens at most one cycle, the one it
takes. The live contexts cannot be held back, so holds may take at most two cycles from the waiting
tokens while tokens wait in the extractor without a break (message extractor section, Wait queues
and backpressure). The book keeps that budget. It raises the hold only while the stretch has a
cycle left, and for a commit's old-entry read only while it has two, so that the commit's refresh
always finds one. An access that finds the budget spent waits, with the hold clear, until the
extractor's queues have emptied. The book section gives the bounds on both waits.

Channels of instruments
^^^^^^^^^^^^^^^^^^^^^^^

Each instrument entry names its channel. A price or size token for an instrument whose entry names
another channel is dropped, counted (CHANNEL_MISMATCH) and reported with EVT_CHANNEL_MISMATCH. A
book row, a size row or a lane's leg mirror therefore has at most one open writer, the open frame
of its instrument's channel.

Dependencies
^^^^^^^^^^^^

A decision depends on its own frame and on every open frame whose speculative state it read: the
other leg's mirror in the lane and the pair's trigger state. It carries that set as a dependency
mask (``dep``) over the pool. A pair's legs belong to at most two channels, so ``dep`` has at most
two bits set. The lane keeps the pair's trigger state as a committed version and up to two
speculative versions with their masks (pair lane section). The risk gate and the order builder carry
``dep`` with every action and order. A bad verdict squashes every message, action and queued order
that depends on it, aborts the order on the wire if it depends on it, and restores positions, tokens
and ``snd_nxt``. An order whose last FCS byte left before the bad verdict of any id in its mask
stands, its pair is set HALTED and EVT_UNVERIFIED_SEND is raised. The other frame's own writes
stand: a message of another frame that only read the bad frame's state keeps its own book and
mirror writes, and loses its decision and its trigger-state write, which is not made again.

Stream formats
--------------

Feed frames are Ethernet II, optionally with one 802.1Q tag, IPv4 (IHL 5 to 15) and UDP. A frame
belongs to a channel when its IPv4 destination address and UDP destination port match an entry of
the receiving line's channel table. The UDP payload is one datagram in the firm's format: a datagram
header that holds the sequence number, then messages back to back to the end of the payload. The
positions of the sequence, length and type fields and the layout of each message template are
programmed, so no exchange protocol is built in. The message extractor section gives the fields.

Order frames are Ethernet II, IPv4 without options and TCP without options (54 header bytes),
followed by a 64-byte body taken from the order body table and patched with side, price, size and
order ID, and the FCS. The order builder section gives the patching and checksum rules.

Register map
------------

The AXI4-Lite address selects a unit's window with bits [19:16]. Offsets within a window are byte
offsets of 32-bit registers. Only full-word writes are performed: a write with ``wstrb`` other than
``0xF`` answers SLVERR and changes nothing. An access to a window or offset that does not exist
answers SLVERR, and so does a read that finds bad parity in the entry it reads. A read of a
write-only register answers OKAY with zero in the control, receive MAC, extractor, lane and time
windows, and SLVERR in the book, risk and order windows. A write to a read-only register changes
nothing. It answers SLVERR in the line arbiter, book, lane, risk and order windows, and OKAY in the
control, receive MAC, extractor and time windows, except that in the receive MAC and extractor
windows a write to a read-only register of an entry with bad parity answers SLVERR, as a read of it
does. The control unit holds at most one access, and beside it up to four risk window writes, which
are taken within a bound of the held access's bound (control unit section). A unit may hold an
access while its datapath goes first, but it answers every access within a bound given in its
section, whatever the traffic. An access that waits for a free datapath cycle and has found none
within HOST_WAIT_CYCLES (256) cycles of the first cycle it is on the unit's host port answers SLVERR
and changes nothing.

.. list-table::
   :header-rows: 1

   * - Window (addr[19:16])
     - Unit
     - Section
   * - 0x0
     - Control and events
     - Control unit
   * - 0x1
     - Receive MAC, line A
     - Receive MAC
   * - 0x2
     - Receive MAC, line B
     - Receive MAC
   * - 0x3
     - Line arbiter and sequence tracker
     - Line arbiter
   * - 0x4
     - Message extractor
     - Message extractor
   * - 0x5
     - Book and instrument table
     - Book
   * - 0x6
     - Pair lanes (pair ``p`` at offset ``p * 0x40``, common registers from ``0x4000``)
     - Pair lane
   * - 0x7
     - Risk gate
     - Risk gate
   * - 0x8
     - Order builder
     - Order builder
   * - 0x9
     - Time and statistics
     - Time and statistics

In the lane window, offsets below ``0x4000`` belong to pair ``offset[13:6]``, which the control unit
sends to lane ``offset[7:6]``. A write at ``0x4000`` or above goes to all lanes in the same cycle,
and the access ends when the last lane has answered. No lane waits for its datapath on these
registers, so every lane answers in the cycle after the request and none gives up. A read there is
answered by lane 0.

Events
------

Every event is one record of four 64-bit beats on ``m_axis_evt``, with ``tlast`` on the fourth.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Content
   * - 0
     - [63:56]
     - Event code
   * - 0
     - [55:52]
     - Unit that raised it (the window number of the unit, lanes all 0x6)
   * - 0
     - [51:48]
     - Flags, by code
   * - 0
     - [47:32]
     - Identifier: instrument, pair, channel or session, by code
   * - 0
     - [31:0]
     - Auxiliary field, by code
   * - 1
     - [63:0]
     - Data word 0, by code
   * - 2
     - [63:0]
     - Data word 1, by code
   * - 3
     - [63:0]
     - Time of day in ns when the event entered the event queue

.. list-table:: Event codes
   :header-rows: 1

   * - Code
     - Name
     - Raised by
   * - 0x01
     - FRAME_BAD
     - Line arbiter, for a frame that took part in arbitration and failed its verdict
   * - 0x02
     - GAP
     - Line arbiter
   * - 0x03
     - STALE
     - Line arbiter
   * - 0x04
     - REPLAY
     - Line arbiter
   * - 0x10
     - MSG_SHORT
     - Message extractor
   * - 0x11
     - MSG_OVERRUN
     - Message extractor
   * - 0x20
     - BAND
     - Book
   * - 0x21
     - CROSSED
     - Book
   * - 0x22
     - PARITY
     - Any unit with a parity-protected table
   * - 0x30
     - TRIGGER
     - Reserved, not raised
   * - 0x31
     - RISK_FAIL
     - Risk gate
   * - 0x32
     - PENDING_TIMEOUT
     - Pair lane
   * - 0x33
     - UNVERIFIED_SEND
     - Order builder
   * - 0x34
     - SHADOW
     - Pair lane
   * - 0x40
     - ORDER_SENT
     - Order builder
   * - 0x41
     - ORDER_ABORT
     - Order builder
   * - 0x42
     - HOST_FRAME_DROP
     - Order builder
   * - 0x50
     - KILL
     - Risk gate
   * - 0x51
     - HEARTBEAT_LAPSE
     - Risk gate

Each unit's section gives the identifier, flags, auxiliary field and data words of the codes it
raises. Events are queued in the order the control unit takes them, one a cycle, round robin over the
units. When the queue is full an event is dropped and counted, and the overflow interrupt cause is
set. A unit that drops events in its own buffers reports them on ``evt_drop``, either as the
number dropped in a cycle (``tbt_unit_drop_t``, 0 to 15) or as one pulse for each, as its section
says. Every event a unit raises therefore either enters the queue or is counted in
CTRL_EVT_OVERFLOW.

Where requests meet
-------------------

Wherever two requests can meet on one entry or resource, the unit's section states the outcome or that
the order is free. The table lists the meetings and the section that settles each.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Where settled
   * - Host write and datapath on one table entry
     - Each unit's section. The datapath goes first and the host access is held.
   * - Parameter swap and a message in a lane
     - Pair lane: the swap applies between two message tokens, and a message uses the bank it
       latched at lane entry.
   * - Host pair command and a message
     - Pair lane: commands enter between messages and write both slots.
   * - Verdict and an order's FCS leaving
     - Order builder.
   * - Kill or heartbeat lapse and an order start
     - Risk gate and order builder: queued orders that have not started are dropped, the order on
       the wire finishes and commits.
   * - Host frame and order
     - Order builder: orders go first, at frame boundaries.
   * - Body commit and order build
     - Order builder: the order path wins the body RAM, the commit waits, and an order never mixes
       two bodies.
   * - Position adjust and passing orders
     - Risk gate.
   * - Events of one unit raised in one cycle
     - Each unit's section on its events (the risk gate's Events and error counts) gives the order
       in which they enter its queues and how its drops are reported.

Unit sections
-------------

.. include:: interface/ctrl.rst
.. include:: interface/rx_mac.rst
.. include:: interface/line_arb.rst
.. include:: interface/msg_extract.rst
.. include:: interface/book.rst
.. include:: interface/pair_lane.rst
.. include:: interface/risk.rst
.. include:: interface/order_tx.rst
.. include:: interface/time_stats.rst
.. include:: interface/common.rst
.. include:: interface/models.rst
