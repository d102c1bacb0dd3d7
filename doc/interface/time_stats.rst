Time and statistics
~~~~~~~~~~~~~~~~~~~

The time of day is a 64-bit count of nanoseconds with a 32-bit fraction. Every cycle it advances by
the increment held in TIME_INCR_NS and TIME_INCR_FRAC, whose reset value is 2.56 ns
(2 + 0x8F5C28F6 / 2^32). The host trims the increment to follow its reference. The carry out of the
fraction reaches the nanosecond count one cycle late. Writing TIME_TOD_SET_HI loads the count from
TIME_TOD_SET_HI and TIME_TOD_SET_LO and clears the fraction. Reading TIME_TOD_LO also captures the
upper half, which a following read of TIME_TOD_HI returns, so the two reads give one consistent value.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Meaning
   * - ``host_req``, ``host_rsp``
     - in, out
     - Host window WIN_TIME, answered one cycle after the request is first seen.
   * - ``time_all_tod``
     - out
     - Time of day in nanoseconds, registered.
   * - ``time_all_cycle``
     - out
     - Free-running 16-bit cycle counter for latency stamps.
   * - ``ord_time_sample_valid``, ``ord_time_sample_cycles``
     - in
     - Tick-to-trade sample of one order.
   * - ``mac_time_verdict_a``, ``mac_time_verdict_b``
     - in
     - Frame verdicts of the receive MACs (``tbt_rx_verdict_t``).
   * - ``arb_time_stat``
     - in
     - Line arbiter errors of one cycle (``tbt_arb_stat_t``).
   * - ``book_time_stat``
     - in
     - Book errors of one cycle (``tbt_book_stat_t``).
   * - ``lane_time_parity[3:0]``
     - in
     - Parity errors of the four pair lanes, one bit each.
   * - ``risk_time_stat``
     - in
     - Risk gate parity errors and fail counts by reason (``tbt_risk_stat_t``).
   * - ``ord_time_stat``
     - in
     - Order builder errors of one cycle (``tbt_order_stat_t``).
   * - ``ctrl_time_evt_drop[7:0]``
     - in
     - Events dropped in one cycle, up to the maximum that the control unit section gives.

Tick-to-trade histogram
^^^^^^^^^^^^^^^^^^^^^^^

The histogram counts, for every order of a live frame, the cycles from cycle 0 of its
deciding price to the cycle of its /S/ word. Bin ``i`` counts the orders whose latency is
TIME_HIST_BASE + ``i``. Latencies below the base count in bin 0 and latencies of TIME_HIST_BASE + 31
or more count in bin 31. Bins and the count saturate at 0xFFFFFFFF.

Error counters
^^^^^^^^^^^^^^

Every unit reports the errors of each cycle to time and statistics as pulses or small counts, and
30 counters add them up. All increments of one cycle are added together, so nothing is lost when
several units report in the same cycle. The counters are 32 bits wide, saturate at 0xFFFFFFFF and
are cleared by reset. An error reported in cycle ``t`` is in its counter from cycle ``t+2``.

The host never reads a counter directly. Writing 1 to bit 0 (SNAPSHOT) of TIME_ERR_CTRL copies every
counter, in one cycle, into the snapshot registers TIME_ERR_FCS_A to TIME_ERR_CHANNEL_MISMATCH, so
one snapshot shows the counts of one cycle. Writing 1 to bit 1 (CLEAR) clears the counters but not the
snapshot. A write with both bits set takes the snapshot and clears the counters in the same cycle,
and the counters then keep only what arrived after the copied values. Reading the snapshot after such
a write therefore gives the counts since the previous one, and no error is lost or counted twice.

.. list-table:: Error counters and their sources
   :header-rows: 1
   :widths: 26 24 50

   * - Counter
     - Input
     - Adds one for
   * - TIME_ERR_FCS_A, _B
     - ``mac_time_verdict_a``, ``_b``
     - A verdict with ``fcs`` or ``xgmii_error`` set.
   * - TIME_ERR_HEADER_A, _B
     - ``mac_time_verdict_a``, ``_b``
     - A verdict with ``ip_checksum`` or ``ip_header`` set.
   * - TIME_ERR_RUNT_A, _B
     - ``mac_time_verdict_a``, ``_b``
     - A verdict with ``runt`` set.
   * - TIME_ERR_LENGTH_A, _B
     - ``mac_time_verdict_a``, ``_b``
     - A verdict with ``udp_length``, ``oversize`` or ``truncated`` set.
   * - TIME_ERR_DUPLICATE_A, _B
     - ``arb_time_stat.duplicate[0]``, ``[1]``
     - A copy on line A or B dropped as behind or as a second copy on its line.
   * - TIME_ERR_GAP
     - ``arb_time_stat.gap``
     - A gap resolved (an EVT_GAP).
   * - TIME_ERR_STALE
     - ``arb_time_stat.stale``
     - A channel whose stale flag was clear and is set.
   * - TIME_ERR_PARITY
     - ``book_time_stat.parity``, ``lane_time_parity[3:0]``, ``risk_time_stat.parity``,
       ``ord_time_stat.parity``
     - Each parity error of the book, the four lanes, the risk gate and the order builder, up to
       seven in one cycle.
   * - TIME_ERR_CROSSED
     - ``book_time_stat.crossed``
     - A crossed book.
   * - TIME_ERR_BAND
     - ``book_time_stat.band``
     - An update dropped for a price outside the band.
   * - TIME_ERR_ABORT
     - ``ord_time_stat.aborted``
     - An order aborted or cancelled after its start (as ORDERS_ABORTED).
   * - TIME_ERR_UNVERIFIED
     - ``ord_time_stat.unverified``
     - An unverified send (as UNVERIFIED_SENDS).
   * - TIME_ERR_EVT_DROP
     - ``ctrl_time_evt_drop``
     - Each event dropped by the event queue or in a unit's own event buffer (as
       CTRL_EVT_OVERFLOW). The whole count of a cycle is added at once.
   * - TIME_ERR_RISK_FAIL[i]
     - ``risk_time_stat.fails[i]``
     - Each lane whose action failed with reason bit ``i`` set (the risk gate's reason table), up
       to four in one cycle.
   * - TIME_ERR_CHANNEL_MISMATCH
     - ``book_time_stat.foreign``
     - A price or size token dropped because its instrument belongs to another channel (an
       EVT_CHANNEL_MISMATCH). The book pulses the bit once for each such event and spreads a
       price and a size token dropped in one cycle over two cycles, so each dropped token adds
       one.

A frame with several reasons adds one to each counter whose reason bits it has, and one only, so a
frame with both ``fcs`` and ``xgmii_error`` adds one to TIME_ERR_FCS_A. Verdicts with no reason bit
(good frames) are not counted. The same pulse feeds a unit's own counter and this one, so
TIME_ERR_ABORT, for example, moves with ORDERS_ABORTED. The line arbiter can mark several channels
stale in one cycle and reports them one a cycle, so TIME_ERR_STALE may lag by a few cycles.

Register window
^^^^^^^^^^^^^^^

.. list-table:: Time and statistics window (0x9)
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - TIME_TOD_LO
     - RO
     - 0x00000000
     - Time of day, bits [31:0]. A read captures bits [63:32] for TIME_TOD_HI.
   * - 0x0004
     - TIME_TOD_HI
     - RO
     - 0x00000000
     - Time of day, bits [63:32], as captured by the last read of TIME_TOD_LO.
   * - 0x0008
     - TIME_TOD_SET_LO
     - RW
     - 0x00000000
     - Value to load, bits [31:0].
   * - 0x000C
     - TIME_TOD_SET_HI
     - RW
     - 0x00000000
     - Value to load, bits [63:32]. A write loads the time of day.
   * - 0x0010
     - TIME_INCR_NS
     - RW
     - 0x00000002
     - Whole nanoseconds per cycle, bits [7:0].
   * - 0x0014
     - TIME_INCR_FRAC
     - RW
     - 0x8F5C28F6
     - Fraction of a nanosecond per cycle, in units of 2^-32 ns.
   * - 0x0018
     - TIME_CYCLE
     - RO
     - 0x00000000
     - Free-running 16-bit cycle counter used for latency stamps, bits [15:0].
   * - 0x0020
     - TIME_HIST_CTRL
     - RW
     - 0x00000001
     - Bit 0 enables the histogram. Writing 1 to bit 1 clears the bins, count, minimum and maximum.
   * - 0x0024
     - TIME_HIST_BASE
     - RW
     - 0x00000014
     - Latency counted in bin 0, in cycles, bits [15:0].
   * - 0x0028
     - TIME_HIST_COUNT
     - RO
     - 0x00000000
     - Orders counted.
   * - 0x002C
     - TIME_HIST_MIN
     - RO
     - 0x0000FFFF
     - Smallest latency counted, in cycles.
   * - 0x0030
     - TIME_HIST_MAX
     - RO
     - 0x00000000
     - Largest latency counted, in cycles.
   * - 0x0100
     - TIME_HIST_BIN
     - RO
     - 0x00000000
     - Histogram bins, 32 entries, stride 0x4.
   * - 0x0040
     - TIME_ERR_CTRL
     - WO
     - 0x00000000
     - Writing 1 to bit 0 copies every error counter into its snapshot register. Writing 1 to bit 1
       clears the error counters.
   * - 0x0200
     - TIME_ERR_FCS_A
     - RO
     - 0x00000000
     - Snapshot: FCS and /E/ errors of line A.
   * - 0x0204
     - TIME_ERR_HEADER_A
     - RO
     - 0x00000000
     - Snapshot: IPv4 header errors of line A.
   * - 0x0208
     - TIME_ERR_RUNT_A
     - RO
     - 0x00000000
     - Snapshot: runts of line A.
   * - 0x020C
     - TIME_ERR_LENGTH_A
     - RO
     - 0x00000000
     - Snapshot: length errors of line A.
   * - 0x0210
     - TIME_ERR_FCS_B
     - RO
     - 0x00000000
     - Snapshot: FCS and /E/ errors of line B.
   * - 0x0214
     - TIME_ERR_HEADER_B
     - RO
     - 0x00000000
     - Snapshot: IPv4 header errors of line B.
   * - 0x0218
     - TIME_ERR_RUNT_B
     - RO
     - 0x00000000
     - Snapshot: runts of line B.
   * - 0x021C
     - TIME_ERR_LENGTH_B
     - RO
     - 0x00000000
     - Snapshot: length errors of line B.
   * - 0x0220
     - TIME_ERR_DUPLICATE_A
     - RO
     - 0x00000000
     - Snapshot: duplicates dropped on line A.
   * - 0x0224
     - TIME_ERR_DUPLICATE_B
     - RO
     - 0x00000000
     - Snapshot: duplicates dropped on line B.
   * - 0x0228
     - TIME_ERR_GAP
     - RO
     - 0x00000000
     - Snapshot: gaps resolved.
   * - 0x022C
     - TIME_ERR_STALE
     - RO
     - 0x00000000
     - Snapshot: channels marked stale.
   * - 0x0230
     - TIME_ERR_PARITY
     - RO
     - 0x00000000
     - Snapshot: parity errors of all units.
   * - 0x0234
     - TIME_ERR_CROSSED
     - RO
     - 0x00000000
     - Snapshot: crossed books.
   * - 0x0238
     - TIME_ERR_BAND
     - RO
     - 0x00000000
     - Snapshot: band drops.
   * - 0x023C
     - TIME_ERR_ABORT
     - RO
     - 0x00000000
     - Snapshot: orders aborted.
   * - 0x0240
     - TIME_ERR_UNVERIFIED
     - RO
     - 0x00000000
     - Snapshot: unverified sends.
   * - 0x0244
     - TIME_ERR_EVT_DROP
     - RO
     - 0x00000000
     - Snapshot: events dropped.
   * - 0x0248
     - TIME_ERR_RISK_FAIL
     - RO
     - 0x00000000
     - Snapshot: risk fails by reason bit, 11 entries, stride 0x4.
   * - 0x0274
     - TIME_ERR_CHANNEL_MISMATCH
     - RO
     - 0x00000000
     - Snapshot: tokens dropped for an instrument of another channel.
