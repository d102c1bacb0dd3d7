Control unit
~~~~~~~~~~~~

The control unit serves the AXI4-Lite port one access at a time. A write is taken when both
``awvalid`` and ``wvalid`` are high, a read when ``arvalid`` is high. When a write and a read are
offered together, they alternate. The access is on the owning unit's host port from the cycle after
its handshake until the unit answers, and the response is shown in the cycle after the answer. An
access to the control window itself is answered in the cycle after its handshake. ``bresp`` and
``rresp`` are OKAY (``0b00``) or SLVERR (``0b10``).

Every unit answers every access within a bound that its own section gives, whatever the traffic.
We write B for that bound, counted so that B = 1 when the answer comes in the cycle after the
request is first on the port. A unit may still hold an access for up to B cycles while its datapath
goes first, and a kill or heartbeat must not wait behind it. Writes to the risk window are therefore
also taken, in the cycle they are offered, while another window holds the access in flight, up to
four that wait for their responses (``SIDE_DEPTH``). The control unit thus holds at most one access
and these four writes. They go to the risk gate's host port in the order they were taken, each in
the cycle after its handshake or in the cycle after the gate answers the one before, whichever is
later. A write with ``wstrb`` other than ``0xF`` never reaches the port. Their responses leave in the
same order, after that of the held access when that one is a write, because write responses keep
their order. Further risk window writes are also taken after the held access has been answered, as
long as some of these writes still wait for their responses, and no other access is taken until
all of them have been answered.

A risk window write offered in cycle ``o`` (``awvalid`` and ``wvalid`` high) waits only in the cases
below, with ``bready`` and ``rready`` high. R is the gate's bound for the oldest of the four waiting
writes, or for the held access when that is on the risk window (risk gate section, Host window).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Taken by cycle
   * - Fewer than four risk window writes wait, and no access is held on the risk window
     - ``o``
   * - Four wait behind a held write of bound B
     - ``o + max(B, R) - 1``
   * - Four wait behind a held read
     - ``o + R - 1``
   * - The held access is on the risk window
     - ``o + R + 1``
   * - The port is idle and a read offered with it goes first
     - ``o + 1``, or ``o + 3`` when the read is on the risk window

With four waiting behind a held write, the held write is answered at the latest in cycle
``o + B - 4``, its response leaves in the next cycle, the first risk response in the cycle after,
and the slot it frees takes the write in the cycle after that.

For example, with a BOOK_READ held, a HEARTBEAT write taken in cycle ``t`` is on the port in
``t+1`` and answered by the gate in ``t+2``. A kill taken in ``t+1`` is on the port in ``t+3``, and a
kill taken in ``t+2`` or later is on the port in the cycle after its handshake.

Its own window holds identification, the interrupt and the event queue status.

.. list-table:: Control window (0x0)
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - CTRL_ID
     - RO
     - 0x54425432
     - Block identifier.
   * - 0x0004
     - CTRL_VERSION
     - RO
     - 0x00010000
     - Register map version.
   * - 0x0008
     - CTRL_SIZES0
     - RO
     - 0x10040404
     - The block's own sizes: lanes [7:0], sessions [15:8], channels [23:16], templates [31:24].
       The reset value shown is that of the default sizes.
   * - 0x000C
     - CTRL_SIZES1
     - RO
     - 0x01000400
     - The block's own sizes: instruments [15:0], pairs [31:16]. The reset value shown is that of
       the default sizes.
   * - 0x0010
     - CTRL_SCRATCH
     - RW
     - 0x00000000
     - Scratch register with no effect.
   * - 0x0020
     - CTRL_IRQ_STATUS
     - W1C
     - 0x00000000
     - Interrupt causes, one bit each (table below). Bit 0 follows the queue level and cannot
       be cleared by a write.
   * - 0x0024
     - CTRL_IRQ_ENABLE
     - RW
     - 0x00000000
     - Interrupt enables, one bit per cause. ``irq`` is the OR of the enabled causes, one cycle
       later.
   * - 0x0028
     - CTRL_EVT_OVERFLOW
     - RO
     - 0x00000000
     - Events dropped, saturating at 0xFFFFFFFF.
   * - 0x002C
     - CTRL_EVT_LEVEL
     - RO
     - 0x00000000
     - Records waiting in the event queue (0 to 64).
   * - 0x0030
     - CTRL_EVT_CTRL
     - WO
     - 0x00000000
     - Writing 1 to bit 0 clears CTRL_EVT_OVERFLOW, which then holds the events dropped in the
       cycle in which the write is taken.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
     - Set by
   * - 0
     - Event waiting
     - The event queue is not empty (level, not sticky).
   * - 1
     - Event overflow
     - An event was dropped, at the control unit or in a unit's own event buffer.
   * - 2
     - Parity
     - A PARITY event entered the queue.
   * - 3
     - Feed
     - A GAP or STALE event entered the queue.
   * - 4
     - Stop
     - A KILL or HEARTBEAT_LAPSE event entered the queue.
   * - 5
     - Unverified send
     - An UNVERIFIED_SEND event entered the queue.
   * - 6
     - Pending timeout
     - A PENDING_TIMEOUT event entered the queue.

The event queue holds 64 records. The control unit takes one event a cycle from the units, round
robin, and stamps it with the time of day in that cycle. A record leaves in four beats, and the next
record's first beat follows two cycles after the previous record's last beat at the earliest. An
event that finds the queue full is dropped and counted, and so is an event that a unit had to drop
because its own small buffer was full. Each unit reports the events it dropped in a cycle on its
element of ``unit_ctrl_evt_drop``. The control unit adds the counts of every unit and its own
queue-full drop of that cycle to CTRL_EVT_OVERFLOW.

The number of events dropped in each cycle, that is everything CTRL_EVT_OVERFLOW counts in that
cycle, is also shown on ``ctrl_time_evt_drop`` one cycle later for the error counters of time and
statistics. Clearing CTRL_EVT_OVERFLOW does not affect it. At the default sizes the count of one
cycle is at most 26: one at the full queue, eight from the line arbiter, seven from the risk gate,
three from the order builder, two from the book, and one each from the message extractor and the
four lanes, which report one drop a cycle and signal the rest in later cycles.
