Pre-trade risk gate
~~~~~~~~~~~~~~~~~~~

The risk gate takes the actions that the four pair lanes decide on one message and lets through
those that every limit allows. Each lane has already checked its own orders during the math (price,
quantity, notional, collar and position), so the gate only has to settle what the lanes share: the
quantities of orders that a lane could not see, the global token bucket, the pair buckets and the
order queue space. It does this exactly in lane order, in two fixed cycles. The gate also owns the
committed positions and the lanes' position mirrors.

Combining the lanes
^^^^^^^^^^^^^^^^^^^

The lanes show their actions of one message on ``lane_risk_action`` in cycle 20. An action takes
part when it is valid, is not ACT_NONE and is not a shadow action. The gate then resolves lane 0,
lane 1, lane 2 and lane 3 in that order. An action passes when every check below holds, with the
legs, tokens and queue slots of the lower lanes that passed counted as already taken. Both legs of
an action pass or fail together. In cycle 22 ``risk_lane_result[lane]`` answers every action that
took part, and ``risk_ord_push[2*lane+leg]`` shows each valid leg of each passing action (leg A in
slot ``2*lane``, leg B in slot ``2*lane+1``). A failing lane does not delay the lanes above it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reason bit
     - The action fails when
   * - inhibit
     - a leg's lane reported it, or a parity error has set PARITY_FAULT.
   * - price, qty, notional, collar
     - a leg's lane reported it in ``precheck_fail``.
   * - position
     - a leg's lane reported it, or the leg fails the position check below.
   * - pair_tokens
     - the pair's bucket is empty in cycle 20.
   * - global_tokens
     - the global bucket in cycle 21 holds no more tokens than the lower lanes that passed.
   * - queue_full
     - the free queue slots are fewer than this action's legs plus the legs of the lower lanes
       that passed.
   * - kill
     - the kill switch is set.
   * - heartbeat
     - the heartbeat has lapsed.

``risk_lane_result`` carries the pair's row, the pass bit and every reason bit that holds, so a
failed action has at least one reason bit set and a passed one has none.

Each pushed entry carries the leg's instrument, session and price, the signed quantity (positive
to buy, negative to sell), the pair, and the action's epoch and stamp. ``verify`` is the verify-mode bit of the action's
channel in ``arb_all_chan_status`` in cycle 21, and ``started`` and ``verified`` are zero.

Position check across messages
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A lane samples the committed position (``risk_lane_pos``) and the valid entries of
``ord_all_queue`` in cycle 18 of its message and sends the leg's headroom in the order's direction.
For a buy the headroom is MAX_POSITION minus (position plus pending), and for a sell it is
MAX_POSITION plus (position plus pending). An entry pushed in cycle ``t`` is visible in the queue
from ``t+1``. The sample therefore misses the orders pushed in cycles 18 to 21 of the message (by
the four messages just ahead) and the orders of lower lanes of the same message. Call the signed
sum of their quantities on the leg's instrument ``U``. The leg passes when

    qty + U <= headroom for a buy, and qty - U <= headroom for a sell.

For example, with a limit of 100 and a position of 0, message M1 makes lane 0 buy 60 of X and
passes. Message M2, three cycles later, makes lane 1 buy 60 of X. Its lane sampled the queue before
M1's order was pushed and sends a headroom of 100, but M1's order was pushed in cycle 19 of M2, so
U is 60 and M2 fails with the position bit. Five cycles later the lane sees M1's order itself, sends
a headroom of 40, and U is 0.

An order that was counted in ``U`` and then aborted (by a bad verdict or a kill) is still counted,
so the gate can fail an action that would have passed, never the other way round.

Queue space
^^^^^^^^^^^

``ord_risk_free`` in cycle 21 counts the free slots before the pushes shown in that cycle, so the
gate subtracts those pushes before it checks the message's legs.

Token buckets
^^^^^^^^^^^^^

There is one global bucket and one bucket per pair. Each adds one token at the end of every
GLOBAL_PERIOD (or PAIR_PERIOD) cycles up to GLOBAL_DEPTH (or PAIR_DEPTH), and a period of 0 stops
refilling. The refill counters run from reset, so after a period is written the first token can
come in the next cycle. All pairs share PAIR_DEPTH and PAIR_PERIOD. A passing action takes one
token from its pair's bucket and one from the global bucket. Every action checked after cycle 21 of
the passing one sees the take, and GLOBAL_LEVEL and PAIR_LEVEL show it from cycle 23. Buckets start
empty after reset, so nothing passes until the host has set a depth and a period. Tokens are spent
when an action passes and are not returned if its order is later aborted.

The pair bucket is read in cycle 20. A lane never has two actions of one pair in flight, so an
action never meets the take of an earlier action of its own pair.

Kill switch and heartbeat
^^^^^^^^^^^^^^^^^^^^^^^^^

Bit 0 of CONTROL is the kill switch. With bit 1 of CONTROL set, the heartbeat lapses when no write
to HEARTBEAT has arrived for more than HEARTBEAT_WINDOW cycles, and the next write to HEARTBEAT ends
the lapse. ``risk_ord_kill`` is set from the cycle after the kill switch is set or the heartbeat
lapses, and while it is set no entry is pushed. An action whose cycle 21 comes after the change
fails with the kill or heartbeat bit.

Positions
^^^^^^^^^

The gate keeps the committed position of every instrument, a copy of each instrument's four pair
slots (the same values as in the book's instrument table, written by the host into SLOT_COMMIT), and
for each lane a mirror holding the position of both legs of each of its 64 rows. Positions change
only through one update stage, which takes one operation a cycle:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operation
     - Effect
   * - order done
     - ``ord_risk_done`` with ``aborted`` clear adds its signed quantity to the instrument's position
       and to each mirror row the instrument's slots name.
   * - adjust
     - ADJUST_COMMIT adds ADJUST_QTY (signed) in the same way.
   * - slot commit
     - SLOT_COMMIT replaces the instrument's slots. Each new slot's mirror row takes the
       instrument's position, and each slot removed makes its mirror row read as zero.
   * - position read
     - POS_READ loads POS_DATA and SLOT_DATA.

An order done goes first. A host operation waits for a cycle without one. Positions and slots
start at zero after reset.

``lane_risk_pos_rd`` in cycle ``t`` asks for both legs of a row, and ``risk_lane_pos`` shows them in
``t+1``. An order done shown in cycle ``d`` is in the position read in cycle ``d`` (shown in ``d+1``)
and in every later read. The order builder removes the entry from ``ord_all_queue`` at the end of
cycle ``d``, so a lane that samples both in one cycle counts every order exactly once. An adjust is
in every read made from the cycle the update stage takes it.

To move a pair's leg to another instrument, the host commits the old instrument's slots with that
slot cleared and then commits the new instrument's slots. Until then the mirror row holds the old
instrument's position.

Every table entry carries parity. A parity error found by an update or a lane read raises
EVT_PARITY and sets PARITY_FAULT, and every action then fails with the inhibit bit until the host
clears PARITY_FAULT. The position written back after a parity error in an update may be wrong, so the
host should read and correct the positions before clearing the fault.

Reset
^^^^^

Reset drops every action in the gate and every position operation in flight. Positions and slots
read as zero afterwards, both buckets are empty with a depth and period of zero, the kill switch is
clear and the heartbeat is disabled. Every action therefore fails with the token bits until the
host sets up the buckets again. The host port answers normally from the first cycle after reset.

Events
^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 15 10 25 30

   * - Code
     - Flags
     - Id
     - Data0
     - Data1
   * - EVT_RISK_FAIL
     - action in bits [1:0]
     - pair
     - reason bits as in ``risk_lane_result``
     - {leg B qty, leg A qty}
   * - EVT_KILL
     - 0
     - 0
     - 0
     - 0
   * - EVT_HEARTBEAT_LAPSE
     - 0
     - 0
     - 0
     - 0
   * - EVT_PARITY
     - 0
     - 0
     - 0
     - 0

EVT_RISK_FAIL has the action's stamp in ``aux`` bits [31:16], its channel in bits [9:8] and its
epoch in bits [7:0]. The other events have ``aux`` at 0. EVT_KILL is raised when the kill switch is
set and EVT_HEARTBEAT_LAPSE when the heartbeat lapses. Each lane has its own queue of four fail
events and the other events share a fifth. The queues are drained lowest lane first. An event that
finds its queue full is dropped and ``evt_drop`` pulses.

Host window
^^^^^^^^^^^

ADJUST_COMMIT, POS_READ and SLOT_COMMIT take the instrument in bits [9:0] and answer when the update
stage has done the operation. They answer with an error for an instrument past the last one (only
possible with fewer than 1,024 instruments) and when an entry they read has a parity error. Any
offset not listed answers with an error.

.. list-table:: Risk window (0x7)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - CONTROL
     - RW
     - 0x00000000
     - Kill switch in bit 0, heartbeat enable in bit 1.
   * - 0x0004
     - STATUS
     - RO
     - 0x00000000
     - Bit 0 orders stopped (kill or lapse), bit 1 heartbeat lapsed, bit 2 parity fault.
   * - 0x0008
     - PARITY_FAULT
     - W1C
     - 0x00000000
     - Bit 0 is set by a parity error in a position table.
   * - 0x000C
     - HEARTBEAT
     - WO
     - 0x00000000
     - Any write restarts the heartbeat window.
   * - 0x0010
     - HEARTBEAT_WINDOW
     - RW
     - 0x00000000
     - Cycles allowed between heartbeats.
   * - 0x0020
     - GLOBAL_DEPTH
     - RW
     - 0x00000000
     - Largest number of tokens in the global bucket, bits [15:0].
   * - 0x0024
     - GLOBAL_PERIOD
     - RW
     - 0x00000000
     - Cycles per token of the global bucket, 0 for none.
   * - 0x0028
     - GLOBAL_LEVEL
     - RO
     - 0x00000000
     - Tokens in the global bucket.
   * - 0x0030
     - PAIR_DEPTH
     - RW
     - 0x00000000
     - Largest number of tokens in each pair's bucket, bits [7:0].
   * - 0x0034
     - PAIR_PERIOD
     - RW
     - 0x00000000
     - Cycles per token of every pair bucket, 0 for none.
   * - 0x0040
     - ADJUST_QTY
     - RW
     - 0x00000000
     - Signed quantity added by ADJUST_COMMIT.
   * - 0x0044
     - ADJUST_COMMIT
     - WO
     - 0x00000000
     - Adds ADJUST_QTY to an instrument's position.
   * - 0x0048
     - POS_READ
     - WO
     - 0x00000000
     - Loads an instrument's position and slots into POS_DATA and SLOT_DATA.
   * - 0x004C
     - POS_DATA
     - RO
     - 0x00000000
     - Signed position after the last POS_READ, ADJUST_COMMIT or SLOT_COMMIT.
   * - 0x0050
     - SLOT_DATA
     - RO
     - 0x00000000
     - Slots loaded by POS_READ, laid out as SLOT_STAGE.
   * - 0x0054
     - SLOT_STAGE
     - RW
     - 0x00000000
     - Slots written by SLOT_COMMIT, one byte per lane as INST_SLOTS of the book.
   * - 0x0058
     - SLOT_COMMIT
     - WO
     - 0x00000000
     - Writes SLOT_STAGE as an instrument's slots and reloads the mirrors.
   * - 0x0060
     - PASS_COUNT
     - RO
     - 0x00000000
     - Actions passed, wrapping.
   * - 0x0064
     - FAIL_COUNT
     - RO
     - 0x00000000
     - Actions failed, wrapping.
   * - 0x0400
     - PAIR_LEVEL
     - RO
     - 0x00000000
     - Tokens in each pair's bucket, 256 entries, stride 0x4.

.. list-table:: SLOT_STAGE fields (lane ``l`` in bits [8l+7:8l])
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Description
   * - 8l+7
     - VALID
     - The instrument is a leg of a pair in lane ``l``.
   * - 8l+6:8l+1
     - ROW
     - Row of that pair in the lane.
   * - 8l
     - LEG
     - 0 for leg A, 1 for leg B.

Requests that meet
^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Lanes of one message on the same instrument, bucket or queue space
     - Resolved in lane order, lower lanes first.
   * - An order done and a host operation in one cycle
     - The order done goes first and the host operation waits a cycle.
   * - An order done and a lane position read of the same row in one cycle
     - The read includes the order.
   * - A host write of CONTROL or HEARTBEAT and an action in cycle 21
     - The action sees the old value.
   * - A pass and a bucket refill in one cycle
     - Both apply, and the level is then limited to the depth.
   * - A bad verdict for the action's epoch in cycle 20 or 21
     - The action is dropped without a result or push. A bad verdict in cycle 22 is left to the
       order builder, which drops entries of that epoch pushed in the verdict cycle.
