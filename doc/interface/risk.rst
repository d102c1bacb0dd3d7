Pre-trade risk gate
~~~~~~~~~~~~~~~~~~~

The risk gate takes the actions that the four pair lanes decide and lets through those that every
limit allows. Each lane has already checked its own orders during the math (price,
quantity, notional, collar and position), so the gate only has to settle what the lanes share: the
quantities of orders that a lane could not see, the global token bucket, the pair buckets and the
order queue space. It does this exactly in lane order, in two fixed cycles, for the actions of both
feed lines. The gate also owns the committed positions, the lanes' position mirrors and the token
buckets.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 28 8 64

   * - Port
     - Dir
     - Use
   * - ``lane_risk_action``
     - in
     - Each lane's action, in cycle 21 (cycle 20 for an early action).
   * - ``arb_all_verdict``, ``arb_all_chan_status``
     - in
     - Good and bad masks of the epoch pool, applied in the cycle they are shown, and each
       channel's verify mode for the pushed entries.
   * - ``ord_all_queue``, ``ord_risk_free``
     - in
     - The order queue's entries and free slots, sampled in cycle 21.
   * - ``ord_risk_done``
     - in
     - An order's FCS has left (or the order was aborted). Updates positions and buckets. Its
       ``dep`` is not used: an order whose FCS has left stands whatever its verdicts.
   * - ``book_risk_slot_upd``
     - in
     - New pair slots of one instrument, valid for one cycle. At most one is outstanding.
   * - ``lane_risk_pos_rd``, ``risk_lane_pos``
     - in/out
     - Position reads of a lane's mirror, answered in the next cycle.
   * - ``risk_lane_result``
     - out
     - Pass or fail of each action, with its dependency mask, in cycle 23.
   * - ``risk_ord_push``
     - out
     - The legs of passing actions, in cycle 23, two slots a lane.
   * - ``risk_ord_kill``
     - out
     - Kill switch or heartbeat lapse, registered.
   * - ``risk_book_slot_done``
     - out
     - One-cycle pulse when a slot update has been done.
   * - ``risk_time_stat``
     - out
     - Error counts of one cycle for time and statistics.
   * - ``host_req``, ``host_rsp``, ``evt``, ``evt_valid``, ``evt_ready``
     - in/out
     - Register window 0x7 and events, as for every unit.
   * - ``evt_drop``
     - out
     - Number of events dropped in a cycle, a ``tbt_unit_drop_t`` (see Events and error counts).

Combining the lanes
^^^^^^^^^^^^^^^^^^^

The lanes show their actions on ``lane_risk_action`` in cycle 21 of their message. An early action
(line A's, when both lines landed a price in one cycle) comes in cycle 20 and everything below
happens one cycle earlier for it, so the actions of two messages that land together arrive in
consecutive cycles. The actions of one cycle usually belong to one message. The gate does not rely
on that, and actions of the two lines that meet in one cycle are resolved together in lane order.

An action takes part when it is valid, is not ACT_NONE, is not a shadow action and has not been
squashed by a bad verdict (see Verdicts). The gate then resolves lane 0, lane 1, lane 2 and lane 3
in that order. An action passes when every check below holds, with the legs, tokens and queue slots
of the lower lanes that passed counted as already taken. Both legs of an action pass or fail
together. Two cycles after the action, ``risk_lane_result[lane]`` answers every action that took
part, and ``risk_ord_push[2*lane+leg]`` shows each valid leg of each passing action (leg A in slot
``2*lane``, leg B in slot ``2*lane+1``). A failing lane does not delay the lanes above it. In the
rest of this section cycles are those of an action that is not early.

.. list-table::
   :header-rows: 1
   :widths: 6 20 74

   * - Bit
     - Reason
     - The action fails when
   * - 10
     - inhibit
     - a leg's lane reported it, a parity fault in cycle 21 covers the pair (see Parity), or the
       pair number is ``NUM_PAIRS`` or more.
   * - 9, 8, 7, 6
     - price, qty, notional, collar
     - a leg's lane reported it in ``precheck_fail``.
   * - 5
     - position
     - a leg's lane reported it, or the leg fails the position check below.
   * - 4
     - pair_tokens
     - the pair's bucket has fewer free tokens than the action's legs.
   * - 3
     - global_tokens
     - the global bucket has fewer free tokens than the action's legs plus those of the lower lanes
       that passed.
   * - 2
     - queue_full
     - the free queue slots are fewer than this action's legs plus the legs of the lower lanes
       that passed.
   * - 1
     - kill
     - the kill switch is set in cycle 22.
   * - 0
     - heartbeat
     - the heartbeat has lapsed in cycle 22.

``risk_lane_result`` carries the pair's row, the action's dependency mask, the pass bit and every
reason bit that holds (``tbt_risk_reason_t``, numbered as in the table), so a failed action has at
least one reason bit set and a passed one has none.

Each pushed entry is filled in as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``instrument``, ``session``, ``price``
     - The leg's.
   * - ``qty``
     - The leg's quantity, signed (positive to buy, negative to sell).
   * - ``pair``, ``stamp``, ``epoch``, ``channel``, ``early``, ``replay``
     - The action's.
   * - ``dep``
     - The action's mask, less the good ids shown in cycles 21 and 22.
   * - ``verify``
     - The verify-mode bit of the action's channel in ``arb_all_chan_status`` in cycle 22.
   * - ``last_leg``
     - Set on leg B when both legs go, and on the only leg otherwise, so that the order builder
       can start the legs back to back.
   * - ``started``
     - Zero.

Everything an action needs is sampled in cycle 21 except what the actions just ahead passed,
which is only known at the end of that cycle. Cycle 21 therefore works out, for every set of lower
lanes that could pass, each leg's room and the free tokens and queue slots that would be left. Next
to these it registers, once for each leg, the same-side quantity of the pushes shown in cycles 19
to 21, and what each lane of the actions just ahead would take of the leg's room. Cycle 22 compares
each room with those pushes plus what every subset of the actions just ahead takes, and picks the
real subset and set lane by lane. The passes of one cycle thus reach the next cycle's decisions
through one select and the lane-order muxes.

Cycle 21 leaves out of its sums the pushes that its own bad mask drops. The bad mask of cycle 22
only selects the results of the subset of the actions just ahead whose pushes survive it. The
outcome is the same as if every record applied the masks before its sums, as described under
Verdicts.

Verdicts
^^^^^^^^

The gate holds every action for two cycles and keeps the legs it pushed for three more, for the
checks of later actions. Each of these records applies ``arb_all_verdict`` in the cycle it is shown,
as every unit does: the good ids are cleared from its ``dep``, and a record whose ``dep`` meets the
bad mask is squashed. The last verdict seen plays no part. The outcome for an action depends on the
cycle in which a bad id of its mask is shown:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bad verdict in
     - Outcome
   * - cycle 21 or 22
     - The action is dropped. It gives no result, no push, no fail event and no count, and takes
       nothing from the actions beside it or behind it. The lane squashes the decision itself, so
       it waits for no result.
   * - cycle 23
     - The result and the pushes are shown with the bad id still in ``dep``. The lane and the
       order builder apply the verdict to them in that cycle, so the entries never reach the
       queue. The actions of the next cycle, whose checks run in this cycle, do not count those
       legs.
   * - cycle 24 or later
     - Left to the order builder, which drops or aborts the queued entries.

For example, lane 0 acts for a frame of id 1 and lane 1 for a frame of id 2, both in cycle 21. The
arbiter shows a good mask of {2} and a bad mask of {1} in cycle 22. Lane 0 gets no result and
nothing is pushed for it, and lane 1 gets its result in cycle 23 with ``dep`` empty, its legs
pushed as verified. Two ids shown in one cycle are applied together in the same way.

Position check across messages
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A lane samples the committed position (``risk_lane_pos``) and the valid entries of ``ord_all_queue``
in cycle 19 of its message and sends the leg's headroom in the order's direction. A queued order
never gives credit: for a buy the headroom is MAX_POSITION minus the position and the queued buys of
the instrument, and for a sell it is MAX_POSITION plus the position minus the queued sells. An entry
pushed in cycle ``t`` is visible in the queue from ``t+1``, so the sample misses the orders shown on
``risk_ord_push`` in cycles 19 to 22 of the message (by the actions of the four cycles just ahead,
from either line) and the orders of lower lanes of the same cycle. For a buy leg, call ``U`` the sum
of the buy quantities among those orders on the leg's instrument, and for a sell leg the sum of the
sell quantities. Orders on the other side are not counted. The leg passes when

    qty + U <= headroom.

For example, with a limit of 100 and a position of 0, message M1 makes lane 0 buy 60 of X and
passes. Message M2, three cycles later, makes lane 1 buy 60 of X. Its lane sampled the queue before
M1's order was pushed and sends a headroom of 100, but M1's order was pushed in cycle 20 of M2, so
U is 60 and M2 fails with the position bit. Five cycles later the lane sees M1's order itself, sends
a headroom of 40, and U is 0.

A sell never makes room for a buy. With a limit of 100 and a position of +100, a sell of 50 of X
passes, and the next message buys 50 of X. Its lane sends a buy headroom of 0 whether or not it saw
the sell, U is 0, and the buy fails. If the sell were counted and its frame then turned out bad,
the buy would commit and X would reach +150.

The two lines are treated alike (design review DR-19). With a limit of 100 and a position of 90,
pair P1 in lane 0 and pair P2 in lane 1 each have instrument I as a leg, and a message of line A
and a message of line B land together, each making its lane buy 10 of I with a headroom of 10.
Line A's action is early and comes a cycle ahead of line B's, so line B's buy finds line A's in
``U`` and fails. If the two actions came in one cycle, lane 1 would find lane 0's buy among the
lower lanes. Either way only one buy of 10 passes.

A pushed order leaves ``U`` when a bad verdict for its mask is shown no later than the cycle in
which the gate adds it in: cycle 21 for the orders shown in cycles 19 to 21, and cycle 22 for those
shown in cycle 22. An order that was counted in ``U`` and is dropped or aborted later (by a bad
verdict or a kill) stays counted for that check, so the gate can fail an action that would have
passed, never the other way round.

Token buckets
^^^^^^^^^^^^^

There is one global bucket and one bucket per pair, and a token is one leg order. Each bucket
holds a committed level. The level drops by one only when an order of that bucket's pair (or any
order, for the global bucket) shows ``ord_risk_done`` with ``aborted`` clear, that is when its FCS
has left the port. The drop is seen by every check from the next cycle, which is also the first
cycle in which the order builder no longer lists the entry. A check subtracts from the level
everything the bucket has promised but not yet sent:

* the valid entries of ``ord_all_queue`` in cycle 21 (of the pair, or all of them),
* the legs shown on ``risk_ord_push`` in cycles 21 and 22 of the action (of the pair, or all),
  except those dropped by a bad verdict shown in the same cycle,
* the legs of the lower lanes of the same cycle that passed (global bucket only, as a lane's
  pairs are its own).

An action passes the bucket when what is left is at least its number of legs. An order that is
dropped or aborted (bad verdict, kill, heartbeat lapse, parity abort) leaves the queue without
lowering the level, so its token is back in the cycle its entry is cleared, and a bad frame leaves
the buckets as they were. Only valid queue entries and live pushes are counted, so orders dropped
or aborted by a bad verdict cost nothing from the cycle the order builder stops listing them.

The global bucket adds one token at the end of every GLOBAL_PERIOD cycles. Pair buckets count in
pair ticks, one every PAIR_TICK cycles, and pair ``p`` adds one token every PERIOD ticks of its
PAIR_TABLE row. A period (or PAIR_TICK) of 0 stops refilling. A refill never takes the level above
the depth, and a depth written below the level cuts the level in the next cycle. Because the level
counts tokens that queued orders have promised, a bucket at its depth with orders queued does not
refill further until they are sent. The global refill counter and the PAIR_TICK counter run from
reset, so after a period is written the first token can come in the next cycle. A pair's own
counter restarts when its row is written. If an order is sent with its level already at 0 (after
the host lowered the depth), the level stays at 0.

GLOBAL_LEVEL and PAIR_LEVEL show the committed levels, so a pass does not change them and a sent
order lowers them by one from the cycle after its ``ord_risk_done``. Buckets start empty after
reset, so nothing passes until the host has written the depths, the periods and PAIR_TICK.

Each pair keeps its level, depth, period and refill counter in flops (8, 8, 16 and 16 bits and a
parity bit), so every pair refills and is charged in the same cycle and the four lanes read their
pairs in cycle 21 without a RAM port. At 256 pairs this is about 12,600 flops, about a third of the
gate's registers.

Queue space
^^^^^^^^^^^

``ord_risk_free`` in cycle 21 counts the free slots before the pushes shown in that cycle, so the
gate subtracts the legs shown in cycles 21 and 22 of the action, less those dropped by a bad
verdict in the cycle they are shown, before it checks the action's legs.

Kill switch and heartbeat
^^^^^^^^^^^^^^^^^^^^^^^^^

Bit 0 of CONTROL is the kill switch. With bit 1 of CONTROL set, the heartbeat lapses when no write
to HEARTBEAT has arrived for more than HEARTBEAT_WINDOW cycles, and the next write to HEARTBEAT ends
the lapse. Setting bit 1 of CONTROL restarts the window, and clearing it ends a lapse. A CONTROL
write that leaves bit 1 set does not restart the window. A HEARTBEAT write taken in cycle ``c``
ends a lapse from ``c+1`` (STATUS bit 1 clear), and a CONTROL write taken in ``c`` that clears
bit 1 ends it from ``c+2``. ``risk_ord_kill`` is set from the cycle after the kill switch is set or
the heartbeat lapses, and while it is set no entry is pushed and the order builder starts no order.
An action whose cycle 22 comes after the change fails with the kill or heartbeat bit.

Let ``w`` be the cycle in which the gate's window takes a write that sets the kill bit (the first
cycle of the request on ``host_req``). The switch is set from ``w+1``, the last push is shown in
``w+1`` and ``risk_ord_kill`` is high from ``w+2``. The order builder starts an order at the latest
in ``w+1``, and its start word (/S/) is on ``ord_txd`` two cycles after its start (see Order timing
in the order builder's section), so the last /S/ word of a new order is on ``ord_txd`` no later than
cycle ``w+3``. For the heartbeat let ``h`` be the cycle in which the last HEARTBEAT write, or the
CONTROL write that set bit 1, was taken and W the window. The lapse shows from cycle ``h+W+2``
(STATUS bit 1), the last push is in that cycle, ``risk_ord_kill`` is high from ``h+W+3``, and the
last /S/ word of a new order is no later than ``h+W+4``. Let ``a`` be the cycle in which the write's
address and data handshakes complete on the AXI4-Lite port. The control unit takes a risk window
write whatever the feeds carry and whatever access another window holds, as long as fewer than four
risk window writes wait for their responses behind that access (control unit section). It puts the
write on ``host_req`` in ``a+1``, or in the cycle after the gate answers the risk window write taken
before it when that is later. When the gate has answered every earlier risk window write by cycle
``a``, ``w = a+1`` and the last /S/ word of a new order is on ``ord_txd`` no later than ``a+4``.
Otherwise it is no later than ``r+4``, with ``r`` the cycle in which the gate answers the write
taken just before the kill. The gate answers a write to CONTROL or HEARTBEAT in the cycle after its
request, so a kill taken in the cycle after a HEARTBEAT write that was taken beside a held access
while the gate's port was idle gives ``r = a+1`` and a bound of ``a+5``. After a lapse the bound is
``a+W+5``, with ``a`` the handshake cycle of the last HEARTBEAT write and ``w = a+1``.

Counted from the cycle ``o`` in which the kill is offered (``awvalid`` and ``wvalid`` high), the
last /S/ word of a new order is on ``ord_txd`` no later than ``o + B + 3``, whatever the feeds carry
and whatever access is pending. B = 266 is the longest answer bound of any window, the book's (book
section, Host cycles). The control unit takes the kill by ``o + B - 1`` (control unit section), and
the four risk window writes that may wait ahead of it have long been answered by then, so ``w`` is
at most ``o + B``. A master that waits for each write's response can offer the kill only once the
write before it has been answered, at most B cycles after that write's first cycle on its unit's
port.
The order already on the wire finishes. The push and ``risk_ord_kill`` cycles
are measured in the unit testbench (``tbt_risk_stop_bound``), and the cycle of ``w`` in the control
unit's (``tbt_ctrl_risk_beside`` and ``tbt_ctrl_risk_queue``). The two cycles from a start to /S/
are taken from the order builder's specification and are not measured here.

Positions
^^^^^^^^^

The gate keeps the committed position of every instrument, a copy of each instrument's four pair
slots (the same values as in the book's instrument table), and for each lane a mirror holding the
position of both legs of each of its rows (64 at 256 pairs). Positions change only through one
update stage, which takes one operation a cycle:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operation
     - Effect
   * - order done
     - ``ord_risk_done`` with ``aborted`` clear adds its signed quantity to the instrument's position
       and to each mirror row the instrument's slots name.
   * - slot update
     - ``book_risk_slot_upd`` replaces the instrument's slots. Each new slot's mirror row takes the
       instrument's position, and each slot removed makes its mirror row read as zero.
   * - adjust
     - ADJUST_COMMIT adds ADJUST_QTY (signed) in the same way as an order done.
   * - position set
     - POS_SET replaces a position whose entry has a parity error with ADJUST_QTY (see Parity).
   * - position read
     - POS_READ loads POS_DATA and SLOT_DATA.

An order done goes first, then a slot update, then a host operation. An operation that is not
taken waits, in order. Positions and slots start at zero after reset.

The book sends a slot update with ``book_risk_slot_upd`` valid for one cycle and holds the next one
until ``risk_book_slot_done`` has pulsed. The update stage takes it in the next cycle, or in the
first later cycle without an order done. The new slots and mirror rows are written two cycles after
the stage takes the update, and the pulse comes in the cycle after that, so a lane read from that
cycle on sees them. An update shown in cycle u with no order done in u+1 is therefore answered in
u+4. The unit testbench measures these cycles (``tbt_risk_slot_answer_cycle``). An update for an
instrument past the last one (only possible with fewer than 1,024 instruments) changes nothing and
is answered all the same. The book then copies the instrument's limits and prices into the pair rows
and lifts the pair's remap inhibit. To move a pair's leg to another instrument, the book sends the
old instrument's slots with that slot cleared and then the new instrument's slots. Until then the
mirror row holds the old instrument's position. A slot with a row past the lane's last one (only
possible with fewer than 256 pairs) writes no mirror row, and a lane read of such a row answers
zero.

``lane_risk_pos_rd`` in cycle ``t`` asks for both legs of a row, and ``risk_lane_pos`` shows them in
``t+1``. An order done shown in cycle ``d`` is in the position read in cycle ``d`` (shown in ``d+1``)
and in every later read. The order builder removes the entry from ``ord_all_queue`` at the end of
cycle ``d``, so a lane that samples both in one cycle counts every order exactly once. An adjust is
in every read made from the cycle the update stage takes it.

Parity
^^^^^^

Every table entry carries parity. An error stops only the pairs the entry touches, with the
inhibit bit, until the entry is written again. Every other pair keeps trading.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Table
     - Checked
     - Pairs stopped, and until when
   * - positions
     - by every update of the instrument
     - The pairs its slots name, until POS_SET writes the position.
   * - mirrors
     - by every lane read
     - The row's pair, until the next update of the instrument writes the row.
   * - pair table
     - continuously
     - That pair, until its PAIR_TABLE row is written.
   * - global bucket
     - continuously
     - Every pair, until GLOBAL_DEPTH or GLOBAL_PERIOD is written.
   * - slots, one copy
     - by every update of the instrument
     - The pairs the good copy names, until the book's next slot update of the instrument.
   * - slots, both copies
     - by every update of the instrument
     - Every pair, until the host clears PARITY_FAULT bit 0.

A position read with bad parity is used as read, and the update writes the result back with its
parity still wrong, into the position table and into every mirror row it writes. The entry and its
rows therefore stay faulty however many orders are done on it, and each pair they name stays
stopped.

Each slot row is stored twice, each copy with its own parity bit, so a single-bit fault leaves one
good copy. When an update finds one copy bad it raises EVT_PARITY, goes on with the good copy
(positions and mirror rows change as for a healthy row, and a host operation answers without
error) and stops each pair that the row names. The pairs stay stopped, and every later update of
the instrument reports the row again, until the book's next slot update of the instrument writes
the row. That update lifts the stop of every pair that the old row or the new row names. For
example, instrument 152 is leg A of pair 11 (lane 3, row 2). An order done on 152 finds the first
copy of its slot row bad. From the cycle after that update, every action of pair 11 fails with the
inhibit bit and PAIR_LEVEL of pair 11 shows bit 16, while pairs 8 to 10 keep trading. When the book
sends the slots of 152 again, pair 11 trades from the cycle ``risk_book_slot_done`` pulses.

When both copies are bad the row cannot say which pairs it names, so the update writes no mirror
row and every pair stops (PARITY_FAULT bit 0). The book's next slot update of that instrument
writes the row again, and the host then clears the fault.

POS_SET takes the instrument in bits [9:0] and writes ADJUST_QTY as the position, with good
parity, into the table and the mirror rows the slots name, which lifts the stop. It applies only to
an entry with a parity error and answers with an error, changing nothing, on a healthy one, so it
can never overwrite a live position. The host cannot race an order done with it either, because
it goes through the update stage in order with them, and the entry's pairs have been stopped since
the error was found, so only orders that were already queued can still change the position. The
host should set the position once those have gone (the pairs' orders are at most the queue's 16
entries) from its own record of fills.

PARITY_INJECT tests the checks. While one of its bits is set, the next write to that table stores
its parity inverted, and the bit then clears itself. Bit 1 inverts the parity of both copies of a
slot row, and bit 5 that of the second copy only. A position write is an update of any
instrument, a slot write is the next slot update from the book, a mirror write is the next update
that writes mirror rows (all rows it writes are inverted), and the pair table and global bucket
are written by the host.

Every parity error found raises EVT_PARITY and pulses ``risk_time_stat.parity``. An error in the
pair table or the global bucket is reported once, when it appears. An update of a faulty position
reports it again.

Reset
^^^^^

Reset drops every action in the gate and every position operation in flight. Positions and slots
read as zero afterwards, both buckets are empty with a depth and period of zero, the kill switch is
clear, the heartbeat is disabled and no parity fault is set. Every action therefore fails with the
token bits until the host sets up the buckets again. The host port answers normally from the first
cycle after reset.

Events and error counts
^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 15 10 25 30

   * - Code
     - Flags
     - Id
     - Data0
     - Data1
   * - EVT_RISK_FAIL
     - action in bits [1:0], coded as in the lane's events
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

EVT_RISK_FAIL has the action's stamp in ``aux`` bits [31:16], its channel in bits [9:8], its
dependency mask as in its result in bits [7:4] and its epoch in bits [1:0]. The other events have
``aux`` at 0. EVT_KILL is raised when the kill switch goes from clear to set, and
EVT_HEARTBEAT_LAPSE once for each lapse.

Each lane has its own queue of four fail events. The kill, lapse and parity events carry nothing
but their code, so they share a fifth queue that holds four of them, and each is rebuilt from its
code when it leaves. The queues are drained lowest lane first and the fifth queue last. An event
raised in cycle ``e`` is pushed into its queue in ``e+1``, and the fifth queue takes every event
raised in one cycle, in the order EVT_PARITY, EVT_HEARTBEAT_LAPSE, EVT_KILL. An event that finds
its queue full is dropped. Room is counted at the start of ``e+1`` and after the events ahead of it
in the same cycle, so an event taken from a full queue in ``e+1`` does not make room for it.
``evt_drop`` gives the number of events dropped in one cycle (0 to NUM_LANES + 3) and shows
the pushes refused in ``e+1`` in cycle ``e+2``.

EVT_KILL is raised in ``w``, the cycle in which the write that sets the kill bit is taken, and
EVT_HEARTBEAT_LAPSE in ``h+W+1`` (see Kill switch and heartbeat). EVT_RISK_FAIL is raised in cycle
22 and pushed in cycle 23 beside its result. An error in the pair table or the global bucket raises
EVT_PARITY in the second cycle after the host write that stored it. For example, a kill written in
the cycle the heartbeat lapses (``w = h+W+1``) pushes EVT_HEARTBEAT_LAPSE and then EVT_KILL in
``w+1``. If the fifth queue holds three events at that point, the lapse enters, the kill is dropped
and ``evt_drop`` shows 1 in ``w+2``.

``risk_time_stat.fails`` is shown in the cycle after the results it counts. ``fails[r]`` is the
number of lanes whose action failed with reason bit ``r`` set, and ``parity`` pulses in the cycle
EVT_PARITY is pushed, whether or not it finds room.

Host window
^^^^^^^^^^^

A register access is answered one cycle after the request is first seen. ADJUST_COMMIT, POS_SET
and POS_READ take the instrument in bits [9:0] and answer when the update stage has done the
operation, four cycles after the request is first seen, or up to two cycles later when an order
done and a slot update go ahead of it. Order dones are an order frame apart and the book shows one
slot update at a time, so these three answer within six cycles. They answer with an error for an
instrument past the last one (only possible with fewer than 1,024 instruments) and when an entry
they read has a parity error, except that POS_SET answers with an error when the position has none.
A slot row with one good copy counts as healthy here. Any offset not listed answers with
an error.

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
     - Bit 0 orders stopped (kill or lapse), bit 1 heartbeat lapsed, bit 2 a parity fault stops a
       pair.
   * - 0x0008
     - PARITY_FAULT
     - W1C
     - 0x00000000
     - Faults by table. Bit 0 slot row with both copies bad, bit 1 global bucket, bit 2 some pair
       stopped by a position, mirror or slot row, bit 3 some pair table row. Bits 1 to 3 are read
       only and follow their faults. Writing one clears bit 0 only.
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
   * - 0x0014
     - PARITY_INJECT
     - RW
     - 0x00000000
     - Inverts the parity of the next write of a table. Bit 0 positions, bit 1 slots (both
       copies), bit 2 mirrors, bit 3 pair table, bit 4 global bucket, bit 5 slots (second copy
       only). Each bit clears when used. A write replaces every bit, so 0 takes back an unused
       injection. A write in the cycle of a use is kept, and that use takes the bit held before.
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
     - Committed tokens in the global bucket.
   * - 0x0030
     - PAIR_TICK
     - RW
     - 0x00000000
     - Cycles per pair tick, 0 to stop every pair's refill.
   * - 0x0040
     - ADJUST_QTY
     - RW
     - 0x00000000
     - Signed quantity added by ADJUST_COMMIT, or position written by POS_SET.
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
     - Signed position after the last POS_READ, ADJUST_COMMIT or POS_SET.
   * - 0x0050
     - SLOT_DATA
     - RO
     - 0x00000000
     - Slots loaded by POS_READ, one byte per lane as INST_SLOTS of the book.
   * - 0x005C
     - POS_SET
     - WO
     - 0x00000000
     - Writes ADJUST_QTY as the position of an instrument whose entry has a parity error.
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
     - Committed tokens of each pair in bits [7:0], bit 16 stopped by a position, mirror or slot
       row, bit 17 its table row has a parity error. One entry per pair, so 256 entries, stride 0x4
       at the default size.
   * - 0x0800
     - PAIR_TABLE
     - RW
     - 0x00000000
     - Each pair's PERIOD in pair ticks in bits [15:0] and DEPTH in bits [23:16]. One entry per
       pair, so 256 entries, stride 0x4 at the default size.

.. list-table:: SLOT_DATA fields (lane ``l`` in bits [8l+7:8l])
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
   * - Lanes of one cycle on the same instrument, bucket or queue space
     - Resolved in lane order, lower lanes first, whichever line each message came from.
   * - Actions of the two lines in consecutive cycles on the same instrument or bucket
     - The later one counts what the earlier one passed (DR-19).
   * - An order done, a slot update and a host operation in one cycle
     - The order done goes first, then the slot update, and the others wait a cycle.
   * - An order done and a lane position read of the same row in one cycle
     - The read includes the order.
   * - An order done and a token check in one cycle
     - The check sees the order in the queue and the level before the charge, so it counts the
       order once.
   * - A host write of CONTROL or HEARTBEAT and an action in cycle 22
     - The action sees the old value.
   * - A charge and a bucket refill in one cycle
     - Both apply, and the level is then limited to the depth.
   * - A bad verdict for an id of the action's mask in cycle 21 or 22
     - The action is dropped without a result or push. In cycle 23 the receivers drop the result
       and the pushes (see Verdicts).
   * - A good and a bad verdict, or two bad ones, in one cycle
     - Both apply to every record in that cycle.
