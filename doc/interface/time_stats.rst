Time and statistics
~~~~~~~~~~~~~~~~~~~

The time of day is a 64-bit count of nanoseconds with a 32-bit fraction. Every cycle it advances by
the increment held in TIME_INCR_NS and TIME_INCR_FRAC, whose reset value is 2.56 ns
(2 + 0x8F5C28F6 / 2^32). The host trims the increment to follow its reference. The carry out of the
fraction reaches the nanosecond count one cycle late. Writing TIME_TOD_SET_HI loads the count from
TIME_TOD_SET_HI and TIME_TOD_SET_LO and clears the fraction. Reading TIME_TOD_LO also captures the
upper half, which a following read of TIME_TOD_HI returns, so the two reads give one consistent value.

The tick-to-trade histogram counts, for every order of a live frame, the cycles from cycle 0 of its
deciding price to the cycle of its /S/ word. Bin ``i`` counts the orders whose latency is
TIME_HIST_BASE + ``i``. Latencies below the base count in bin 0 and latencies of TIME_HIST_BASE + 31
or more count in bin 31. Bins and the count saturate at 0xFFFFFFFF.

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
