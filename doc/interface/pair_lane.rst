Pair lanes
~~~~~~~~~~

Four lanes evaluate the pairs. Pair p lives in lane p mod 4 at row p div 4, so each lane has 64 rows
(``NUM_ROWS``, smaller in the formal builds). A message whose instrument is a leg of a pair in a lane
reaches that lane in cycle 7 on ``book_lane_msg``. The lane updates its copy of the leg's prices,
computes the residual r and the z-score exactly, compares z with the pair's thresholds, runs the
pair's trigger state machine and, when the pair must trade, hands the risk gate an action in cycle
20. Every message takes exactly 13 cycles through the lane, whatever it carries and whether or not it
acts.

Each lane keeps three RAMs, all ``tbt_ram_1r1w``: the leg mirrors (both legs' prices in two slots per
row), the parameters (two banks per row) and the leg limits (one RAM per leg). The trigger state of
every pair is held in flops.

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
     - Clock and synchronized active-low reset.
   * - ``host_req``, ``host_rsp``
     - in, out
     - Host window WIN_LANE (see Host window).
   * - ``evt``, ``evt_valid``, ``evt_ready``, ``evt_drop``
     - out, out, in, out
     - Events (see Events).
   * - ``book_lane_msg``
     - in
     - The message in cycle 7. It is used when ``valid`` and ``slot.valid`` are set and
       ``size_only`` is clear, and the slot's row is below ``NUM_ROWS``.
   * - ``book_lane_limit``
     - in
     - Limit update for one row and leg.
   * - ``arb_all_verdict``
     - in
     - Verdict of an epoch, applied in the cycle it is shown.
   * - ``arb_all_chan_status[4]``
     - in
     - Stale and gap status per channel, sampled in cycle 19.
   * - ``risk_lane_result``
     - in
     - Pass or fail of the lane's action, in cycle 22.
   * - ``risk_lane_pos``
     - in
     - Committed positions of the pair's legs, in cycle 18.
   * - ``ord_all_queue[16]``
     - in
     - The order queue, sampled in cycle 18 for the position and in cycle 19 for the pair's own
       orders.
   * - ``ord_lane_halt_valid``, ``ord_lane_halt_pair``
     - in
     - Halt request for a pair. The lane takes it when the pair is one of its own.
   * - ``lane_risk_action``
     - out
     - The action in cycle 20, registered.
   * - ``lane_risk_pos_rd``
     - out
     - Position read request (valid and row) in cycle 17, registered.

The module is ``tbt_pair_lane #(LANE, NUM_ROWS)``.

Pipeline
^^^^^^^^

A message is followed cycle by cycle below. Cycle numbers are those of the main path, so the message
is on ``book_lane_msg`` in cycle 7.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 7
     - The row's mirror word, its parameters in the bank that is active now, and both leg limits
       are read. The message takes the bank here and keeps it to the end.
   * - 8
     - The message's leg is merged into the mirror and written back. Leg prices in half ticks are
       selected.
   * - 9 to 13
     - r = P_A * 2^24 - beta * P_B - mu.
   * - 14 to 17
     - z = r * (1/sigma). The position read is requested in cycle 17.
   * - 18
     - Exact compares of z with the thresholds, the reported z, and the position sample.
   * - 19
     - Decision, trigger state update and the choice of the two leg orders.
   * - 20
     - ``lane_risk_action`` shows the action, when there is one.
   * - 22
     - ``risk_lane_result`` returns the gate's answer and updates the pair.

A message whose epoch gets a bad verdict in any of cycles 7 to 19 is squashed. Its writes are
dropped or discarded with the speculative slot, and it sends no action. A bad verdict that comes
after the action has left is for the gate to act on, and the lane ignores the risk result of that
action. A good verdict on its epoch marks it closed, so its writes go to the committed state.
A message that arrives after its epoch has already closed good (the epoch of the last verdict) is
closed from the start.

Leg mirrors
^^^^^^^^^^^

Each row holds, for both legs, the last message seen on that leg: instrument, session, channel, the
inhibit bit, bid and ask, their sum (added up in cycle 7), the committed bid and ask and a parity
bit. A row holds two slots of this, with a committed pointer and a speculative flag per row in
flops, like the book. The view of a row is
the speculative slot while the flag is set and the committed slot otherwise.

In cycle 8 the message's own leg replaces that leg in the view and the result is written back:

* to the speculative slot, setting the flag, when the message's epoch is open,
* to the committed slot when it has closed good.

A good verdict moves every flagged row's pointer to the speculative slot and clears the flag. A bad
verdict clears every flag. A message one cycle behind another on the same row gets the newer word by
forwarding, so both legs of one datagram can update one pair back to back. Farther apart, the RAM
already holds the newer word.

A row that was never written (after reset, or after the host's MIRROR_RESET) reads with both legs
absent. A leg whose parity fails reads as absent and raises EVT_PARITY. The next message on that leg
writes it again with good parity. While either leg is absent, z is not valid and the pair does not
act.

Math
^^^^

P is a leg price in half ticks, chosen per leg by the parameter bank: 2 * bid, 2 * ask or bid + ask
(33 bits). With beta in signed Q8.24 (32 bits) and mu signed with 24 fraction bits (48 bits), the
residual is exact in 66 bits with 24 fraction bits:

   r = P_A * 2^24 - beta * P_B - mu

Then z is exact in 98 bits with 40 fraction bits, using the host's unsigned Q16.16 reciprocal of
sigma:

   z_exact = r * recip

The thresholds entry, exit and hysteresis are unsigned Q8.16 (24 bits). They are shifted to 40
fraction bits and compared with z_exact exactly:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Compare
     - Meaning
   * - z >= entry
     - Short entry level reached.
   * - z <= -entry
     - Long entry level reached.
   * - z >= -exit
     - A long position may exit.
   * - z <= exit
     - A short position may exit.
   * - -(entry - hysteresis) < z < entry - hysteresis
     - Rearm window. It is empty when hysteresis is not below entry.

Only the reported z is rounded. It is z in signed Q8.16 (24 bits), rounded to the nearest step of
2^-16 with ties away from zero, so it is within 2^-17 of the exact value. When the rounded value lies
outside -128 to 128 - 2^-16, the report saturates to 0x7FFFFF or 0x800000 and ``z_saturated`` is set.
The decision always uses the exact compares.

For example, with beta = 1.0, mu = 0, recip = 1.0 and both legs priced at mid, a leg A quote of
1001/1003 against a leg B quote of 1000/1002 gives P_A = 2004, P_B = 2002 and z = 2.0, which the
report shows as 0x020000. A z of -0.5 - 2^-17 exactly reports as -0.5 - 2^-16 (0xFF7FFF).

Trigger state machine
^^^^^^^^^^^^^^^^^^^^^

Every pair has a state (FLAT, ENTRY_PENDING, LONG, SHORT, EXIT_PENDING, HALTED), a direction bit, an
armed flag, a halt flag, an action-in-flight flag and one deadline with its active bit. The deadline
is the cooldown end in FLAT and the pending timeout in the two pending states. All of it is kept in
flops in two slots per pair, with a committed pointer and a speculative flag, and follows the same
rules as the mirrors. The pair is HALTED whenever its halt flag is set, whatever its stored
state, and CLEAR_HALT returns it to FLAT.

A message decides in cycle 19 on the view of its pair. The pair may act only if every one of these
holds:

* the message is valid and not squashed, and z is valid (both legs present, the active bank
  committed and its parity good, no parity error in the message),
* neither leg's inhibit bit is set (crossed or parity error in the book),
* neither leg's channel is stale or in a gap on ``arb_all_chan_status`` in cycle 19,
* the mode is not off, no action is in flight and the pair is not halted,
* no valid entry of ``ord_all_queue`` in cycle 19 carries the pair's number.

The actions are then:

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - State
     - Condition
     - Action
   * - FLAT
     - armed, no cooldown running, z >= entry
     - Enter short: sell leg A, buy leg B.
   * - FLAT
     - armed, no cooldown running, z <= -entry (and not z >= entry)
     - Enter long: buy leg A, sell leg B.
   * - LONG
     - z >= -exit
     - Exit: sell leg A, buy leg B.
   * - SHORT
     - z <= exit
     - Exit: buy leg A, sell leg B.

A message that does not act sets the armed flag when z is valid and inside the rearm window,
whatever the mode and inhibits. Every action clears the armed flag, so after an exit, a risk failure
or a rejected entry the pair needs z to come back inside the rearm window before it can enter again.
The pair leaves reset disarmed.

When the pair acts outside shadow mode, it moves to ENTRY_PENDING or EXIT_PENDING with the action in
flight and the pending deadline set to the decision cycle plus the timeout, and the action goes to
the gate. In shadow mode it moves at once as if filled (entry to LONG or SHORT, exit to FLAT with
the cooldown started), raises EVT_SHADOW and sends nothing. In lead leg only mode the action carries
leg A only.

The remaining updates are:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Source
     - Effect
   * - Risk pass (cycle 22)
     - Clears the action-in-flight flag. The action's orders then hold the pair through the queue.
   * - Risk fail (cycle 22)
     - Clears in flight and armed. ENTRY_PENDING returns to FLAT and EXIT_PENDING to LONG or SHORT,
       with no deadline running.
   * - Host CONFIRM_FILL
     - ENTRY_PENDING goes to LONG or SHORT. EXIT_PENDING goes to FLAT, disarmed, with the cooldown
       starting in the command's cycle. Other states are unchanged.
   * - Host REJECT
     - ENTRY_PENDING returns to FLAT, disarmed. EXIT_PENDING returns to LONG or SHORT. Other states
       are unchanged.
   * - Host CLEAR_HALT
     - A halted pair goes to FLAT, disarmed, with no deadline. Other pairs are unchanged.
   * - Host FORCE_STATE
     - HALTED sets the halt flag. Any other state clears it, clears armed and becomes the state. LONG
       and SHORT set the direction, and the pending states start the timeout.
   * - ``ord_lane_halt``
     - Sets the halt flag.
   * - Timeout scan
     - Visits one row a cycle. A deadline that has passed is cleared. In a pending state it also sets
       the halt flag and raises EVT_PENDING_TIMEOUT.

The scan visits every row once in ``NUM_ROWS`` cycles and waits for one cycle whenever the decision
raises an event. A cooldown counts as running until the scan has cleared it, so it lasts from the
cooldown to the cooldown plus ``NUM_ROWS`` cycles (a little more while events are raised), and a
pending timeout fires up to the same margin late. Deadlines are 32-bit cycle counts, so cooldown and
timeout must stay below 2^31 cycles.

A result from the gate, a host command, the halt input and the scan are written to the committed
slot and, when the pair's flag is set, to the speculative slot too, so none of them is lost at the
next verdict. An open-epoch decision or risk result writes only the speculative slot. All updates
of one cycle are applied to a pair in this order, each on the result of the previous one: timeout
scan, verdict, decision, risk result, host command, halt. The decision itself reads the pair as it
was at the start of the cycle. For example, a risk failure and the decision of a later message on
the same pair in one cycle leave the pair FLAT and disarmed with no new action, because the decision
still saw the action in flight.

A pair has at most one action in flight, from its decision until its last order has been sent or
dropped. The action flag covers the action up to its risk result in cycle 22, and a passed action's
orders are listed in the queue from cycle 23 on. They stay listed while they wait, while their
headers are built and while they are on the wire, up to the cycle in which ``ord_risk_done`` reports
them, so the flag and the queue leave no cycle uncovered. A message on the pair one to three cycles
behind an action therefore cannot act, and neither can any later one while a leg of the action is
still in the queue.

This matters when the host confirms a fill early. For example, an entry passes risk and both legs
wait behind a long host frame on the order port. The host sends CONFIRM_FILL, so the pair is SHORT,
and a message crossing the exit threshold arrives. The lane must not decide the exit until both
entry legs have left the queue. The first message that decides after that exits. When kill or a
bad verdict drops the legs instead, the pair is free again in the cycle after the last entry has
gone.

Actions and pre-checks
^^^^^^^^^^^^^^^^^^^^^^

``lane_risk_action`` is valid in cycle 20 only when the decision acts outside shadow mode. It carries
the message's epoch, channel and stamp, the pair number (row * 4 + lane), the action, the reported
z with its saturation flag, and one leg order per leg (``leg[0]`` is leg A). ``shadow`` is always
clear. The leg B order is valid only in both legs mode. Each leg order carries its instrument,
session, side, the pair's quantity for that leg, the price, the headroom and the pre-check failures.

The price is the opposite touch moved by the pair's aggression (in ticks): a buy at ask + aggression
and a sell at bid - aggression, from the leg's mirror after the merge. The pre-checks, against the
leg's limits from the last ``book_lane_limit`` update for that row and leg, are:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Reason bit
     - Fails when
   * - inhibit
     - No limit update has been received for the leg since reset, or its limit entry failed parity.
   * - price
     - The leg is absent, the buy price passes 2^32 - 1, or the sell price is below 1.
   * - qty
     - quantity > ``max_qty``.
   * - notional
     - quantity * price > ``max_notional`` (64 bits, exact).
   * - collar
     - \|2 * price - (committed bid + committed ask)\| > ``collar`` (half ticks), using the committed
       top from the leg's last message.
   * - position
     - headroom < quantity.

The position is sampled in cycle 18: ``risk_lane_pos`` (requested in cycle 17) plus the signed
quantities of every valid ``ord_all_queue`` entry on the leg's instrument. The headroom in the
order's direction is ``max_position - (position + pending)`` for a buy and
``max_position + (position + pending)`` for a sell, saturated to 33 bits signed. The gate subtracts
the orders it passed after cycle 18. The lane sets no other reason bits.

Parameters
^^^^^^^^^^

Each pair has two parameter banks in the RAM and an active-bank bit, a swap request bit and a valid
bit per bank in flops. The host fills the lane's staging registers, then writes PAIR_CONTROL of the
pair with COMMIT, which writes the staging registers to the pair's inactive bank and marks it valid,
and usually SWAP_REQUEST. A write to SWAP then swaps the banks of every pair with a request, in one
cycle, and clears the requests. The staging registers and SWAP are common to the four lanes, so one
SWAP write swaps every requested pair of the block at the same time.

A message takes its bank in cycle 7 and carries every parameter it needs from there, so a swap
between the two legs of one datagram gives each message one consistent bank, and a commit never
touches a bank that a message in flight is using. A pair whose active bank was never committed has
mode off and does not compute a valid z.

Host window
^^^^^^^^^^^

The control unit sends an offset below 0x4000 to the lane of its pair, and an offset from 0x4000 on
to all four lanes (writes) or to lane 0 (reads). Pair p's registers are at p * 0x40. An offset of a
pair whose row is at or past ``NUM_ROWS`` answers with an error, as do a write to a read-only register
and any offset not listed.

PAIR_BETA to PAIR_CONFIG read the pair's active bank. They use the parameter RAM's read port in a
cycle without a message, and answer with an error when the bank's parity fails. A bank never
committed reads as zeros. A PAIR_COMMAND write also reads the active bank (for the cooldown and the
timeout). The command acts on the pair at the end of the cycle in which the write is answered, so
the decision of the next cycle sees it. A COMMIT writes the RAM in the cycle of the write, since
only the host writes that RAM. Reads of WO registers return zero.

.. list-table:: Pair lane window (0x6)
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x0000
     - PAIR_BETA
     - RO
     - undefined
     - beta, signed Q8.24. 256 entries, stride 0x40.
   * - 0x0004
     - PAIR_MU_LOW
     - RO
     - undefined
     - mu bits [31:0]. 256 entries, stride 0x40.
   * - 0x0008
     - PAIR_MU_HIGH
     - RO
     - undefined
     - mu bits [47:32] in bits [15:0]. 256 entries, stride 0x40.
   * - 0x000C
     - PAIR_RECIP
     - RO
     - undefined
     - 1/sigma, unsigned Q16.16. 256 entries, stride 0x40.
   * - 0x0010
     - PAIR_ENTRY
     - RO
     - undefined
     - Entry threshold, unsigned Q8.16 in bits [23:0]. 256 entries, stride 0x40.
   * - 0x0014
     - PAIR_EXIT
     - RO
     - undefined
     - Exit threshold, unsigned Q8.16 in bits [23:0]. 256 entries, stride 0x40.
   * - 0x0018
     - PAIR_HYSTERESIS
     - RO
     - undefined
     - Hysteresis, unsigned Q8.16 in bits [23:0]. 256 entries, stride 0x40.
   * - 0x001C
     - PAIR_QTY_A
     - RO
     - undefined
     - Leg A order quantity. 256 entries, stride 0x40.
   * - 0x0020
     - PAIR_QTY_B
     - RO
     - undefined
     - Leg B order quantity. 256 entries, stride 0x40.
   * - 0x0024
     - PAIR_AGGRESSION
     - RO
     - undefined
     - Aggression in ticks, bits [15:0]. 256 entries, stride 0x40.
   * - 0x0028
     - PAIR_COOLDOWN
     - RO
     - undefined
     - Cooldown in cycles. 256 entries, stride 0x40.
   * - 0x002C
     - PAIR_TIMEOUT
     - RO
     - undefined
     - Pending timeout in cycles. 256 entries, stride 0x40.
   * - 0x0030
     - PAIR_CONFIG
     - RO
     - undefined
     - Mode and price selects. 256 entries, stride 0x40.
   * - 0x0034
     - PAIR_CONTROL
     - WO
     - 0x00000000
     - Commit, swap request, mirror reset. 256 entries, stride 0x40.
   * - 0x0038
     - PAIR_COMMAND
     - WO
     - 0x00000000
     - Trigger state command. 256 entries, stride 0x40.
   * - 0x003C
     - PAIR_STATUS
     - RO
     - 0x00000000
     - Committed trigger state and lane flags. 256 entries, stride 0x40.
   * - 0x4000
     - STAGE_BETA
     - RW
     - 0x00000000
     - Staging of PAIR_BETA.
   * - 0x4004
     - STAGE_MU_LOW
     - RW
     - 0x00000000
     - Staging of PAIR_MU_LOW.
   * - 0x4008
     - STAGE_MU_HIGH
     - RW
     - 0x00000000
     - Staging of PAIR_MU_HIGH.
   * - 0x400C
     - STAGE_RECIP
     - RW
     - 0x00000000
     - Staging of PAIR_RECIP.
   * - 0x4010
     - STAGE_ENTRY
     - RW
     - 0x00000000
     - Staging of PAIR_ENTRY.
   * - 0x4014
     - STAGE_EXIT
     - RW
     - 0x00000000
     - Staging of PAIR_EXIT.
   * - 0x4018
     - STAGE_HYSTERESIS
     - RW
     - 0x00000000
     - Staging of PAIR_HYSTERESIS.
   * - 0x401C
     - STAGE_QTY_A
     - RW
     - 0x00000000
     - Staging of PAIR_QTY_A.
   * - 0x4020
     - STAGE_QTY_B
     - RW
     - 0x00000000
     - Staging of PAIR_QTY_B.
   * - 0x4024
     - STAGE_AGGRESSION
     - RW
     - 0x00000000
     - Staging of PAIR_AGGRESSION.
   * - 0x4028
     - STAGE_COOLDOWN
     - RW
     - 0x00000000
     - Staging of PAIR_COOLDOWN.
   * - 0x402C
     - STAGE_TIMEOUT
     - RW
     - 0x00000000
     - Staging of PAIR_TIMEOUT.
   * - 0x4030
     - STAGE_CONFIG
     - RW
     - 0x00000000
     - Staging of PAIR_CONFIG.
   * - 0x4034
     - SWAP
     - WO
     - 0x00000000
     - Bit 0 swaps the banks of every pair with a swap request.

.. list-table:: PAIR_CONFIG and STAGE_CONFIG
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [1:0]
     - MODE
     - 0 off, 1 shadow, 2 lead leg only, 3 both legs.
   * - [5:4]
     - SELECT_A
     - Leg A price: 0 bid, 1 ask, 2 and 3 mid (bid + ask).
   * - [9:8]
     - SELECT_B
     - Leg B price, as SELECT_A.

.. list-table:: PAIR_CONTROL
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [0]
     - COMMIT
     - Write the staging registers to the inactive bank and mark it valid.
   * - [1]
     - SWAP_REQUEST
     - Request a swap at the next SWAP.
   * - [2]
     - MIRROR_RESET
     - Mark both legs of the row absent. A message writing the row in the same cycle wins.

.. list-table:: PAIR_COMMAND
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [2:0]
     - CMD
     - 1 CONFIRM_FILL, 2 REJECT, 3 CLEAR_HALT, 4 FORCE_STATE. Other values do nothing.
   * - [6:4]
     - STATE
     - State for FORCE_STATE: 0 FLAT, 1 ENTRY_PENDING, 2 LONG, 3 SHORT, 4 EXIT_PENDING, 5 HALTED.

.. list-table:: PAIR_STATUS
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Description
   * - [2:0]
     - STATE
     - Committed state, 5 (HALTED) while the halt flag is set.
   * - [3]
     - SHORT
     - Direction bit.
   * - [4]
     - ARMED
     - Armed flag.
   * - [5]
     - IN_FLIGHT
     - An action is waiting for its risk result.
   * - [6]
     - HALT
     - Halt flag.
   * - [7]
     - DEADLINE
     - A cooldown or pending timeout is running.
   * - [8]
     - ACTIVE_BANK
     - Bank used by new messages.
   * - [10:9]
     - BANK_VALID
     - Bank 1 and bank 0 have been committed.
   * - [11]
     - SWAP_REQUEST
     - A swap is requested.
   * - [12]
     - SPECULATIVE
     - The pair's trigger state has an open-epoch update.
   * - [13]
     - MIRROR_VALID
     - The mirror row has been written since reset or MIRROR_RESET.
   * - [15:14]
     - LIMIT_VALID
     - Leg B and leg A limits have been received.
   * - [23:16]
     - PARITY_ERRORS
     - Messages of this lane that met a parity error, saturating.
   * - [31:24]
     - EVENT_DROPS
     - Events this lane dropped, saturating.

Events
^^^^^^

Each lane queues four events. An event that finds the queue full is dropped and ``evt_drop`` pulses
for one cycle. The decision raises at most one event per message. In every event ``unit`` is
UNIT_LANE and ``id`` is the pair number.

.. list-table::
   :header-rows: 1
   :widths: 20 14 24 20 22

   * - Code
     - Flags
     - Aux
     - Data0
     - Data1
   * - EVT_SHADOW
     - bit 0: z saturated
     - new state in bits [6:4], action in bits [1:0]
     - reported z, sign-extended
     - message epoch, channel and stamp
   * - EVT_PARITY
     - 0
     - bit 0 mirror, bit 1 parameters, bit 2 limits
     - 0
     - as EVT_SHADOW
   * - EVT_PENDING_TIMEOUT
     - 0
     - the pending state
     - the deadline
     - the cycle count when it fired

Data1 of EVT_SHADOW and EVT_PARITY holds the message's epoch in bits [31:24], its channel in bits
[17:16] and its stamp in bits [15:0].

Meetings on one resource
^^^^^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Meeting
     - Outcome
   * - Two messages on one row, one cycle apart
     - The second sees the first's mirror write by forwarding.
   * - ``book_lane_limit`` and a message on the same row and leg in cycle 7
     - The message uses the new limits.
   * - SWAP and a message in cycle 7
     - The message uses the bank that was active before the swap.
   * - COMMIT and a message on the same pair
     - They never meet: the commit writes the inactive bank.
   * - Host read of a parameter and a message in cycle 7
     - The message goes first and the read waits for a free cycle.
   * - MIRROR_RESET and a message writing the row
     - The message wins and the row stays valid.
   * - Host command, risk result, halt, decision, verdict and scan on one pair
     - All apply in one cycle, in the order given under Trigger state machine.
   * - Verdict and a message of its epoch
     - Applied in the same cycle: bad squashes the message, good closes it.
   * - A decision and an order of the same pair in ``ord_all_queue``
     - The pair does not act. The message may still set the armed flag.

Errors and limits
^^^^^^^^^^^^^^^^^

Every RAM entry carries one parity bit, generated on write and checked on every read. A message
that meets a parity error does not act, raises EVT_PARITY and counts in PARITY_ERRORS. A mirror leg
with bad parity is dropped until its instrument writes it again, a parameter bank with bad parity
stays bad until the host commits it again, and a limit entry with bad parity stays bad until the
next ``book_lane_limit`` for it. A host read of a parameter with bad parity answers with an error, and
a command on such a pair is refused with an error.

The lane trusts the host to place an instrument on at most one leg of one pair per lane. A pair
whose leg moves to another instrument keeps the old instrument's prices in its mirror until the
first message on the new one, so the host should use MIRROR_RESET and keep the pair off until then.

Verification
^^^^^^^^^^^^

The unit testbench is ``dv/unit/pair_lane``. Its cases come from
``dv/unit/pair_lane/gen_math_cases.py``, which computes r, z, the compares and the report with Python
integers and fractions and writes ``dv/tests/cases/pair_lane_math.txt``.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it shows
   * - tbt_pair_lane_exact_math
     - 1,448 results equal to the exact model (r, z, every compare, the report and its saturation
       flag): thresholds hit exactly at the widest prices and one step either side, saturation both
       ways, random parameters, both legs of a datagram back to back (forwarding), a swap between
       the two legs, bursts over several rows.
   * - tbt_pair_lane_trigger_fsm
     - Every state, command and mode; cooldown, timeout with its event, rearm after exit and risk
       failure, inhibits, shadow events, a risk failure with four later messages on the pair in
       flight, confirm fill in an open epoch followed by a good and by a bad verdict, and a bad
       verdict squashing an entry.
   * - tbt_pair_lane_precheck
     - Leg order prices, quantity, collar and position failures, and headroom from the position and
       the queue.
   * - tbt_pair_lane_all_with_reset
     - The three above in one run with a reset between them and a host read in the first cycles
       after it.
   * - tbt_pair_lane_host_window
     - Staging and bank read-back, the swap, error answers, and parity errors injected into the
       parameter and mirror RAM models (error answers, EVT_PARITY, no action, recovery).
   * - tbt_pair_lane_random_traffic
     - Random messages, epochs and verdicts (one in ten bad), risk results, host commands, halts,
       stale channels and event backpressure. Every action must come from the message 13 cycles
       earlier with its epoch and stamp, and none from a message whose epoch turned bad first.
   * - tbt_pair_lane_queue_confirm_fill
     - An entry's legs are listed in the queue from the cycle after its risk pass, for 2 to 20
       cycles, while CONFIRM_FILL is answered at 11 different cycles around the risk result and a
       message crossing the exit threshold comes every other cycle. The exit must come from the first
       message that decides after the last leg has left and after the command's answer, and from no
       earlier one. Queue entries of the same row in another lane, of another row and invalid ones
       never block.
   * - tbt_pair_lane_queue_kill
     - An entry of the open frame with both legs queued and the fill confirmed: an exit crossing
       must wait. The legs are then dropped by kill, or sent one after the other before the frame's
       FCS, or dropped at a bad verdict. After a good verdict the confirmed state is committed and
       the next crossing exits, and after the bad verdict the entry is rolled back and the next
       crossing enters.

The bound checker ``tbt_pair_lane_chk`` asserts the 13-cycle budget of every action, the cycle of the
position read, one action in flight per pair (no second action in the two cycles before the risk
result, and no action while ``ord_all_queue`` holds an order of the pair), and the host and event
handshakes.
