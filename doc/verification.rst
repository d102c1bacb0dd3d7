Top-level verification plan
===========================

The top-level testbench drives ``tbt_top`` through its ports only and checks every result against
a transaction-level reference model written from the interface specification. The model is the
Python package ``tbt_model`` in ``dv/model``. It takes the same inputs as the testbench (the two
lines' frames with their start cycles and lanes, the register script and the host frames) and gives
the expected order frames, events and latencies. Exact values come from ``fractions`` and integer
arithmetic, the FCS from ``zlib.crc32`` and the feed frames from scapy, so no expected value comes
from the design.

Testbench
---------

The testbench (``dv/top``) is plain SystemVerilog with modules, tasks and queues, and it builds in
the simulator and in Verilator 5.052 (``--binary --timing --assert``). Every run starts from a
random initial state with assertions on, and the bound checker of every unit (``dv/checkers``) is
compiled in, so the units' assertions run in every top-level test as well as in the unit tests.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Part
     - Job
   * - ``tbt_tb_xgmii_src`` (two)
     - Replays a line's word file. The generator has already placed each frame at its start cycle
       and lane (0 or 4), with the skew between lines, the inter-frame gap, /E/ injection and FCS
       corruption, so the source only counts cycles.
   * - ``tbt_tb_xgmii_mon``
     - Watches the order port. It checks /S/ in lane 0, the preamble and the SFD, logs every
       non-idle word with its cycle, records each frame's start cycle and writes ``orders.pcap``.
   * - ``tbt_tb_axil_drv``
     - Runs the register script: writes, checked reads, polls and accesses that must answer
       SLVERR, each at or after a given cycle. A line waits until every earlier access has been
       answered, except a write marked N, which is offered once the access before it has been
       taken. Responses to N writes are taken in order, and a response with no write outstanding
       is an error.
   * - ``tbt_tb_axis_host_drv``
     - Sends host frames on ``s_axis_host``. A beat can be held back to a given cycle, so that a
       register write lands between two rows of one frame.
   * - ``tbt_tb_evt_mon``
     - Takes event records with random backpressure from a fixed seed, checks ``tlast`` on the
       fourth beat and logs every record.
   * - ``tbt_tb_risk_host_mon``
     - Bound into the risk gate. Logs every request on its ``host_req`` in the cycle the window
       takes it, for the kill and heartbeat bounds, and every cycle in which
       ``risk_time_stat.parity`` pulses, that is in which the gate pushes an EVT_PARITY.
   * - ``check_run.py``
     - Runs the model on the case, then compares orders (bytes, order, abort, start cycle) and
       events with it, checks each FCS with zlib and the emitted pcap with tshark (IPv4 and TCP
       checksum validation, TCP sequence continuity per session).

Cycles are counted at the ports. Cycle 0 of an order is the cycle in which the word holding the last
byte of its deciding price is on the feed port, and the order's /S/ word must be on ``ord_txd`` in
cycle 26 whenever the order port is idle and its frame is live, whatever the other line carries. The
model knows both conditions, so every such order is measured. An order queued behind another one
must start 18 cycles after it, and a verify-mode order waits for the good verdict of every frame in
its mask, with the start the order builder section gives.

A test is a case folder in ``dv/tests/cases`` and a line in ``dv/top/tests.txt``. The folders are
written by ``dv/top/gen_cases.py``. Each holds the two lines' frames as pcap files with a schedule
(start cycle, lane, injected errors), the word files that the sources replay, the register script,
the host frames, the reset schedule and the model configuration. The simulation gets
``+case=<folder>`` and writes everything into its run folder (``+run_dir``). The test runner then
runs the post-check named by ``+post=`` on that folder, and a run passes only when both the
testbench and the post-check pass. Started by hand, the testbench runs the post-check itself when
it gets ``+post``, and without ``+run_dir`` it picks a folder under ``build/top_runs``.

After the traffic every case reads ORDERS_SENT, ORDERS_ABORTED, UNVERIFIED_SENDS and, when an
order was measured, TIME_HIST_MIN, and compares them with the model's counts and with 26 cycles.

Where the model cannot know a cycle, it does not check one. This covers orders of replayed frames,
whose start depends on the replay's drain rate, and orders that follow a frame cut short by a bad
verdict before its start word. Their contents and their order on the port are still checked.

The model also knows which beats of a bad live frame the line arbiter blanks. For a frame that fails
its FCS or an /E/ at its full length, these are the parts shown from two cycles after the word with
the last FCS byte, so the model gives the EVT_MSG_OVERRUN of the message they cut off with every
field. For other bad live frames that event may or may not come. The deadline in an
EVT_PENDING_TIMEOUT is counted in the lanes' cycle count, which is 0 in cycle r+2 when ``rst_n`` is
high from cycle r, and the scan's visit may come up to 63 cycles after it.

The inhibit cases are written by ``dv/top/gen_inhibit_cases.py`` and the cases for the risk gate's
and order builder's rarer outcomes by ``dv/top/gen_cover_cases.py``. Both are checked by
``dv/top/check_run.py``. The model holds back a pair's decision while either leg's channel shows a
gap in the cycle the lane samples the status (cycle 19, one cycle before the decision). It takes
the gap from the arbiter's held frames: a frame held at its landing in cycle L shows the gap from
L+1, and the landing that puts the expected frame in flight clears it from L+1. Where an edge moves
at a verdict, a re-sort or a gap walk instead, the model does not time it, and it refuses a case
whose decision falls near such an edge unless a stale mark covers it. A token of a live frame that
waited in the extractor has its orders timed from the cycle it is shown. The gate's queue check
counts the entries listed in cycle 21 and the pushes of cycles 21 and 22, and a case in which a
departure within a cycle of that sample would change the answer is refused.

The cases of body sums, absent legs, abort times and replayed frames are written by
``dv/top/gen_repair_cases.py`` and checked by ``dv/top/check_run.py``. For a leg the model takes a
side with a zero price as absent, and the leg as absent when its price select needs that side (the
bid, the ask, or either side for the mid). In these cases the model also gives data0 of
EVT_ORDER_SENT and EVT_ORDER_ABORT, the time of day in the start word's cycle. It counts from 0 in
cycle r+2 when ``rst_n`` is high from cycle r, adds 2 ns and the fraction 0x8F5C28F6 at every edge
after it, and takes the fraction's carry one cycle late. The cases also read the tick-to-trade
histogram, which the model fills with the orders of live frames whose start word left.

The cases of pairs stopped or held for a while (a slot row of the risk gate with bad parity,
standing orders past a full table and a remap hold) are written by ``dv/top/gen_hold_cases.py`` and
checked by ``dv/top/check_run.py``. For them the model keeps the order builder's 16 standing
entries, lowest free entry first, and keeps an order by its pair when all 16 were taken at the start
of the cycle of its last FCS byte. A bad verdict halts the hit entries in entry order and then each
marked pair once, in pair order. A slot row fault stops the pairs whose legs name the instrument (or
every pair for both copies) from the update that finds it, and a leg moved while frames it
depended on are open holds its pair until the last of them has its verdict. The model collects
those frames from the pair's versions and from the open frames that wrote the old instrument
before the mark, and refuses a case with a token of the new instrument before the refresh.

The host frame store case is written by ``dv/top/gen_store_cases.py`` and checked by
``dv/top/check_run.py``. The model finds the row that a write of PARITY_INJECT bit 2 reaches from
the cycles in which the source offers the beats. A row is taken to be written in the cycle after its
last beat is offered, or up to 8 cycles later when the store holds ``tready`` low, and the write
acts within 12 cycles of its scripted cycle, so a case in which a row's write may meet the injection
is refused. The frame holding the row ends with the abort word in place of data word 4r, its
EVT_PARITY comes with the abort word, and its session's ``snd_nxt`` stays where it was, so the next
flagged frame of that session reuses the sequence number. For such a frame the post-check compares
the bytes before the abort word and the four bytes in it, which must be the CRC register over those
bytes without its final inversion. A host frame that is listed while the port is busy starts exactly
when the port frees unless an order is ready then, and its start is checked. A frame that finds the
port idle starts at an estimate 8 cycles after its last beat, so neither its start nor that of an
order waiting behind it is checked, and a case in which that estimate comes within 16 cycles of an
order's start is refused. HOST_FRAMES_SENT counts the frames whose last FCS byte left, and
PARITY_ERRORS counts the aborted frame.

The flow tests (throughput, feed health, the event queue, resets and error counters) are written by
``dv/top/gen_flow_cases.py`` and checked by ``dv/top/check_flow.py``. Their model,
``tbt_model.flow``, adds to the block model what these tests need: each line's 16 descriptor slots
and 64 pages, the early gap that a dropped or cut-off frame declares, silence windows and stale
marks until the host clears them, runts without a sequence number, the squashing of a bad frame's
messages up to cycle 19, and the gap walk, which runs again when its last cycle meets a landing,
frame start or verdict. As in the design, a frame starts live at its first beat or never, a live
start that does not win at its landing is withdrawn, a winner that did not start live is stored
and replayed with its EVT_REPLAY, and a live start needs a slot only if it has to be held. The
specification bounds the end of a replay that catches up with its writer only from below, so a
frame of the channel whose first beat comes within 16 cycles of the model's estimate of that end
may go live or be replayed. The model accepts either for it: its EVT_REPLAY may be missing, its
orders are checked without a start cycle, and CHAN_REPLAYS is checked against a range. The flow post-check
matches each unit's events in order with such optional events taken or left out, and it also checks
register reads against ranges, the ``irq`` line at given register accesses, the cycle by which an
event must have been taken, and the accesses that a reset must have cut.

The bound cases are written by ``dv/top/gen_bound_cases.py``. In ``bound_cut`` frames are cut short
on the wire so that their bad verdict comes with their first payload beat or one cycle before it,
on either line, and the other line's good copies must then be delivered. The flow model reads a cut
frame's headers from the wire and takes every byte past the UDP payload offset, its FCS bytes
included, as payload. A frame whose bad verdict comes no later than its landing is dropped there.
Its EVT_FRAME_BAD is compared on the line flag only, because the specification does not say
whether a landing after the verdict is reported, while a frame that never lands must show the
landed flag clear and data0 0. The ``bound_kill_*`` cases keep both lines busy with 16-byte two-sided quotes, line B half a
frame behind line A, and offer BOOK_READ, BOOK_CLEAR or INST_READ and the kill right behind it as
N writes, so the kill is offered while the first write is unanswered. ``bound_kill_heartbeat``
offers BOOK_READ, HEARTBEAT and the kill in the same way. The register driver logs the cycle a in
which each write's address and data have both been taken (``axil_handshakes.txt``), and
``check_run.py`` allows no new /S/ word after a+4 of the kill write. It also checks that every
write is answered exactly once and in the order of the handshakes. BOOK_READ and BOOK_CLEAR find
no cycle free of tokens, so they must still be unanswered when the kill is taken and must give up
with SLVERR exactly 258 cycles after their handshake. That is HOST_WAIT_CYCLES after their first
cycle on the book's port plus a cycle on each side in the control unit. BOOK_READ must leave the
read-back registers at their reset values and BOOK_CLEAR the quiet instrument's row as it was.
Later triggers must fail with the kill bit as the risk model gives. ``bound_parity_write`` reads back every bit of the risk
gate's PARITY_INJECT and checks that an injection taken back with 0 leaves the next adjust alone.

The wait cases are written by ``dv/top/gen_wait_cases.py`` and checked by
``dv/top/check_wait.py``. In each, feed traffic holds one host access until it gives up, and the
host offers the kill beside it. Both lines carry back-to-back datagrams of 16-byte two-sided
quotes, line B 95 cycles behind line A so that their frame gaps never meet, and a quote in each of
eight frames of line A moves one pair's leg A. The cases of an INST_READ, a lane access and a slot
commit also hold frames of channel 2 in line B's buffer ahead of the stream. These are replayed
into the cycles that the live lines leave free, so a frame gap frees no cycle either. Their
datagrams carry no header, because a header's bytes give no token, and the sequence number's low
byte goes in the first quote. The held accesses are BOOK_READ (offered by a host that waits for
each response, and by one that does not), BOOK_CLEAR, an INST_READ right behind a slot commit
that has spent the stretch's budget, a read of PAIR_BETA and a PAIR_COMMAND while lane 0 takes a
message in every cycle, and a slot commit whose refresh waits for a long live frame to end. Except
in ``wait_book_read_serial``, the host offers four HEARTBEAT writes and then the kill, each as soon
as the one before has been handshaken. Every trigger's order would start later than o+269, o
being the first cycle in which the kill is offered, so every trigger must fail with the kill bit.

``check_wait.py`` takes its constants from the interface specification. An access that gives up
must answer SLVERR with its response exactly 258 cycles after its handshake. The slot commit must
answer OKAY with its response in D+2, D being the cycle of the risk gate's answer. A monitor bound
into the book (``book_host.txt``) gives D, the old-entry read C (from the lane mark in C+4) and the
refresh record, and the post-check requires D = C+9 or C+10 and the refresh record after the
commit's answer. Each HEARTBEAT must be taken in the cycle it is offered and reach the risk gate's
port in the next. Behind a held write, the first HEARTBEAT response must come in the cycle after
the held write's and the kill must be taken two cycles after the held write's response. Beside a
held read, each HEARTBEAT response must come three cycles after its handshake and the kill must be
taken in the cycle it is offered. The kill must reach the gate's port in the cycle after its
handshake and by o+266, and no new /S/ word may come after o+269. The host that waits for each
response must offer the kill only after the held write's response.

The cases in which a kill, a heartbeat lapse and a parity error of the risk gate meet are written
by ``dv/top/gen_stop_cases.py`` and checked by ``check_run.py``. Each of these events must leave
on the event stream, in the order the model gives. The cycles come from the risk gate section
(Events and error counts). EVT_KILL is raised in w, EVT_HEARTBEAT_LAPSE in h+W+1 and the
EVT_PARITY of a GLOBAL_DEPTH write stored with bad parity in g+2, g being the cycle in which the
risk window takes that write. Each is pushed into the gate's shared queue in the next cycle, and
the events pushed in one cycle enter in the order EVT_PARITY, EVT_HEARTBEAT_LAPSE, EVT_KILL. The
model takes w, h and g from the risk window log and predicts every push from them, so the
post-check requires exactly that order. The cycles in which the run shows
``risk_time_stat.parity`` pulsing are checked as well, and they must equal the model's EVT_PARITY
pushes in g+3.

The placings push the EVT_PARITY from four cycles before the lapse to two cycles after it, and from
three cycles before the kill to the kill's own cycle. The post-check requires one placing that
pushes it in the same cycle as the stop event and one that pushes it a cycle earlier. It also
requires that the risk window took every write of a placing in exactly the cycle the placing was
built for.

The testbench closes every port from reset assertion until the release has taken effect: with
``rst_n`` high from cycle r, no ready or valid may be high on the AXI ports before cycle r+3, and the
order port must carry idles in cycle r+3. A register access or host frame that reset cuts is given
up by its driver, and a register script line marked to be cut is not an error.

Cover points
------------

Each cover point is a condition that a test must reach. Those of the first table are cover
properties in cover monitors, which watch ports, with two exceptions. ``dv/top/tbt_tb_cover.sv`` is
bound into ``tbt_top`` and watches the block's ports and the ports between its units. The monitors
in ``dv/checkers`` (``tbt_book_cover``, ``tbt_pair_lane_cover``, ``tbt_risk_cover`` and
``tbt_order_tx_cover``) are bound to their unit in the unit tests and in the top-level testbench
alike, so both count. Two conditions have no port of their own: the pair lane monitor reads the
trigger state versions and the order builder monitor the free entries of the standing order
table, the same signals that those units' checkers read. ``make coverage`` reads every point from
the coverage data and fails when one is missed (see Coverage). The tests column names the tests
that hit each point in the last measured run, with the top-level tests first.

.. list-table::
   :header-rows: 1
   :widths: 30 48 22

   * - Cover point
     - Condition
     - Tests
   * - ``live_prices_one_cycle``
     - Both live contexts decide a price in one cycle, so line A's token goes ahead with ``early``
       set.
     - live_full_load, live_replay, live_same_cycle, live_two_verdicts and more
   * - ``verdicts_a_good_b_bad``, ``verdicts_a_bad_b_good``
     - Verdicts of both lines' MACs in one cycle, good on one line and bad on the other, in both
       orders.
     - live_two_verdicts
   * - ``verdicts_good_and_bad_one_cycle``
     - The arbiter's verdict shows a good id and a bad id in one cycle.
     - live_two_verdicts
   * - ``pair_three_versions``
     - A pair holds its committed trigger state and two speculative versions.
     - live_verify_mixed, live_versions; unit: tbt_pair_lane_live_random, tbt_pair_lane_live_s12 and
       more
   * - ``pair_remap_held``
     - A pair stays held after its refresh cleared the remap mark, because frames that were open at
       the move have not closed yet.
     - remap_hold; unit: tbt_pair_lane_remap_hold
   * - ``replay_beside_live_lines``
     - A replayed beat goes to the extractor beside parts of both live lines.
     - live_replay
   * - ``seq_wrap``
     - A line's sequence number 0 follows 0xFFFFFFFF on the same channel.
     - seq_wrap, throughput
   * - ``gap_window_expired``
     - EVT_GAP after a gap window ran out.
     - gap_early, seq_wrap
   * - ``gap_declared_early``
     - EVT_GAP with the early flag, because slots or pages ran out.
     - gap_early, gap_pages
   * - ``silence_stale``
     - EVT_STALE after a silence window.
     - silence
   * - ``risk_fail_inhibit``, ``risk_fail_price``, ``risk_fail_qty``, ``risk_fail_notional``,
       ``risk_fail_collar``, ``risk_fail_position``, ``risk_fail_pair_tokens``,
       ``risk_fail_global_tokens``, ``risk_fail_queue_full``, ``risk_fail_kill``,
       ``risk_fail_heartbeat``
     - A risk result fails with that reason bit, one point per bit of ``tbt_risk_reason_t``.
     - risk_parity_risk, risk_lanes, risk_limits, review_dr19, risk_fail_price (``risk_fail_price``),
       queue_full (``risk_fail_queue_full``) and more; unit: tbt_risk_parity,
       tbt_risk_random_lanes and more
   * - ``parity_book_price_row``, ``parity_book_instrument_limits``,
       ``parity_book_instrument_slots``, ``parity_book_size_row``, ``parity_book_band_copy``
     - EVT_PARITY from the book with flag bit 0, 1, 2 or 3 (the size row, bit 3 alone), or with bits
       3 and 1 (the size path's band copy).
     - risk_parity_book; unit: tbt_book_parity_inject, tbt_book_parity_injection,
       tbt_book_band_copy_parity; unit tests only: ``parity_book_size_row``
   * - ``hold_keeps_buffer_waiting``, ``hold_keeps_live_context_waiting``
     - A kept cycle (``book_ext_hold`` set and a token shown in the cycle before) holds back a
       waiting token of the buffer context or of a live context.
     - remap_refresh (buffer), host_live_tokens (live context); unit:
       tbt_msg_extract_hold_waiting, tbt_msg_extract_hold_buffer and more
   * - ``hold_passes_live``, ``hold_passes_early``
     - A live token, or line A's early token, is shown in a kept cycle.
     - host_live_tokens; unit: tbt_msg_extract_hold_live_early and more; unit tests only:
       ``hold_passes_early``
   * - ``host_cycle_passes_waiting``
     - A waiting token is shown in the cycle after the host's, which is not kept.
     - remap_refresh; unit: tbt_msg_extract_hold_pairs_saturated and more
   * - ``parity_lane_mirror``, ``parity_lane_bank``, ``parity_lane_limits``
     - EVT_PARITY from a lane for its mirror, parameter bank or limits.
     - risk_parity_lane; unit: tbt_pair_lane_host_window, tbt_pair_lane_parity_inject and more
   * - ``parity_risk_positions``, ``parity_risk_slots``, ``parity_risk_mirrors``,
       ``parity_risk_pair_table``, ``parity_risk_global_bucket``
     - EVT_PARITY from the risk gate after a PARITY_INJECT write of that table's bit. The event does
       not name the table, so the monitor takes it from the write.
     - risk_parity_risk; unit: tbt_risk_parity
   * - ``parity_order_body``, ``parity_order_header``, ``parity_order_host_store``
     - EVT_PARITY from the order builder for a body, a session header or a host frame's store word.
     - review_dr21, risk_dr21, risk_parity_order, parity_host_store; unit:
       tbt_order_tx_cancel_restart, tbt_order_tx_parity_abort and more
   * - ``abort_verdict_on_wire``
     - EVT_ORDER_ABORT for a bad verdict after the order's start word left (time of day set).
     - fcs_before, forwarding, live_cross_pair, review_dr21 and more; unit:
       tbt_order_tx_abort_on_wire, tbt_order_tx_bad_dep and more
   * - ``abort_verdict_at_start``
     - EVT_ORDER_ABORT for a bad verdict that held the start word back (time of day zero).
     - live_two_verdicts; unit: tbt_order_tx_abort_on_wire, tbt_order_tx_cancel_restart
   * - ``abort_body_parity``, ``abort_header_parity``, ``abort_no_header``
     - EVT_ORDER_ABORT for the other causes, one point each.
     - review_dr21, risk_dr21, risk_parity_order; unit: tbt_order_tx_cancel_restart,
       tbt_order_tx_parity_abort and more; ``abort_no_header``: abort_no_header
   * - ``unverified_send``
     - EVT_UNVERIFIED_SEND: a bad verdict after the order's FCS left.
     - fcs_after, live_cross_pair, live_two_verdicts; unit: tbt_order_tx_abort_on_wire,
       tbt_order_tx_bad_dep and more
   * - ``standing_table_near_full``
     - Fewer than two free entries in the table of standing orders, so the next orders that
       stand are kept by pair.
     - standing_full; unit: tbt_order_tx_standing_full
   * - ``kill_on_wire``, ``heartbeat_lapse_on_wire``
     - EVT_KILL or EVT_HEARTBEAT_LAPSE taken while an order is on the port.
     - risk_kill, risk_kill_sweep, risk_heartbeat, risk_heartbeat_sweep
   * - ``z_saturated_report``
     - EVT_SHADOW with the saturation flag.
     - shadow_report
   * - ``event_queue_full``
     - An event is dropped and counted in the overflow count.
     - event_queue
   * - ``unit_event_queue_full``
     - The extractor's own event queue is full and drops an event.
     - unit: tbt_msg_extract_event_drops
   * - ``order_queue_full``
     - The order queue has no free entry.
     - queue_full; unit: tbt_risk_early, tbt_risk_queue_full and more
   * - ``reset_mid_feed``
     - Reset asserted while both lines carry a frame.
     - reset_mid, reset_points
   * - ``reset_mid_order``
     - Reset asserted while an order is on the port.
     - reset_mid
   * - ``reset_order_start``
     - Reset asserted one cycle after an order's start word.
     - reset_points
   * - ``reset_mid_host``
     - Reset asserted with a host frame half sent.
     - reset_points
   * - ``reset_mid_axil``
     - Reset asserted with a register write in flight.
     - reset_points
   * - ``reset_events_waiting``
     - Reset asserted with a record waiting behind a stalled event sink.
     - reset_points
   * - ``reset_mid_replay``
     - Reset asserted during a replay while the event sink has taken part of a record.
     - reset_points
   * - ``first_cycle_axil``, ``first_cycle_host``, ``first_cycle_feed``
     - A register access, a host frame beat or a feed frame start in the first cycle after reset
       ends.
     - both_legs, error_counts, event_queue, fcs_after and more

The top-level cases risk_fail_price, queue_full and abort_no_header reach ``risk_fail_price``,
``risk_fail_queue_full`` with ``order_queue_full``, and ``abort_no_header`` at the top level, as
the coverage run over 538 passing runs counted them there as well as in the unit tests. The cases standing_full and remap_hold reach
``standing_table_near_full`` and ``pair_remap_held`` at the top level, because the last four orders
of standing_full find the table full and remap_hold reads REMAP_WAIT without REMAP_A after the
refresh, and that run counted both there. ``hold_passes_early`` and ``unit_event_queue_full`` (a
unit's point by design) are reached in unit tests only.

The other points are outcomes that only the reference model can tell, such as a latency measured
from a frame's start lane or a decision exactly on a threshold. The post-check writes the ones a
run reached to ``cover.txt`` in its run folder, and ``make coverage`` does not read them.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - Cover point
     - Condition
     - Tests
   * - ``lat_quiet_lane0``
     - An order measured at 26 cycles from a frame that started in lane 0 on a quiet line.
     - one_pair, lanes_load
   * - ``lat_quiet_lane4``
     - As above, with the frame started in lane 4.
     - lanes_load
   * - ``lat_full_load``
     - An order measured at 26 cycles while both lines carry back-to-back frames with a fixed skew.
     - lanes_load
   * - ``both_legs_one_datagram``
     - Both legs of one pair updated by one datagram, the second message deciding.
     - both_legs
   * - ``swap_between_legs``
     - A parameter swap applied between the two legs' messages of one datagram.
     - param_swap
   * - ``risk_lane0_fail_lane1_pass``
     - One message fails risk in lane 0 and passes in lane 1, and lane 1's order starts in cycle 26.
     - risk_lanes
   * - ``fcs_bad_before_start``
     - An inbound frame fails before its order starts, so the order never reaches the port.
     - fcs_before
   * - ``standby_replay_next_arriving``
     - Line A's copy of N fails while line B's copy is buffered and N+1 arrives on both lines. Every
       message of N and N+1 is used once, in order.
     - standby_replay
   * - ``z_on_threshold_wide``
     - z exactly on the entry threshold at the widest prices triggers, and one unit of 2^-40 below
       does not.
     - z_threshold
   * - ``rollback_next_frame``
     - The first message of the frame after a bad one decides on committed prices.
     - rollback
   * - ``forward_live``, ``forward_replay``
     - A quote sees the update of the quote just ahead of it on the same instrument, on a live
       frame and on a replay.
     - forwarding
   * - ``verify_wait``
     - Orders of a verify-mode channel start only after the frame's good verdict, and a bad
       frame's queued orders never reach the port.
     - verify_mode
   * - ``throughput_full_rate``
     - Both lines at full line rate with 60-message datagrams and one copy in 100 failing its FCS.
       Every message leaves its mark once, in order, in the orders, the events or the book.
     - throughput
   * - ``stale_clear``
     - The host clears a stale mark and the channel's pairs trade again.
     - silence, gap_early
   * - ``gap_early_slots``
     - A line runs out of descriptor slots while gaps are open on two channels. The channel owning
       the oldest held frame declares its gap at once with the early flag, the other keeps its
       window, and the held frames replay in order.
     - gap_early
   * - ``gap_early_pages``
     - A held frame finds no free page and is cut off, and the gap is declared at once.
     - gap_pages
   * - ``gap_inhibit_edges``
     - A pair with a leg on a channel in a gap is held back exactly while the lane samples the gap,
       one cycle either side of both edges, while a pair on another channel trades.
     - inhibit_gap
   * - ``crossed_inhibit``
     - A crossed book holds back the two pairs with a leg on the instrument until the message that
       uncrosses it, on which both trade.
     - inhibit_crossed
   * - ``band_drop_no_decision``
     - Quotes outside the band leave the row's prices as they were and make no decision.
     - inhibit_band
   * - ``wait_queue_order_timed``
     - Orders of tokens that waited in the extractor start in the cycle their shown cycle gives,
       alone and one cycle behind a live token of the other line.
     - wait_start

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL and the cover points in Verilator
5.052. It builds every test with ``--coverage-line`` and ``--coverage-user`` and otherwise with the
options of ``make test SIM=verilator`` (``--timing --assert``, unique X initial values, random
initial state from ``+verilator+rand+reset+2`` and the test's seeds). It runs the whole suite, unit
and top level, through the same runner, so the known list, the pass rule and the closing
"N passed, N failed" line are the same. Each run writes ``coverage.dat`` in its run folder. The
report (``dv/coverage/report.py``) then merges the data of every passing run with
``verilator_coverage``, counts it and prints the figures per unit and for the block. A failed run
fails the target anyway and its data is not counted.

Only the RTL is counted. ``lint/coverage.vlt`` turns line coverage off for everything under
``dv`` (testbenches, checkers, cover monitors and macro models), and the report reads only points
of files under ``rtl``. It counts the points of the merged data as follows:

- A branch is one arm of an ``if``, ``else`` or ``?:`` at one place in the source, summed over
  every instance and run. Verilator counts case items as lines, not as branches.
- A line is a source line that a line or branch point names, and it is hit when one of those
  points was hit. For example, the two lines of an ``else begin ... end`` with one statement
  belong to the ``else`` arm's point.

A unit is the file name's prefix (``tbt_book*``, ``tbt_line_arb*``, ``tbt_order*``,
``tbt_replay_buf`` and so on), so a shared file such as ``tbt_fifo.sv`` is a unit of its own. The
block and every unit must reach 90% of lines and 90% of branches. The target also fails when a
passing run left no data, when ``verilator_coverage`` fails, when a line of the data cannot be
parsed, and when a cover point is missed or is not in the list.

Exclusions stand in ``dv/coverage/exclusions.txt``, one line each with the file and line (or a
range of lines), the kind (line, branch or both), a piece of text that the first line must still
hold, and the reason. Only code that no stimulus can reach belongs there: the default of a complete
case, code that exists for assertions only, or a path of the synthesis macros. An entry whose line
has moved, or that matches no point, fails the target, so it is fixed together with the RTL. The
file now holds the constant functions of the RAM tiling (``tbt_ram_1rw_tiles``,
``tbt_ram_1r1w_tiles``), which pick the macro kind while the design is elaborated, so no simulation
runs them. The cover points that must be hit are listed in ``dv/coverage/cover_points.txt``.

The figures below are of the coverage step of ``.ci/run`` on this tree, over 538 passing runs
of every test listed, unit and top level, with the exclusions above. The two listed failing tests
were run and not counted.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines hit
     - Branches hit
   * - ``tbt_book``
     - 694 of 694 (100.0%)
     - 244 of 246 (99.2%)
   * - ``tbt_ctrl``
     - 283 of 285 (99.3%)
     - 96 of 96 (100.0%)
   * - ``tbt_fifo``
     - 63 of 63 (100.0%)
     - 32 of 32 (100.0%)
   * - ``tbt_line_arb``
     - 991 of 1,006 (98.5%)
     - 280 of 284 (98.6%)
   * - ``tbt_msg_extract``
     - 609 of 609 (100.0%)
     - 143 of 146 (97.9%)
   * - ``tbt_order``
     - 917 of 925 (99.1%)
     - 277 of 280 (98.9%)
   * - ``tbt_pair_lane``
     - 967 of 984 (98.3%)
     - 236 of 240 (98.3%)
   * - ``tbt_ram``
     - 18 of 18 (100.0%)
     - 12 of 12 (100.0%)
   * - ``tbt_replay_buf``
     - 138 of 138 (100.0%)
     - 58 of 58 (100.0%)
   * - ``tbt_reset_sync``
     - 5 of 5 (100.0%)
     - 2 of 2 (100.0%)
   * - ``tbt_risk``
     - 741 of 745 (99.5%)
     - 167 of 170 (98.2%)
   * - ``tbt_rx_mac``
     - 453 of 479 (94.6%)
     - 103 of 108 (95.4%)
   * - ``tbt_time_stats``
     - 176 of 176 (100.0%)
     - 38 of 40 (95.0%)
   * - ``tbt_top``
     - 14 of 14 (100.0%)
     - 0 of 0 (100.0%)
   * - Block
     - 6,069 of 6,141 (98.8%)
     - 1,688 of 1,714 (98.5%)

The runner starts the runs of a compile as soon as that compile ends, so the unit tests run while
the top testbench compiles. The top testbench's C++ is split (``--output-split``,
``--output-split-cfuncs``) into one group per build job (``COVERAGE_BUILD_JOBS``, by default
``JOBS``), which the compiler then builds in parallel. Besides the report, the build folder holds
the merged data (``tests/coverage/merged.dat``), the same data in lcov format (``merged.info``) and
the annotated sources (``annotated/``). With ``JOBS=3 COVERAGE_BUILD_JOBS=2`` on a shared
eight-core machine (load average 25 to 33 from other work) the whole target took 31 minutes, of
which the top testbench's compile took about 25, with the unit tests running beside it. Unit
builds that had not changed since the previous run were reused in that measurement. In a run of
``make ci`` from a clean clone on eight cores, with little other work, the target took about 12.5
minutes.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Test
     - Stimulus
     - Targets measured
   * - one_pair
     - Book load, then one quote that moves z of pair 0 past its entry threshold.
     - Latency (26 cycles), order bytes, TCP sequence, FCS
   * - lanes_load
     - Eight pairs, triggered on a quiet line from both start lanes, then inside back-to-back
       30-message datagrams on both lines with a skew of 30 cycles.
     - Latency across load and start lane
   * - both_legs
     - One datagram updating leg A and then leg B of one pair.
     - Decision on both new prices, latency from the second message
   * - param_swap
     - Pair 0's new bank (lower entry, other mu, sizes and aggression) is committed with a swap
       request, and the SWAP write lands between its leg A message and its leg B message, 30
       messages apart in one datagram.
     - Leg A decides on the old bank, leg B triggers on the new one, order sizes from the new
       bank
   * - risk_lanes
     - Instrument 10 is leg A of pair 0 (lane 0) and pair 1 (lane 1). Pair 0's order size is above
       the instrument's limit.
     - DR-5: risk fail event for pair 0, pair 1's order in cycle 26
   * - fcs_before
     - Bad FCS on a frame whose order has not started, then on one whose order is on the wire,
       then a good copy.
     - Abort with /E/, returned sequence space, rollback of pair state
   * - fcs_after
     - Bad FCS 90 cycles after the deciding price.
     - Standing order, HALTED pair, unverified-send event
   * - standby_replay
     - DR-2 case with 40 cycles of skew.
     - Delivery once and in order, replay event
   * - rollback
     - A bad frame moving leg A, then a frame whose first message is on leg B.
     - Rollback figure: no order from the second frame
   * - z_threshold
     - Leg prices of 0xFFFFFFF0 ticks with beta 1.0 and mu set so that z is exactly the largest
       entry threshold, and one unit below.
     - Exact compare at the threshold
   * - reset_mid
     - Reset in mid-traffic and accesses in the first cycle after it ends.
     - Reset behavior of every port
   * - seq_wrap
     - Channel 0 runs from 0xFFFFFFFE across the wrap with line B 30 cycles late. On channel 1,
       0xFFFFFFFF is lost on both lines and 0 and 1 arrive.
     - DR-6: orders across the wrap, duplicates dropped, one gap event with 0xFFFFFFFF to 0, the
       held frames replayed in order, the stale channel's pair inhibited
   * - forwarding
     - DR-1: a bid and then an ask on one instrument three cycles apart, live, and again from a
       replay at 16 bytes a cycle.
     - The second quote triggers only on the merged row, in both cases
   * - shadow_report
     - A pair in shadow mode enters with z = 400 and exits at z = 0.
     - DR-16: EVT_SHADOW with the saturated report and its flag, state moved as if filled
   * - verify_mode
     - Channels in verify mode. A good frame with two triggers, a bad one with two more, then
       its good copy.
     - DR-4: orders start 3 cycles after the good verdict, the bad frame's queued orders leave no
       trace in sequence numbers or positions
   * - blank_overrun
     - Six live frames that fail, four by their FCS and two by an /E/, started in lane 0 (two
       beats blanked after the verdict) and in lane 4 (one beat), each followed by its good copy.
     - EVT_MSG_OVERRUN of every bad frame with the cut message's length and offset in ``aux`` and
       the ``eof`` beat's offset plus one in ``data0``, EVT_FRAME_BAD
   * - throughput
     - Both lines at full line rate, B 30 cycles behind A: 1,000 datagrams of 60 one-sided
       24-byte messages (1,484-byte IPv4 datagrams, 1,502-byte frames, a 12-byte average gap),
       and 20 of the 2,000 copies with a bad FCS on a line drawn from a fixed seed. The sequence
       number wraps from 0xFFFFFFFF to 0 half way (DR-6 at full rate). Filler quotes
       carry a serial number into the book, four shadow pairs take turns to enter, exit and re-arm,
       and 48 pairs trade once each from datagrams with two good copies.
     - No message lost, duplicated or reordered: every order, event and book row as the model
       gives them, frame and error counts of both MACs and the arbiter, no buffer overflow and every
       page free at the end
   * - silence
     - Channel 1's silence window is set to 1,500 cycles while its frames come every 400 cycles,
       then the channel falls silent twice. The host clears the first mark.
     - EVT_STALE with the expected number and the window, the stale channel's trigger held back,
       channel 0's trigger passed, CHAN_STATUS before and after the clear
   * - gap_early
     - DR-10: channel 0's 1001 lost on both lines, line A carries 1002 to 1018 back to back and
       line B follows 3,000 cycles later, with a gap window of 20,000 cycles. Channel 1's 2001 is
       lost too and its 2002 is held among them, with a window of 6,000 cycles.
     - Channel 0, owning the oldest held frame, gets one EVT_GAP with the early flag within 200
       cycles of line A's last frame, and channel 1 keeps its window. The held frames replay in
       order, LINE_OVERFLOW_A is 2, and the stale mark holds back a trigger until the host clears
       it
   * - gap_pages
     - Channel 0's 1001 lost on both lines, line A carries 1002 to 1013 as 1,502-byte frames and
       line B follows 3,000 cycles later.
     - 1012 cut off when line A's 64 pages run out, counted in LINE_OVERFLOW_A, an early EVT_GAP
       before line A's last frame ends, the ten held frames replayed in order and 1013 held in the
       pages they free, every page free at the end
   * - event_queue
     - 100 band events with the event sink stalled, then a drain, the causes and the count
       cleared, and 10 more events with the level cause enabled.
     - CTRL_EVT_LEVEL 64, CTRL_EVT_OVERFLOW 36, CTRL_IRQ_STATUS, ``irq``, the first 64 records
       delivered in order after the drain
   * - reset_points
     - DR-13: three resets in mid-traffic (see the cover points) and, after each, a feed frame,
       a register read, a host frame and a ready event sink in the first cycle, then the tables
       loaded again and a trade.
     - Ports closed through cycle r+2, idles on the order port in cycle r+3, the cut order
       aborted, reset values, frames ignored by the empty channel table counted, trading again

   * - error_counts
     - FCS, /E/, header, runt, length and oversize errors and duplicates on both lines.
     - Every error counter of the time and statistics window after a snapshot, again after a
       snapshot with clear, and zeros after that
   * - risk_kill, risk_heartbeat
     - Eight orders queue behind one datagram, and the kill (or a heartbeat lapse) lands while
       the fourth is on the wire.
     - The order on the wire finishes and commits, the rest are dropped, EVT_KILL or
       EVT_HEARTBEAT_LAPSE, a fail with the kill or heartbeat bit, STATUS, positions and bucket
       levels, then trading with continuous sequence numbers after the release
   * - risk_kill_sweep, risk_heartbeat_sweep
     - The kill write (or the lapse) moved one cycle at a time across the queued orders' start
       words, which come every 18 cycles, 18 placings each. Whatever the register latency, one
       placing then has an /S/ word due in w+3 (h+W+4) and another one due a cycle later.
     - No new /S/ word after w+3 (h+W+4), counted from the cycle the risk window took the write,
       an /S/ word at the bound in one placing and the next order dropped in another, and every
       start cycle against the model, which is given the same w and h
   * - risk_kill_at_lapse
     - A HEARTBEAT_WINDOW of 100, and a write of 3 to CONTROL (kill set, heartbeat kept on) that
       the risk window takes in h+W+1, so the switch is set in the cycle the lapse shows. Eight
       orders are queued so that the fourth has its /S/ word in h+W+4.
     - EVT_HEARTBEAT_LAPSE and then EVT_KILL, CTRL_EVT_OVERFLOW still 0, STATUS 3, the kill
       taken in exactly h+W+1, the /S/ word in h+W+4 and none after it, a trigger failing with the
       kill and heartbeat bits, trading after the release
   * - risk_parity_at_lapse
     - GLOBAL_DEPTH written after PARITY_INJECT bit 4 before each of seven lapses, taken from
       h+W+1 down to h+W-5, a cycle earlier each time.
     - Every EVT_PARITY and EVT_HEARTBEAT_LAPSE in the model's order, each EVT_PARITY pushed in
       g+3 (h+W+4 down to h+W-2) and ahead of the lapse when both are pushed in h+W+2,
       ``risk_time_stat.parity`` in exactly those cycles, each write taken in its cycle,
       CTRL_EVT_OVERFLOW still 0
   * - risk_parity_at_kill
     - The same write and then the kill, both offered beside a HEADER_COMMIT that the order
       builder holds for 23 cycles, so the risk window takes them 2 to 5 cycles apart.
     - Every EVT_PARITY and EVT_KILL in the model's order, each EVT_PARITY pushed in g+3 (w+1 at a
       spacing of 2, then w down to w-2) and ahead of the kill when both are pushed in w+1,
       ``risk_time_stat.parity`` in exactly those cycles, each spacing exact, CTRL_EVT_OVERFLOW
       still 0
   * - risk_limits
     - Quantity, notional, collar and position failures, review R-2 (60 + 60 against a limit of
       100 from messages three cycles apart) and two lanes of one message on one instrument.
     - Fail reasons in EVT_RISK_FAIL, positions and pass and fail counts
   * - risk_tokens
     - Per-pair depths and rates, a pair refilling at its own rate and the global bucket running
       dry across the lanes of one message.
     - Tokens charged when an order is sent and back after a bad frame, bucket levels read back
   * - risk_verify_dr4
     - DR-4: verify mode, four two-leg actions queued behind a frame that fails its FCS.
     - Queue count 8 before the verdict and 0 right after, positions and levels right after
   * - risk_pair_commands
     - Confirm fill, reject, clear halt and force state, cooldown, pending timeouts, and a confirm
       fill inside an open epoch that ends bad and one that ends good (DR-7).
     - Pair states through the following triggers, EVT_PENDING_TIMEOUT
   * - risk_swap_traffic
     - Three pairs' new banks staged and swapped while both lines carry back-to-back datagrams.
     - Old banks before the swap, new sizes and entries after, the active bank read back
   * - risk_dr21
     - DR-21: limit 100, position +100, a queued sell of 50, then a buy of 50 from a later
       message, with the sell on the wire, cancelled by a parity error, and cut by a bad FCS.
     - The buy fails with the position bit in the first two variants
   * - risk_parity_order, risk_parity_book, risk_parity_lane, risk_parity_risk
     - Parity injected through PARITY_INJECT into every table of the order builder, the book, the
       lanes and the risk gate, one fault at a time, with other pairs trading.
     - The touched pairs stop (and a frame aborts for a body or header) with EVT_PARITY until
       the repair, the others keep trading
   * - risk_remap
     - A pair's leg A moves to another instrument with one slots commit while both lines are
       loaded.
     - The pair holds until the copy is done, then trades on the new instrument's prices, limit
       and position
   * - risk_pending_timeout
     - Pending timeouts of 300 to 2,000 cycles on pairs of all four lanes: four entries, one exit
       after a fill and one state forced by FORCE_STATE, and a pair without a timeout that waits.
     - Each EVT_PENDING_TIMEOUT with its pending state, the deadline in the lanes' cycle count
       (a range of 13 cycles for the forced state) and the visit 0 to 63 cycles after it, the pairs
       HALTED
   * - risk_parity_size
     - PARITY_INJECT bit 3, then a quote whose size token writes the bad size row and a later one
       on the same instrument that triggers its pair.
     - EVT_PARITY with flag bit 3, the order at 26 cycles (no inhibit), the row's sizes read as
       zero and merged, PARITY_COUNT
   * - risk_adjust_race
     - DR-8: three rounds of eight queued orders 18 cycles apart, each with nine adjusts of the
       traded instruments committed 20 cycles apart, so the landings walk across the start
       decisions and FCS ends.
     - Every traded instrument's position read back after the traffic, pass and fail counts
   * - risk_dr21_channels
     - DR-21 with the sell in a channel 0 frame on line A that fails its FCS while the sell is on
       the wire, and the buy from a channel 1 frame on line B ten cycles after the sell's price.
     - The buy fails with the position bit, the sell is aborted, the position stays at +100
   * - live_winner
     - Line A streams a 1,500-byte datagram of channel X, and 10 cycles after it starts line B's
       first copy of channel Y's next datagram arrives with a trigger. Then the same with the
       copies the other way round, so each line wins one.
     - Both orders at 26 cycles
   * - live_same_cycle
     - Prices of both lines landing in one cycle: only line A's triggers, then only line B's, then
       both, with starts in lanes 0 and 4.
     - 26 cycles wherever the port is idle, the second order 18 cycles behind the first
   * - live_cross_pair
     - A pair with leg A on channel X and leg B on channel Y. Y's message reads X's speculative
       price and sends an order, then X's FCS fails, before and after the order's FCS has left.
     - The order dropped, aborted, or standing with HALTED and EVT_UNVERIFIED_SEND, Y's own book
       writes kept, positions, tokens and snd_nxt restored
   * - live_two_verdicts, live_versions
     - Frames of X and Y ending in one cycle, good and bad in both orders, and a pair with two
       speculative trigger-state versions whose frames fail in turn.
     - Orders, events and pair states against the model
   * - live_replay, live_buffer_full
     - A standby replay while both lines are live, and a lost frame with both lines busy until
       the buffers run out.
     - Delivery once and in order, early gap, overflow counts
   * - live_verify_mixed
     - One channel in verify mode and the other in cut-through on one pair.
     - The cut-through order at 26 cycles past a waiting verify-mode order
   * - live_channel_mismatch
     - A quote for an instrument of another channel, first of a qualifying template, then of one
       that does not qualify, whose price token waits behind line B's live token.
     - Both EVT_CHANNEL_MISMATCH of each quote, the price token's first for the live token and
       the size token's first for the waiting one, the count, the row unchanged
   * - live_wait_queue, live_full_load
     - A token of a template that does not qualify waiting behind a live one, and both lines at
       full rate on different channels with line B 28 bytes behind line A.
     - Merge order, 24 triggers at 26 cycles with early tokens among them
   * - review_dr17 to review_dr21
     - The design review's cases DR-17 to DR-21 as the review gives them (``dv/top/gen_review_cases.py``,
       checked by ``dv/top/check_review.py`` from expectations written from the specification).
     - DR-17: book rows and sizes read back, every order at 26. DR-18: 27 cycles for the late
       token, 26 for the rest. DR-19: one buy passes. DR-20: the cut-through order at 26 and TCP
       continuity. DR-21: the buy fails with the position bit
   * - review_s12, review_a12, review_a12_a13, review_a14, review_s14, review_s15
     - The counterexamples of the models of both lines live, each as its directed test.
     - The outcome each row of the models section names
   * - load_skew_1 to load_skew_4
     - Both lines at full load with different channel interleavings and a random skew per seed.
     - Every order of a live frame at 26 cycles, with the distribution printed
   * - inhibit_gap
     - Channel X loses frame 1001 and holds 1002 until 1001 arrives late. Five pairs with leg A on X
       are triggered through leg B on channels Y and Z, with their decisions sampling the status in
       the cycle of each edge and the cycle after it, and one in the middle, where a pair on Y
       trades as well. CHAN_STATUS is read in the gap and after it.
     - Orders of the pairs sampling before the rise and after the fall, at 26 cycles, none from
       the three sampling the gap, GAP bit of CHAN_STATUS
   * - inhibit_crossed
     - Instrument 10, leg A of pair 0 and leg B of pair 1, is crossed by a bid up to its ask, then
       pair 0's other leg, pair 1's other leg and a second crossed bid arrive, and the ask moving
       up uncrosses it. Pair 2 trades in the crossing datagram.
     - One EVT_CROSSED with the prices before and after, CROSSED_COUNT 1, no order from pairs 0
       and 1 before the uncrossing message and both on it, the row read back
   * - inhibit_band
     - A two-sided quote with its ask one above the band and its bid inside it, and a bid one below
       the band, both on a pair's leg, beside a trigger of another pair. The next quote inside the
       band moves the leg.
     - Two EVT_BAND with their fields, BAND_COUNT 2, no order from the band quotes, the pair's
       order from the next quote priced on the row as loaded, the row's prices read back
   * - inhibit_band_sizes
     - The same band quotes alone after the book load.
     - The row's sizes read back as loaded, BAND_COUNT 2 and no event for the size tokens
   * - risk_fail_price
     - Leg A quoted at a bid of 1, then a trigger that sells it at the bid less an aggression of 1.
     - EVT_RISK_FAIL with the price bit alone, the other pair's order at 26 cycles
   * - queue_full
     - One datagram triggers ten two-leg pairs and four one-leg pairs three cycles apart.
     - EVT_RISK_FAIL with the queue_full bit for the actions the full queue refuses, every other
       order in its cycle
   * - abort_no_header
     - A pair whose leg A belongs to a session with no committed header triggers, then another
       pair.
     - EVT_ORDER_ABORT with reason 4 and no EVT_PARITY, nothing on the port, ORDERS_ABORTED 1, the
       next order with the following order ID
   * - repair_body_sum
     - Bodies of all 0xFF outside the patch fields of each session's descriptor (halfwords adding
       up to 0x1900E6 for session 0) and one of random bytes from 0xC0 to 0xFF, each committed,
       read back with BODY_SUM, loaded and read back again. Then pair 0 trades both legs on the
       all-0xFF bodies and pair 1 the random body on session 0 right behind.
     - BODY_SUM of each body (0x00FF for session 0's), every order's bytes and TCP checksum from
       the model and tshark, the session's next order in sequence
   * - repair_absent_remap
     - Leg B of three armed pairs (lead-leg, shadow, both legs) moved to an instrument committed
       and never quoted, then leg A's bid up by one tick, half a tick of the mid.
     - No decision: no order, no EVT_SHADOW or EVT_RISK_FAIL, every pair FLAT
   * - repair_absent_clear
     - Leg B of four armed pairs, priced by the ask or the mid in lead-leg and shadow mode, cleared
       with BOOK_CLEAR and quoted on the bid side only. Then leg B quoted on both sides and leg A
       moved past the entry level.
     - No decision on the bid-only quote and every pair FLAT, then the lead-leg pairs entering
       with orders at 26 cycles and the shadow pairs with EVT_SHADOW
   * - repair_abort_tod
     - Four cut-through orders whose frames fail their FCS with the verdict in S-1, S, S+1 and S+2
       of the order's start word S, then a good frame's order.
     - The cancel in S-1 with data0 0, the abort word in V+1 with data0 the time of day of cycle S,
       and the same time of day in EVT_ORDER_SENT of the good order
   * - repair_hist_replay
     - Pair 0 trades on a live frame. Pair 1's trigger frame fails its FCS on line A and its good
       copy on line B, one cycle later, is held and replayed.
     - TIME_HIST_COUNT, minimum, maximum and bins count the live frame's two orders only
   * - wait_book_read_serial
     - BOOK_READ of a pair's leg while both lines are busy, and the kill from a host that offers
       each write only once the one before has been answered.
     - BOOK_READ's SLVERR response 258 cycles after its handshake, the kill taken in the cycle it
       is offered, no order after o+269
   * - wait_book_read_offered, wait_book_clear
     - BOOK_READ of a pair's leg, or BOOK_CLEAR of an instrument that nothing quotes, while both
       lines are busy, then four HEARTBEAT writes and the kill offered beside it.
     - The SLVERR response 258 cycles after the handshake, each HEARTBEAT taken when offered and
       answered right after the held write, the kill taken two cycles after the held response, no
       order after o+269
   * - wait_inst_read
     - A slot commit offered near the end of line A's first frame, which spends the stretch's
       budget, and an INST_READ right behind it, while channel 2's replay fills the free cycles.
       Four HEARTBEAT writes and the kill are offered beside the read.
     - INST_READ's SLVERR response 258 cycles after its handshake, the staging registers left as
       they were, the kill as in wait_book_read_offered
   * - wait_pair_read, wait_pair_command
     - A read of pair 0's PAIR_BETA, or CLEAR_HALT of a pair that never trades, while every stream
       instrument has a slot on lane 0 and the replay fills the free cycles, so lane 0 takes a
       message in every cycle. Four HEARTBEAT writes and the kill are offered beside it.
     - The SLVERR response 258 cycles after the handshake. Beside the read, each HEARTBEAT
       response three cycles after its handshake and the kill taken when offered, and beside the
       command the kill as in wait_book_read_offered. No order after o+269
   * - wait_slot_commit
     - A slot commit of the quiet instrument that moves lane 1 to a new row, offered 200 cycles
       before line A's first frame ends, with the replay beside it. Four HEARTBEAT writes and the
       kill are offered beside it.
     - OKAY with the response in D+2, D = C+9 or C+10, the refresh record after the answer, the
       kill taken two cycles after the commit's response, no order after o+269
   * - book_route_copy
     - Parity injected into the first copy of an instrument entry's channel, session and slots,
       into the second copy of another's, and into both copies of a third's, then a quote on each
       and on a fourth pair's leg, repair commits, and a quote that leaves each leg's prices as
       they are.
     - EVT_PARITY with flag bit 2 for each faulty entry, the quotes of the one-copy faults merged
       under inhibit, so their pairs trade on the merged bid after the repair, the both-copy
       fault's quote dropped, the fourth pair's order at 26 cycles
   * - remap_refresh
     - Leg A of pair 0 moves to instrument 30, and 30's slot commit is written while a stored
       datagram of 50 16-byte messages replays at 16 bytes a cycle, one buffer token in every cycle.
     - The commit answers within 40 cycles of its scripted cycle (the refresh does not wait for the
       run of buffer tokens, which lasts about 50 cycles), then the pair trades on 30
   * - live_same_start
     - Copies of one frame start in one cycle on both lines, line B's sequence field (programmed
       at datagram offset 10) landing a word before line A's.
     - Line B's copy goes live and wins, its order at 26 cycles
   * - wait_start
     - A token of a template whose price ends at offset 11, alone on an idle port, and then one
       decided in the same cycle as a live price of line B.
     - Each order's start cycle, the second one cycle later than the first relative to its cycle 0
   * - risk_slot_copy
     - Instrument 10 is leg A of pairs 0 and 5. PARITY_INJECT bit 5 of the risk window, then a
       slots commit of 10 that moves nothing, two adjusts of 10, a quote on 10 beside one on pair
       1's leg, and a second slots commit. Then bit 1 for instrument 14, an adjust, a quote on
       pair 3's leg, a slots commit, a quote on pair 2's leg and the clear of PARITY_FAULT bit 0.
     - One bad copy: EVT_PARITY for each adjust and for the slot update that rewrites the row,
       pairs 0 and 5 failing with the inhibit bit alone while pair 1 trades at 26 cycles,
       PAIR_LEVEL bit 16 of pairs 0 and 5 only, PARITY_FAULT bit 2 and STATUS bit 2 until the
       rewrite, and both pairs trading after it. Both copies: every pair stopped, still after the
       rewrite, until the host clears the fault
   * - standing_full
     - A 4,330-byte frame of channel 0 on line A (MAX_FRAME_LEN 4,400) writes leg B of 20 lead-leg
       pairs and stays open for 530 cycles. Frames of channel 1 on line B trigger 18 of them one
       every 18 cycles, 13 in a good frame and five in a frame that fails its FCS after their
       orders have left. The long frame triggers the other two between the failing frame's third
       and fourth.
     - Every order at 26 cycles with flag bit 0 of EVT_ORDER_SENT. The first 16 fill the table and
       the last four are kept by pair. The bad verdict gives three EVT_UNVERIFIED_SEND of the table
       entries in entry order and then two with flag bit 0 and the pair in ``aux``, those five
       pairs HALTED, UNVERIFIED_SENDS 5, and the long frame's own two pairs kept by pair are not
       halted
   * - remap_hold
     - A 1,500-byte frame of channel 0 quotes instrument 10, leg A of pair 0, and leg A moves to
       instrument 30 of channel 1 while the frame is open. A quote on 30 crossing the entry
       level comes after the refresh and before the frame's verdict, and one on 10 later in the
       open frame. Then 30 is quoted again.
     - PAIR_STATUS with REMAP_A and REMAP_WAIT during the move, REMAP_WAIT alone after the
       refresh and neither after the verdict, no order before the verdict, then the short entry
       on 30 at 26 cycles priced on 30's bid less the aggression
   * - host_live_tokens
     - Both lines at full rate with 16-byte messages, line A's of a template that does not qualify
       and line B's of one that does, half a frame apart, so that every cycle shows line B's live
       token or line A's waiting token. A frame of a third channel fails on line A and is
       replayed from line B's buffer beside line B's first frames. A leg's two slot commits (the
       second with a refresh) and four INST_READ are timed on an idle feed and again in the middle
       of the frames, with four pairs of line B triggering beside the reads
       (``dv/top/check_host_cycles.py``).
     - Every access answers at most 2 cycles per host cycle later than on the idle feed and
       within the book's bound, each in a stretch of waiting tokens of its own, and one register
       port latency puts every answer exactly where the model's host cycles put it. Every order
       at 26 cycles, the remapped pair trading on its instrument afterwards, the entries read
       back and every row of the three channels
   * - parity_host_store
     - PARITY_INJECT bit 2 of the order window written and read back while a four-row host frame
       of session 0 waits between its second and third rows, with four legs on the port. Two more
       legs are pushed while that frame is on the port and a good frame of session 0 follows
       them. Later the bit is written again before the first beat of a two-row frame of session
       1, which is listed with a good frame ahead of it and one behind it while six legs go out.
     - The first frame's 64 bytes, sequence number patched, then the abort word with the running
       CRC, and the second's abort word right after its start word. EVT_PARITY with flags 5 and
       the session, the bit read back as 0 after each use, HOST_FRAMES_SENT and PARITY_ERRORS,
       the sequence numbers continuous over the good frames, and every order and host frame start
       exact, orders right after an abort word's two idles and after a host frame's idle word

Risk gate unit tests
^^^^^^^^^^^^^^^^^^^^

The risk gate's unit testbench is ``dv/unit/risk``. Every result, push, position read and fail
event is compared with a transaction-level model of the gate's interface section, cycle by cycle.
Where a test builds its stimulus to land on one side of a limit, it also checks that the model's
result is on that side, so a test that misses its boundary fails.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What it shows
   * - tbt_risk_lanes_one_message
     - Two to four lanes of one message on one instrument, with lower lanes failing on pre-checks.
   * - tbt_risk_cross_message_position
     - Review R-2 (60 and 60 against a limit of 100) at gaps of 1 to 6 cycles, and a newer sell that
       gives a buy no headroom.
   * - tbt_risk_adjust_race
     - Host adjusts and orders done racing lane position reads, and a leg moved to another
       instrument.
   * - tbt_risk_queue_full
     - 0 to 6 free queue slots against two messages back to back.
   * - tbt_risk_kill, tbt_risk_heartbeat, tbt_risk_stop_bound
     - Kill switch and heartbeat lapse, and the cycles of the last push and of ``risk_ord_kill``.
   * - tbt_risk_buckets, tbt_risk_pair_buckets, tbt_risk_global_back_to_back
     - Buckets running dry while their orders wait, refills, charges on send, give-backs on abort
       and bad frames, and the global bucket with the legs just ahead still on their way.
   * - tbt_risk_random_lanes, tbt_risk_random_queue
     - Random actions, verdicts and free counts, the second with orders queued, sent and aborted.
   * - tbt_risk_reset_mid_traffic
     - Reset with actions in flight and a host access in the first cycle after it.
   * - tbt_risk_slot_commit_race
     - An order done at 0 to 11 cycles behind a slot update of its instrument.
   * - tbt_risk_slot_answer_cycle
     - A slot update shown in cycle u with no order done behind it, with one in u+1, with two in u+1
       and u+2, and with an aborted one in u+1, answered in u+4, u+5, u+6 and u+4. A lane read of
       the new row in the answer cycle shows the instrument's position. The checker's
       ``slot_done_cycle`` asserts the same answer cycle in every unit and top-level test.
   * - tbt_risk_no_credit, tbt_risk_two_lines
     - Reviews DR-21 and DR-19.
   * - tbt_risk_parity
     - Parity injected into every table, with only the touched pairs stopped until the repair.
   * - tbt_risk_parity_inject_write, tbt_risk_parity_inject_meet
     - PARITY_INJECT read back after a write of each bit and of 0, an injection taken back and one
       left in place, and writes taken one, two and three cycles after an order done, whose
       position write comes in the second.
   * - tbt_risk_replay
     - Actions with and without the replay mark, early or not, and the mark of each pushed leg.
   * - tbt_risk_squash_stages, tbt_risk_two_verdicts, tbt_risk_early
     - Bad verdicts in cycles 21 to 23, two verdicts in one cycle, and early actions beside nominal
       ones.
   * - tbt_risk_widest_sums
     - Quantities of 0 to 2^32 - 1 against headrooms from -2^32 to 2^32 - 1 on both sides, prices
       at the ends of their field, sums of 2^32 - 1, 2^33 and 3 * 2^32 - 3 behind two legs of
       2^32 - 1 in the same cycle and 1 to 5 cycles later, bad verdicts in cycles 21 and 22 for
       every set of three frames pushing in cycles 20 to 22 on the same instrument, and positions
       swung between -2^31 and 2^31 - 1.
   * - tbt_risk_widest_subsets
     - Each of the 16 pass patterns of the actions just ahead, with each of the 8 pass patterns of
       lanes 0 to 2 of the next message, on one side of one instrument. Passing actions land
       exactly on their limit and failing ones a unit past it or on a pre-check, and lane 3 lands on
       its limit, a unit past it or asks for 2^32 - 1.
   * - tbt_risk_widest_tokens
     - The global bucket (depths 0 to 65,535), a pair bucket (with none or 16 of its entries
       listed) and the queue swept through exactly empty and one left for each lane, and below
       empty, with legs pushed in cycles 21 and 22.
   * - tbt_risk_kill_at_lapse, tbt_risk_parity_beside
     - A kill written in h+W+1, the cycle the heartbeat lapses, and in the cycles either side, and
       an EVT_PARITY of the global bucket or the pair table raised beside a kill, a lapse and both.
       Every event leaves, in the order the section gives for one cycle.
   * - tbt_risk_event_drops
     - With ``evt_ready`` low, a cycle in which four lane queues and the code queue refuse seven
       events, one drop with one entry free, two with the queue full, and a push refused beside a
       pop of the full queue, each counted on ``evt_drop`` in the cycle the section gives.
   * - tbt_risk_kill_at_lapse_small, tbt_risk_parity_beside_small, tbt_risk_event_drops_small
     - The same at 4 instruments and 2 pairs, where five events can drop in one cycle.
   * - tbt_risk_event_held
     - With ``evt_ready`` low, an event that arrives in a lower queue while another is shown. The
       shown event must hold until it is taken. This test fails and is listed in the known issues.

Results
-------

The table gives the state of the top-level tests at the time of writing, from the simulator through
the test runner and from Verilator 5.052 with the same options and random initial state.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 52

   * - Test
     - Simulator
     - Verilator
     - Note
   * - one_pair
     - pass
     - pass
     - Order at 26 cycles, TIME_HIST_MIN 26
   * - lanes_load
     - pass
     - pass
     - 8 orders at 26 cycles: quiet line and full load, start lanes 0 and 4
   * - both_legs, risk_lanes, fcs_before, fcs_after, z_threshold, reset_mid, param_swap,
       verify_mode, seq_wrap, forwarding, shadow_report
     - pass
     - pass
     -
   * - rollback
     - pass
     - pass
     - The feed driver now writes idle only while it waits, which Verilator needs when a frame
       starts in the word after the previous frame's end
   * - standby_replay
     - pass
     - pass
     - Passes since the arbiter keeps a channel's gap status low while it waits for its re-sort
   * - throughput
     - pass
     - pass
     - 1,000 datagrams a line (60,000 messages), 20 copies with a bad FCS (9 on A, 11 on B), no
       message lost, duplicated or reordered, no buffer overflow. 190,248 cycles of traffic, about
       40 s a run in either simulator
   * - silence, gap_early, gap_pages, event_queue, reset_points
     - pass
     - pass
     - A few seconds a run
   * - error_counts, risk_limits, risk_tokens, risk_verify_dr4, risk_pair_commands,
       risk_swap_traffic, risk_dr21, risk_parity_order, risk_parity_lane, risk_remap
     - pass
     - pass
     -
   * - risk_kill, risk_heartbeat, risk_kill_sweep, risk_heartbeat_sweep
     - pass
     - not built
     - The last new /S/ word came in exactly w+3 after a kill and h+W+4 after a lapse, in one
       placing each, and the order due a cycle later was dropped. The Verilator build with the
       risk window monitor did not finish within the test runner's 20 minutes
   * - risk_kill_at_lapse, risk_parity_at_lapse, risk_parity_at_kill
     - pass
     - pass
     - Every event of the 12 placings leaves in the model's order, EVT_PARITY ahead of the lapse
       in h+W+2 and of the kill in w+1, and ``risk_time_stat.parity`` pulses in exactly the 11
       predicted g+3 cycles
   * - risk_parity_book, risk_parity_risk
     - pass
     - pass
     - The model first missed the EVT_PARITY of each token on a faulty entry and of each read of a
       poisoned mirror row, which the book and risk sections specify
   * - live_winner, live_same_cycle, live_cross_pair, live_two_verdicts, live_versions,
       live_replay, live_verify_mixed, live_channel_mismatch, live_wait_queue, live_full_load
     - pass
     - pass
     - Every order of a live frame on an idle port at 26 cycles, the first order of each of the 24
       triggers of the full-load case among them
   * - live_buffer_full
     - fail (known)
     - fail (known)
     - LINE_OVERFLOW_A reads 2 where the model expects 3, because the model does not follow the
       buffer context's room cycle by cycle (see the known issues)
   * - review_dr17 to review_dr21, review_s12, review_a12, review_a12_a13, review_a14, review_s14,
       review_s15
     - pass
     - pass
     - DR-17 16 of 16 orders at 26 cycles, DR-18 the late token at 27 cycles as the extractor
       section gives it
   * - load_skew_1 to load_skew_4
     - pass
     - pass
     - 93 of 93 orders at 26 cycles, with skews of 44 to 115 cycles
   * - inhibit_gap, inhibit_crossed, inhibit_band, risk_fail_price, queue_full, abort_no_header,
       wait_start, book_route_copy, live_same_start, remap_refresh
     - pass
     - not run
     - The gap held back the decisions that sampled its first and last shown cycles, and not those
       that sampled the cycle before it or the cycle after it. The slot commit of remap_refresh
       answered 19 cycles after its scripted cycle. The Verilator build of the top did not finish
       for these cases, so they have no result from ``make test SIM=verilator`` (see the known
       issues)
   * - risk_slot_copy, standing_full, remap_hold
     - pass
     - not run
     - 20 of 20 standing orders at 26 cycles, four of them kept by pair. The Verilator build of the
       top was not run for these cases
   * - inhibit_band_sizes
     - pass
     - not run
     - The sizes read back as loaded, since the size tokens carry their quote's prices
   * - host_live_tokens
     - pass
     - not run
     - The reads and the commit without a refresh answered 1 or 2 cycles later than on the idle
       feed and the commit with a refresh 4 cycles later, each exactly where the model's host
       cycles put it. The traffic repeats every two cycles, so only the register port latency's
       parity is fixed by the fit
   * - parity_host_store
     - pass
     - pass
     - The abort words held the running CRC as the model gives it, and every host frame listed
       behind orders started in the cycle the port freed. The Verilator result is from the
       coverage build, which counted ``parity_order_host_store`` twice
   * - risk_pending_timeout, risk_parity_size, risk_adjust_race, risk_dr21_channels,
       blank_overrun
     - pass
     - pass
     - Each timeout's deadline exact (the forced one within its 13 cycles) and its visit 0 to 63
       cycles later. 27 adjusts landing from 16 cycles before to 32 cycles after a start word. Six
       blanked overruns, with one and two beats blanked
   * - wait_book_read_serial
     - pass
     - not run
     - SLVERR at a+258, the kill offered two cycles after that response and on the gate's port in
       o+1. The first trigger's order would start at o+440
   * - wait_book_read_offered, wait_book_clear, wait_inst_read, wait_pair_command
     - pass
     - not run
     - SLVERR at a+258, the HEARTBEAT responses in the four cycles after it, the kill on the
       gate's port in o+251 and no order from o on
   * - wait_pair_read
     - pass
     - not run
     - SLVERR at a+258, each HEARTBEAT response at its handshake +3, the kill on the gate's port
       in o+1
   * - wait_slot_commit
     - pass
     - not run
     - OKAY at a+211, C = s+199, D = C+9, response D+2, refresh record D+136, the kill on the
       gate's port in o+204. The first trigger would start at o+276

Deliberate test bugs of the lane
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Two faults were applied to a copy of the tree, never to the product, to show that the lane's unit
tests ``tbt_pair_lane_gap`` and ``tbt_pair_lane_remap_hold`` catch them. They are deliberate test
bugs but not rows of the mutant table, so no make target runs them again.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Fault
     - Test
     - Result
   * - The decision ignores the channel status register (the two ``chan_blocked_s12`` terms
       removed from the inhibit)
     - tbt_pair_lane_gap
     - Fails in both simulators. In the simulator the testbench reports the pairs that act inside
       a one-cycle gap and the checker's ``gap_holds_decision`` fails, and Verilator stops at that
       assertion.
   * - The pair is not held after a remap for the collected frames (the wait term removed from
       the lookup of the next decision's row)
     - tbt_pair_lane_remap_hold
     - Fails in the simulator, where the crossing of Z acts while X and Y are open and no action
       comes from the crossing after the hold, because the pair is still in flight. Verilator was
       not run on it.

Deliberate test bugs of the inhibit causes
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every cause that the specification says inhibits, stops or holds only the pairs it touches has a
top-level case that fails when the cause is taken out. ``dv/mutants/inhibit.tsv`` holds one
deliberate test bug per cause, each a one-line change in the style of the mutant table, and
``make inhibit-bugs`` applies each to a copy of the tree (never to the product) and runs its case
there. A row passes only when its case fails. The target runs outside CI, because each row runs a
whole top-level case. Its last run, on the RTL of the tree with these rows, in the simulator:

.. list-table::
   :header-rows: 1
   :widths: 8 46 26 20

   * - Row
     - Cause taken out
     - Case
     - Result
   * - I1
     - A channel's gap no longer blocks its pairs' decisions in the lane
     - ``top_inhibit_gap``
     - fails (caught)
   * - I2
     - A stale channel no longer blocks its pairs' decisions in the lane
     - ``top_silence``
     - fails (caught)
   * - I3
     - A crossed book no longer sets the message's inhibit bit
     - ``top_inhibit_crossed``
     - fails (caught)
   * - I4
     - A quote outside the band is merged and decided on
     - ``top_inhibit_band``
     - fails (caught)
   * - I5
     - A book row's parity fault no longer sets the message's inhibit bit
     - ``top_risk_parity_book``
     - fails (caught)
   * - I6
     - A fault in one copy of an instrument entry's route part no longer sets the inhibit bit
     - ``top_book_route_copy``
     - fails (caught)
   * - I7
     - A lane table's parity fault no longer inhibits the decision
     - ``top_risk_parity_lane``
     - fails (caught)
   * - I8
     - A bad slot row of the risk gate no longer stops the pairs
     - ``top_risk_parity_risk``
     - fails (caught)
   * - I9
     - A pending timeout no longer halts its pair
     - ``top_risk_pending_timeout``
     - fails (caught)
   * - I10
     - A slot row of the risk gate with one bad copy no longer stops the pairs it names
     - ``top_risk_slot_copy``
     - fails (caught)
   * - I11
     - A standing order that finds the table full is no longer kept by its pair
     - ``top_standing_full``
     - fails (caught)
   * - I12
     - A pair whose leg was moved is no longer held until the collected frames close
     - ``top_remap_hold``
     - fails (caught)
   * - I13
     - The size path no longer drops the sizes of a quote outside the band
     - ``top_inhibit_band_sizes``
     - fails (caught)

I10 to I12 fail on the behavior itself, not only on a status bit. Under I10, pairs 0 and 5
trade on the quote that should fail with the inhibit bit, so FAIL_COUNT reads 2 instead of 4.
Under I11, the checker's ``standing_recorded`` fires, pairs 16 and 17 are not halted and
UNVERIFIED_SENDS reads 3 instead of 5. Under I12, the channel 1 quote in the hold trades 154
cycles before the expected order, and the post-check reports its start and its unverified flag.
Under I13 the size registers read the dropped quote's sizes.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``dv/formal``, each over the smallest composition of
units that gives its property a meaning, at the proof sizes of the interface specification (4
instruments, 2 pairs, 2 sessions, 2 replay frames). Yosys reads the RTL through ``read_slang`` with
the flop models of the RAM wrappers. A harness module instantiates the units, drives every input
the composition does not own from free values, and holds those values to the specification's input
rules with ``assume`` statements. Because the proofs take only immediate assertions, each property
is written as small monitors (counters, shadow registers, a reference CRC) and one assertion on
their state. The same property is written as concurrent SVA in the unit's bound checker, so the
simulator checks it in every unit and top-level test.

``dv/formal/run.py`` runs every ``.sby`` file in parallel (``FORMAL_JOBS``, one a core by default) and passes
a proof only when sby exits with a pass. A failed, undecided or timed-out proof
(``FORMAL_TIMEOUT``, 900 s each), or one that does not build, fails the target, which ends with the
usual ``N passed, N failed`` line. ``make formal FORMAL=order_frame`` runs the proofs whose name
matches.

Every proof in the table below is unbounded (sby ``mode prove``), so it holds for every reachable
state, not only up to a depth. The delivery proofs of the line arbiter are bounded, and their depths
are given under Delivery proof. Seven close by k-induction, whose length is given, and two by
property-directed reachability (``abc pdr``, over one output that is the OR of every assertion). Where the units' own state does not make the property
inductive, the harness asserts the needed invariants as well, and they are proved with it. Cut
points (Yosys ``cutpoint``) replace a signal by a free value in every cycle. That only widens what
the proof covers, so a proof with cut points also holds for the real design.

.. list-table::
   :header-rows: 1
   :widths: 16 30 20 12 22

   * - Proof
     - Property
     - Composition
     - Induction
     - Run time (engine)
   * - ``order_frame``
     - Every frame started on ``ord_txd`` ends with /T/ (after its FCS, or in an abort word)
       no later than word 16
     - ``tbt_order_tx``
     - 4 steps
     - 25 s (smtbmc, yices)
   * - ``risk_order_stop``
     - No order starts from w+2 and no order's /S/ word is on ``ord_txd`` from w+4, where w is the
       cycle the risk window takes a write that sets the kill switch. For a heartbeat lapse the
       same bounds hold from h+W+3 and h+W+5.
     - ``tbt_risk`` and ``tbt_order_tx``
     - 6 steps
     - 34 s (smtbmc, yices)
   * - ``risk_order_pass``
     - Every pushed leg has a passing result of its lane, a pair never sends more orders than the
       gate passed legs of it, and a pair never has more than one action's legs (two) listed in
       ``ord_all_queue`` and on ``risk_ord_push`` together
     - ``tbt_risk`` and ``tbt_order_tx``
     - PDR, unbounded
     - 86 s (abc pdr, one output)
   * - ``lane_one_pending``
     - A lane shows no action of a pair in the three cycles after an action of that pair unless a
       bad verdict has met the first action's mask since it was shown, and none in the cycle after
       one in which ``ord_all_queue`` listed the pair
     - ``tbt_pair_lane`` at one row, and at two rows in ``lane_one_pending_rows``
     - PDR, unbounded
     - 22 s and 33 s (abc pdr, one output)
   * - ``book_rollback``
     - After a bad verdict on a frame in cycle V, no book row is flagged from V+1, every row's
       committed copy is as before the frame, and every checked read from V+2 on merges into
       exactly that state (view and committed copy)
     - ``tbt_book_array`` (the price and the size rows)
     - 5 steps
     - 51 s (smtbmc, yices)
   * - ``risk_rollback``
     - While a bad frame is open and up to its rollback, no write reaches the risk gate's position
       table, slot table or lane mirrors, and no bucket level falls other than to its depth
     - ``tbt_risk_host`` (tables and buckets of the risk gate)
     - 3 steps
     - 1 s (smtbmc, yices)
   * - ``lane_rollback``
     - After a bad verdict on a frame in cycle V, every pair of a lane has from V+1 the versions
       it would have had if the frame had written nothing, and every leg mirror entry reads as it
       would have (view, committed copy, flag and open writer). The other frames, the host and
       the order builder go on meanwhile.
     - ``tbt_pair_lane_mirror`` and ``tbt_pair_lane_fsm`` with the mirror RAM (2 pairs in one
       lane)
     - 2 steps
     - 57 s (smtbmc, bitwuzla)
   * - ``order_rollback``
     - Two cycles after a bad verdict on a frame (V+2) the order queue is empty again, and
       ``snd_nxt`` of every session is as before the frame unless an order's FCS had already left
     - ``tbt_order_tx``
     - 5 steps
     - 43 s (smtbmc, bitwuzla)
   * - ``order_fcs``
     - Every order frame on ``ord_txd`` without an /E/ ends with the four bytes before its /T/
       equal to the FCS of its data bytes
     - ``tbt_order_tx``
     - 4 steps
     - 55 s (smtbmc, bitwuzla)

The run times are those of the formal step of ``.ci/run`` on the tree before the events dropped
in one cycle were counted, on eight cores with nothing else running, where all 22 runs passed, the
longest (``line_arb_gap``) in 194 s. On this tree all 22 passed again in ``.ci/run``, the longest
(``line_arb_gap``) in 296 s. The cover
runs took 1 s (``book_rollback_cover``), 53 s (``lane_one_pending_cover``, smtbmc with boolector),
8 s (``lane_rollback_cover``), 27 s (``order_rollback_cover``), 104 s (``order_fcs_cover``) and
1 s (``risk_rollback_cover``). Much of each run is the elaboration through ``read_slang``. Each run
takes one core, so the step runs one proof a core and needs about 20 minutes of one core in all
(about 30 on this tree).
``risk_order_pass`` has one output for all its assertions (ABC's ``orpos`` ahead of ``pdr``), which
makes its search take the same path on every run. With one output per assertion, ``pdr`` gives each
output a time limit and retries it in a later pass, so its run time followed the machine's load, and
one run of the whole target in CI timed out at 900 s. ``lane_rollback``, ``order_rollback`` and
``order_fcs`` need bitwuzla. With yices the induction step of ``lane_rollback`` took more than 7
minutes, that of ``order_rollback`` at 3 steps was still undecided after 15 minutes and that of
``order_fcs`` after 5 minutes, and ``abc pdr`` did not close ``lane_rollback`` in 10 minutes.

The same properties in simulation are these bound checker assertions:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Assertions
   * - ``tbt_order_tx_chk``
     - ``frame_fcs_or_abort``, ``frame_word_shape`` and ``order_frame_bound`` (a CRC monitor on
       ``ord_txd``, for host frames too), ``kill_no_order_word``, ``bad_verdict_rolled_back`` and
       ``abort_keeps_snd_nxt``
   * - ``tbt_risk_chk``
     - ``kill_stop_bound``, ``lapse_stop_bound``, ``one_pending_pair``, and the existing
       ``push_with_pass`` and ``no_push_when_killed``. Its ``tbt_risk_rollback_chk``, bound to
       ``tbt_risk_host``, adds ``rollback_global_no_charge``, ``rollback_pair_no_charge``,
       ``rollback_stage_stays_idle`` and ``rollback_no_table_write``.
   * - ``tbt_book_chk``
     - ``verdict_clears_flags`` and ``good_swaps_pointer``, and its ``tbt_book_rollback_chk``,
       bound to ``tbt_book_array``, adds ``rollback_open_write_keeps_committed`` and
       ``rollback_bad_keeps_pointer``. These are the two rules the book proof rests on. The
       committed copy as a read sees it is compared in the proof only.
   * - ``tbt_pair_lane_chk``
     - Its ``tbt_pair_lane_rollback_chk``, bound to ``tbt_pair_lane``, asserts the rules the lane
       proof rests on: ``rollback_open_write_keeps_committed`` (an open write keeps its leg's
       committed slot and both slots of the other leg as its read saw them),
       ``rollback_bad_keeps_pointer`` (a bad verdict on a leg's open writer clears the flag and
       keeps the pointer), ``rollback_drops_bad_versions`` and ``rollback_keeps_clean_versions``
       (a bad verdict drops every version that holds a bad id, and without a good verdict the
       older versions keep their place and mask). The state before the frame is compared in the
       proof only.

Harnesses and assumptions
^^^^^^^^^^^^^^^^^^^^^^^^^

``tbt_order_tx_fv`` holds the order builder alone. Reset is asserted in the first cycle only. The
pushes never exceed ``ord_risk_free``, none comes while ``risk_ord_kill`` is high, and each names a
session and an instrument that exist. The good and bad verdict masks share no bit, and a host
request holds until it is answered. Host frames are held off (``s_axis_host_tvalid`` low), so the
proofs cover order frames only. The long host frames (up to 4,096 bytes) are left to the bound
checker's ``frame_ends`` and ``frame_fcs_or_abort`` assertions in simulation. The read data of the
host frame store and of the body RAM are cut points, so the body words are free values, parity
errors included. The harness proves with the property that no host frame is listed, that the
builder's context is an order of 15 data words, that the start word waits in the MAC's input
register only at word 1 of a live frame, and that the MAC holds a frame only while the builder sends one.

For ``order_fcs`` the FCS is checked against the transmit MAC's running CRC, one port word at a
time, and the harness keeps no CRC of its own. At the /S/ the MAC's CRC must hold the initial
value. After each data word it must equal the CRC before the word advanced over the word's data
bytes on ``ord_txd``, and the four bytes before the /T/ must equal the inverted CRC after the last
data byte. The steps chain from the /S/ to the /T/, so together they state that the FCS is the CRC
of every data byte on the port. Which bytes of a word are data shows only in the next word, where a
/T/ in lanes 0 to 3 means that the word ended with FCS bytes, so each step is checked one word
late. A step is formed as the transmit MAC forms it, from the CRC before the word run over zero
bytes (the state's share) and the word's bytes run from a zero CRC (the data's share). The two are
XORed, which equals the byte-serial CRC because the CRC is linear, and that identity is taken as
given. The harness forms the state's share from the MAC's CRC register in the cycle the MAC takes
the word, for every byte count, and holds it until the step is checked. With a CRC register of the
monitor's own, the induction had to show two copies of the CRC network equal, and it was still
undecided after 5 minutes with yices and with bitwuzla. Frames with an /E/ are exempt, because the
receiver drops them. The session header banks are a cut point, so an order needs no header commit
from the host before it, which keeps the cover run short. The harness proves with the property that the builder gives every data word
its data's share, that the MAC holds the inverted CRC as the FCS from the last data word to the
tail word, and the invariants of ``order_frame``. The cover proof ``order_fcs_cover`` reaches the
/T/ of an order frame without an /E/.
The identity has a harness of its own, ``order_crc_word``, which does not close yet (see
Properties without a proof yet).

``tbt_risk_order_fv`` holds the risk gate and the order builder, connected as in ``tbt_top``.
The risk gate is built for 2 pairs with its pair-count parameter. The lanes' actions are free
values for the lane's own pairs (pair ``p`` on lane ``p mod 4``, so lanes 2 and 3 stay idle at 2
pairs), with instruments and sessions that exist. At most one slot update is
outstanding, a host request holds until it is answered, and host frames are held off. For the stop
bounds the gate's pushes and results are cut points, because the queue drops every push while
``risk_ord_kill`` is high and the rest of the gate does not bear on the bound. The kill and
heartbeat monitors follow the CONTROL, HEARTBEAT and HEARTBEAT_WINDOW writes that the window takes,
and the harness proves that the kill switch, the heartbeat enable, window and count and the lapse
follow them.

For the pass and pending checks the gate's limit checks (the set results ``ahead_ok`` and their
reasons ``ahead_reason``, one per subset of the actions ahead) are cut points, so the gate may pass or fail any action, and only the lanes' rule keeps a
pair to one action. The harness assumes exactly the rule that ``lane_one_pending`` proves for a
lane, exception included. A counter per pair adds the legs
pushed and takes off the legs whose FCS left (``ord_risk_done`` with ``aborted`` clear), and it
must stay at or above the pair's listed entries. The harness proves with it that the gate's
pipeline holds only actions it has seen and that no bad verdict has removed since, so the gate
drops a removed action before it can reach the queue, that at most one listed entry is started, that the order
on the wire and every ``ord_risk_done`` are listed as started, and the builder invariants of
``order_frame``.

``tbt_book_array_fv`` holds one book row array, the unit that keeps both the price and the size
rows. Its inputs are driven as the book drives them: a token read takes the RAM read of the same
row, and its take and check come in the next cycle, a take only with a check, an open take never
with a bad verdict on its epoch, and never with a good one. Row data, masks and epochs are free.
The harness opens a window at a cycle the solver picks in which the array is idle, no row is
flagged and no host clear is on its way, and records every row's committed copy as a read would
see it (zero for an invalid row or one with a parity fault, and the write still on its way to the
RAM included). Up to the first bad verdict on the frame (V) every take is an open write of the
frame, no good verdict for it comes, and the host neither reads, clears nor injects a parity
fault. From V+1 nothing is taken and reads go on. The harness proves with the property that in the
window a flagged row belongs to the frame and that every write in flight (cycle 2 and both
forwarding registers) carries the recorded committed copy of its row. The cover proof
``book_rollback_cover`` reaches a checked read after the rollback of a row the frame wrote, so the
assertions are not met vacuously.

``tbt_risk_host_fv`` holds the risk gate's host section with its position tables, lane mirrors and
buckets, which is all the state of the gate that outlives an order. The harness opens a window at
a cycle the solver picks with the position update stage and the host window idle. In the window
every ``ord_risk_done`` has ``aborted`` set, which is how the order builder ends every order of a
bad frame whose FCS had not left, and the host and the book's slot copies are quiet. The
section is built for 2 pairs with its pair-count parameter. The rest of
what a check sees after the frame is ``ord_all_queue``, which is the order builder's part of the
property (see below). The pushes of the last two cycles that the gate's sums hold are not covered.
The cover proof ``risk_rollback_cover`` reaches an aborted done in the window with tokens in the
global bucket.

``tbt_pair_lane_fv`` holds one pair lane (lane 1). ``lane_one_pending`` builds it with one row,
which is what every lane has at the proof sizes, and ``lane_one_pending_rows`` with two, so that
pairs 1 and 5 share the lane's state machines. The lane number only names the pairs. Reset is
asserted in the first cycle only. The good and bad verdict masks share no bit, and a host request
holds until it is answered. Every other input is free in every cycle, which covers the book's
messages, limits and remaps with any id of the pool (the epoch field can only name one of the four),
the channel status, the risk results, the positions, ``ord_all_queue`` and the halt input. The risk
results need no rule, because the lane takes one only in cycle 23 of its own action, and the
decision of that cycle has already read the action in flight. The read data of the lane's three
RAMs, the exact compares and the reported z, the pre-check results with their headroom, the cooldown
compare taken a cycle ahead of the decision (``ahead_s11``) and the deadline compare of the timeout
scan (``scan_expired``) are cut points. The decision therefore meets any z, any parameter, mirror
and limit word, and any cooldown and timeout, and the cycle count and the deadlines drop out of the
proof. The rest of the lane is the RTL, including the context pipeline, the mirror flags, the remap
marks, the host window and the versions.

The monitor keeps the lane's actions of the last three cycles with their pair and mask. Like the
lane, it drops an action when a bad verdict meets its mask and clears good ids as they come. The
proof asserts that every action names a pair of the lane, that no kept action of the last three
cycles has its pair, and that ``ord_all_queue`` did not list the pair in the cycle before, which is
the decision's cycle 20. The window is three cycles because the decision in the cycle of the risk
result still reads the action in flight, and the composition needs all three. A passed action shown
in cycle a is pushed in a+2 and listed from a+3, so a second action shown in a+3 has passed the
queue check of a+2. With a window of two cycles assumed for the lanes, ``risk_order_pass`` fails on
that trace (three legs of pair 1 listed and pushed), and with a window of four the lane proof fails.
Without the exception the lane proof fails too. In simulation the same rule is
``one_action_per_pair`` and ``no_action_while_queued`` of ``tbt_pair_lane_chk``. The cover run
``lane_one_pending_cover`` (depth 21) reaches an action, a second action of its pair one, two and
three cycles after a first one that a bad verdict removed, and a decision that would act but for
``ord_all_queue``, so the assertions are not met vacuously.

``tbt_pair_lane_rollback_fv`` holds a lane's leg mirror (``tbt_pair_lane_mirror`` with its merge
and the mirror RAM) and its trigger state machines (``tbt_pair_lane_fsm`` with the decision). The
lane is built with two rows, so both pairs of the proof size sit in it. The harness takes a message
into cycle 9 as ``tbt_pair_lane`` does, with the row's pointers and flags after the cycle's verdict
and the row-written flags, and the instrument is one of 4. Everything the lane computes between the
merge and the decision is left out: the decision's context (``ctx_s12``, its mask included), the
compares and report of z, the pre-checks, the remap mark, the channel status and the cooldown and
timeout values are free inputs, so any decision may be taken. Risk results, host commands and halts are free as
well, and the good and bad masks share no bit.

The harness opens a window at a cycle the solver picks with no message in cycle 9 and no mirror
flag or version naming the frame's id (F), and closes it at the first bad verdict on F (V). It
records every pair's versions and every mirror leg's view, committed copy, flag and open writer as
a read would see them. To that record it applies every write of the window except F's, by the
rules of the pair lane section: each message's write unless the message is open in F, each
decision unless its mask holds F, the verdicts on other ids, and the risk results, host commands,
halts and timeout scan, which reach every version from its own value. A decision that read a
version of F holds F in its mask, so it goes with F, as the specification says. The verdict, the
decision's version rule and the mirror rules are written out in the harness apart from the RTL's,
and only the operations on one version (``apply_update`` and ``scan_versions`` of the lane's
package) are shared. A refresh record of F still writes the committed top it carries into its
leg's committed slot, which the rollback keeps by design, so the record takes that part of it. In
the window F gets no good verdict, F's messages go to no leg that another frame holds open, and
the host sends no MIRROR_RESET. PARITY_INJECT of the mirror stays free, because it only marks the
message's own write.

In V+1 the harness checks that every pair's versions equal the record (count, masks and values,
deadlines included) and that every leg reads as the record (view, committed copy, flag and, while
the flag is set, writer). It proves with the property that the versions are well formed (at most
two speculative ones, none with an empty mask, the two never equal), that in the window the
record's versions are the pair's oldest and every newer one holds F, that only the legs F holds
open differ from the record and those only in their view, and that the word a merge starts from is
the row as it stands. The cover proof ``lane_rollback_cover`` reaches V+1 after F added a version,
after F held a mirror leg open, after a host command or halt reached a pair with a version of F,
after a decision and a mirror write of another frame in the window, and after a refresh record of
F.

For ``order_rollback`` the order builder's harness opens a window at a cycle the solver picks in
which the queue is empty, and records ``snd_nxt`` of both sessions. The frame's id is free and
taken at the open. Up to the first bad verdict on the frame (V) every push depends on the frame
and no good verdict for it comes. From V+1 nothing is pushed, and the host window is idle from the
open to V+2. Only lanes 0 and 1 push, which are the lanes that act at 2 pairs. The session header
banks are a cut point too, so an order may find its header missing or with a parity fault. An
order whose FCS has left (``ord_risk_done`` with ``aborted`` clear) commits ``snd_nxt`` and
stands, so the property allows a changed ``snd_nxt`` after one. The harness proves with it that
in the window only the frame's orders are listed or sent, that at most one listed entry is started
and it is the order the builder sends or the one ``ord_risk_done`` shows, and the builder and MAC
invariants of ``order_frame``. The cover proof ``order_rollback_cover`` reaches the check at V+2
after a bad verdict that met a started order of the frame on its way with its other leg listed.

The last /S/ word of a new order is in w+3 (h+W+4 for a lapse), as the risk gate's section of the
specification gives it. An order starts at the latest in w+1, because ``risk_ord_kill`` is high
from w+2 and the queue offers nothing while it is high, and its start word enters the transmit
MAC's input register at the start and is on ``ord_txd`` two cycles after it. The proof checks
both the start bound and the /S/ bound. In simulation ``kill_stop_bound`` (w to
``risk_ord_kill`` in w+2) and ``kill_no_order_word`` (no new /S/ two cycles or more after
``risk_ord_kill``) give the same bound together.

Properties without a proof yet
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These properties of the requirements have no proof in ``make formal`` yet, and none is counted as a
pass. The proofs that have a harness but do not close are kept in ``dv/formal/open``, outside the
target, and ``python3 dv/formal/run.py --open`` runs them with the same rules.

* Delivery once and in order across both lines and replay is proved only up to a depth (see
  Delivery proof). Frames of any length are covered to 13 cycles, expiring gap windows to 17
  cycles, and host writes of CHAN_EXPECTED in any cycle with the wrap of the sequence number to 15
  cycles, the last two on one channel with one-word frames. A gap window that runs out while the
  host writes is not covered, and no induction proof exists.
* State after a bad frame equal to the state before it is proved for the book rows
  (``book_rollback``), the risk gate's tables and buckets (``risk_rollback``), the lanes'
  mirrors and pair versions (``lane_rollback``) and the order builder's queue and ``snd_nxt``
  (``order_rollback``). For the lanes, MIRROR_RESET inside the window is outside the proof,
  because a MIRROR_RESET that meets a message of its row in the message's cycle 8 or 9 is lost to
  the message's write (see Known issues).
* The CRC step of one frame word (``order_crc_word``), which ``order_fcs`` needs to give a good
  FCS. Its harness ``tbt_order_crc_fv`` feeds the builder's word with its data share straight into
  a transmit MAC, cuts the word and the MAC's CRC register to free values, and asserts that the
  MAC's next CRC for a data word of 1 to 8 bytes equals a bit-serial CRC-32 written in the harness
  (reflected, polynomial 0xEDB88320). For every byte count it also asserts that the serial CRC is
  the XOR of the state's share and the data's share. The identity holds because the CRC is linear
  over GF(2), but the SAT-based solvers find such XOR networks hard. ``python3 dv/formal/run.py
  --open`` stopped it undecided after 5 minutes with yices, and ABC's ``iprove`` on the same model
  did not finish in 4 minutes. The builder selects the data share by byte count before the MAC
  adds the state's share, so the per-count XORs that the step assertions name are not nodes of
  the RTL and do not guide the prover. Until this closes, the FCS is proved at the port given the
  identity, and its value is checked in simulation by ``frame_fcs_or_abort``.
* One pending action a pair is proved in two halves that compose. ``lane_one_pending`` proves the
  lanes' rule on ``tbt_pair_lane``, and ``risk_order_pass`` proves the gate and the order builder
  under exactly that rule. The halves are joined by hand, not in one proof over ``tbt_top``, and
  the other assumptions ``risk_order_pass`` makes of the lanes' actions have no proof. These are
  that an action's pair is below the pair count, so that lanes 2 and 3 stay idle at 2 pairs, and
  that its legs name instruments and sessions that exist. Both come from the book and the host's
  tables.

Delivery proof
^^^^^^^^^^^^^^

``line_arb_delivery`` checks that the line arbiter delivers every good frame of a channel once and
in sequence order, whichever line it came from and whether it left live or from a replay buffer.
The harness ``tbt_line_arb_fv`` holds ``tbt_line_arb`` with its two ``tbt_replay_buf`` instances,
as ``tbt_top`` does, at 4 channels (the channel field keeps its width), 2 descriptor slots and
512 bytes a line. That is the smallest buffer the arbiter takes, because a single 256-byte page
leaves the page index with no bits. ``line_arb_gap`` and ``line_arb_host`` run the same harness
with parameters that add expiring gap windows, host writes of CHAN_EXPECTED and the wrap of the
sequence numbers, and keep the depth in reach by narrowing the traffic. Unlike the proofs above,
all three are bounded.

The two receive MACs are free inputs under their rules from the interface specification. Reset is
asserted in the first cycle only. Each line sends one frame at a time, its words back to back from
``sof`` to ``eof``, with ``mac_arb_frame_start`` on the ``sof`` word and at least two idle words
before the next frame. The sequence field lands at most once, on a word of the frame. The verdict
comes once, at most one word before ``eof``, is good only once the sequence field has landed, and
comes before the next frame starts. It may come with the ``sof`` word, or one cycle before a
``sof`` word that is also the ``eof`` word, as for a frame cut short. Every frame starts in lane 2
(offset -2) and carries a tag in lane 7 of every word, and its sequence number is a fixed base plus
the tag. The monitor reads the tag back from the merged stream, so it knows the full 32-bit number
of every frame it sees. A bad frame may carry any tag. ``evt_ready`` is high.

The monitor follows each context of ``arb_ext_beat_c3``. A frame starts with a taken ``sof`` part,
takes its tag from lane 7 of that part, and is delivered once its ``eof`` part has been taken and
its id has been broadcast good, or at once for a replay known good. Bad, withdrawn and cut-off
frames are never delivered. The monitor keeps its own 32-bit expected number per channel, starting
at 0. It moves that number when the arbiter does, which is when a frame closes. A frame closes in
the cycle its id is broadcast good, or in the cycle after its last part is taken for a replay known
good. A live
frame's verdict can come one word before its last part, so the close and the delivery are not
always in one cycle, and a host write between them changes the outcome. At every close the monitor
asserts that the frame's number is the channel's expected number and then advances it by one. It
also asserts that no two contexts deliver, or close, one channel in a cycle. This rules out a
duplicate, a reorder or a lost number within the depth.

In ``line_arb_delivery`` the host is idle, so the gap windows keep their reset value of 0x700
cycles and run out far beyond the depth. That run does not follow gaps, so an early gap on a full
buffer within its depth would fail it.

In ``line_arb_host`` the host writes CHAN_EXPECTED of channel 0 in any cycle, each request held
until it is answered, with one of the eight numbers the frames can carry. The base is 0xFFFFFFFC,
so tags 0 to 7 are the numbers 0xFFFFFFFC to 3. The numbers 0xFFFFFFFC to 0xFFFFFFFF are behind
the reset value 0 until a write moves the expected number below the wrap. A write takes effect at the end of
the cycle of its answer and wins over a close in that cycle, as the specification gives it. A frame
that was already in flight at the write still closes with its own number, and in that case the
expected number only moves if it still equals that number. The bound checker does not compare the
first delivery after a write. The proof is stricter: the monitor records the expected number at
each write since the last close, and the next close must carry one of those numbers or the new
expected number. A frame in flight can carry nothing else, because it went in flight with the
expected number of its time.

In ``line_arb_gap`` the gap window that the registers give the gap logic is a cut point, so a
window can run out in any cycle while it runs, which covers every value the host can write. The
monitor follows the EVT_GAP record, which names the expected number before the gap and the new one,
in the cycle the arbiter raises it at its event source and moves its own number. The event reaches
the port some cycles later, behind the frame-bad events of both lines, and by then the frame the gap
moved to may already have closed. At each raised record the monitor asserts that the old number is
its own expected number, that the new number is ahead of it (0 < d < 2^31) and that a line has
shown a good verdict for a frame of that number, and it then takes the new number. Every EVT_GAP
that leaves the port must equal one of the last two records raised. An expired gap that finds no
frame raises no event and changes nothing. The monitor does not check that the new number is the
held frame with the smallest d. The unit tests check that. ``line_arb_host`` follows the gaps in the
same way for early gaps on a full buffer.

.. list-table::
   :header-rows: 1
   :widths: 18 30 24 10 18

   * - Proof
     - Property or cover
     - Traffic
     - Depth
     - Run time (engine)
   * - ``line_arb_delivery``
     - Every frame that closes good carries its channel's next expected number, and one channel
       delivers and closes one frame a cycle at most
     - Channels 0 and 1, frames of any length, ``ext_arb_ready`` free, tags 0 to 3 from 0, host
       idle, gap windows at their reset value
     - 13 steps (BMC)
     - 125 s (smtbmc, bitwuzla)
   * - ``line_arb_delivery_cover``
     - A replay, a live frame of line B and two frames of one channel are delivered
     - as above
     - 10 steps (cover)
     - 12 s (smtbmc, bitwuzla)
   * - ``line_arb_gap``
     - As ``line_arb_delivery``, and every EVT_GAP starts from the expected number and moves it
       ahead to a number that arrived good
     - Channel 0, one-word frames, ``ext_arb_ready`` high, tags 0 to 7 from 0, host idle, gap
       window a cut point
     - 17 steps (BMC)
     - 194 s (smtbmc, bitwuzla, ``--nopresat``)
   * - ``line_arb_gap_cover``
     - A delivery after a gap resolves, a winner whose verdict is bad, the replay of its standby
       and the channel's next frame, and the last step
     - as above
     - 17 steps (cover)
     - 43 s (smtbmc, bitwuzla)
   * - ``line_arb_host``
     - As ``line_arb_gap``, with the host's numbers accepted as described above
     - Channel 0, one-word frames, ``ext_arb_ready`` high, tags 0 to 7 from 0xFFFFFFFC, host
       writes of CHAN_EXPECTED in any cycle, gap windows at their reset value
     - 15 steps (BMC)
     - 182 s (smtbmc, bitwuzla, ``--nopresat``)
   * - ``line_arb_host_cover``
     - A delivery of 0 right after one of 0xFFFFFFFF, a host write that changes the expected
       number followed by a close of the written number, a frame in flight that closes with its
       own number after such a write, and the last step
     - as above
     - 15 steps (cover)
     - 27 s (smtbmc, bitwuzla)

The times are those of the formal step of ``.ci/run`` on this tree (see Formal proofs), where each
run had a core of its own. Run one after another on a shared machine with ``make formal
FORMAL='^line_arb_' FORMAL_JOBS=1``, all six passed in 729 s. The scripts map the
memories to flops (``memory_map``) after ``prep``, because the solver's arrays for the 256-bit
replay RAM lines made each step about three times slower (a run of ``line_arb_gap`` to 15 steps took
380 s without it, and 131 s with it). ``--nopresat`` leaves out the check that the assumptions can
still be met at each step, so both cover runs have a cover point on the last step of their BMC run
(steps 16 and 14). ``line_arb_gap_cover`` reaches its delivery after a gap at step 14 and the next
frame after a failing winner's standby at step 12.

Each step of a BMC run still takes longer than the one before, so the depths are what fits in five
minutes. One-word frames and a single channel are what make the events fit. A gap that runs out at
once still takes the walk over the four descriptors, the move, the re-sort and the replay's four
cycles before its frame is delivered, at step 14. Frames longer than one word on the gap and host
runs, more than one channel together with gaps or host writes, ``ext_arb_ready`` low while a gap
resolves, and every trace longer than the depths are covered in simulation only. A k-induction
proof would need invariants that tie the monitor to the descriptors, the replay readers and the
contexts, and there are none yet.

In simulation the bound checker ``tbt_line_arb_chk`` asserts the same rule with
``delivered_in_order`` and ``one_delivery_per_channel``. It takes a live frame's number from its
line's landing and a replay's from its descriptor, and moves its expected number with deliveries,
resolved gaps and host writes. The first delivery after a host write is not compared, because a
frame already in flight may still close with its own number. ``tbt_replay_buf_chk`` adds
``sof_first_only`` and ``nothing_after_last``, so each replay shows its first part once and no part
after its last.
