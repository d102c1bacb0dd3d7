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
       SLVERR, each at or after a given cycle.
   * - ``tbt_tb_axis_host_drv``
     - Sends host frames on ``s_axis_host``.
   * - ``tbt_tb_evt_mon``
     - Takes event records with random backpressure from a fixed seed, checks ``tlast`` on the
       fourth beat and logs every record.
   * - ``tbt_tb_risk_host_mon``
     - Bound into the risk gate. Logs every request on its ``host_req`` in the cycle the window
       takes it, for the kill and heartbeat bounds.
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
     - risk_parity_risk, risk_lanes, risk_limits, review_dr19 and more; unit: tbt_risk_parity,
       tbt_risk_random_lanes and more; unit tests only: ``risk_fail_price``,
       ``risk_fail_queue_full``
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
     - review_dr21, risk_dr21, risk_parity_order; unit: tbt_order_tx_cancel_restart,
       tbt_order_tx_parity_abort and more; unit tests only: ``parity_order_host_store``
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
       tbt_order_tx_parity_abort and more; unit tests only: ``abort_no_header``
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
     - unit: tbt_risk_early, tbt_risk_queue_full and more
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
the coverage run over 457 passing runs counted them there as well as in the unit tests. The table
above still names only the unit tests for these four. The cases standing_full and remap_hold reach
``standing_table_near_full`` and ``pair_remap_held`` at the top level, because the last four orders
of standing_full find the table full and remap_hold reads REMAP_WAIT without REMAP_A after the
refresh, and that run counted both there. ``parity_order_host_store``, ``hold_passes_early`` and
``unit_event_queue_full`` (a unit's point by design) are reached in unit tests only.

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

The figures below are of the coverage step of ``.ci/run`` on this tree, over 457 passing runs
of every test listed, unit and top level, with the exclusions above. The listed failing test was
run and not counted.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines hit
     - Branches hit
   * - ``tbt_book``
     - 668 of 668 (100.0%)
     - 237 of 240 (98.8%)
   * - ``tbt_ctrl``
     - 227 of 229 (99.1%)
     - 79 of 80 (98.8%)
   * - ``tbt_fifo``
     - 63 of 63 (100.0%)
     - 32 of 32 (100.0%)
   * - ``tbt_line_arb``
     - 965 of 984 (98.1%)
     - 273 of 278 (98.2%)
   * - ``tbt_msg_extract``
     - 609 of 609 (100.0%)
     - 143 of 146 (97.9%)
   * - ``tbt_order``
     - 912 of 922 (98.9%)
     - 274 of 278 (98.6%)
   * - ``tbt_pair_lane``
     - 951 of 968 (98.2%)
     - 236 of 240 (98.3%)
   * - ``tbt_ram``
     - 18 of 18 (100.0%)
     - 12 of 12 (100.0%)
   * - ``tbt_replay_buf``
     - 138 of 138 (100.0%)
     - 57 of 58 (98.3%)
   * - ``tbt_reset_sync``
     - 5 of 5 (100.0%)
     - 2 of 2 (100.0%)
   * - ``tbt_risk``
     - 720 of 724 (99.4%)
     - 167 of 170 (98.2%)
   * - ``tbt_rx_mac``
     - 453 of 479 (94.6%)
     - 103 of 108 (95.4%)
   * - ``tbt_time_stats``
     - 177 of 177 (100.0%)
     - 34 of 36 (94.4%)
   * - ``tbt_top``
     - 14 of 14 (100.0%)
     - 0 of 0
   * - Block
     - 5,920 of 5,998 (98.7%)
     - 1,649 of 1,680 (98.2%)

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
   * - risk_pending_timeout, risk_parity_size, risk_adjust_race, risk_dr21_channels,
       blank_overrun
     - pass
     - pass
     - Each timeout's deadline exact (the forced one within its 13 cycles) and its visit 0 to 63
       cycles later. 27 adjusts landing from 16 cycles before to 32 cycles after a start word. Six
       blanked overruns, with one and two beats blanked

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
is written as small monitors (counters, shadow registers, a CRC over the port) and one assertion on
their state. The same property is written as concurrent SVA in the unit's bound checker, so the
simulator checks it in every unit and top-level test.

``dv/formal/run.py`` runs every ``.sby`` file in parallel (``FORMAL_JOBS``, 8 by default) and passes
a proof only when sby exits with a pass. A failed, undecided or timed-out proof
(``FORMAL_TIMEOUT``, 900 s each), or one that does not build, fails the target, which ends with the
usual ``N passed, N failed`` line. ``make formal FORMAL=order_frame`` runs the proofs whose name
matches.

Every proof in the table below is unbounded (sby ``mode prove``), so it holds for every reachable
state, not only up to a depth. The delivery proof of the line arbiter is bounded, and its depth is
given with it under Delivery proof. Four close by k-induction, whose length is given, and one by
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
     - 35 s (smtbmc, yices)
   * - ``risk_order_stop``
     - No order starts from w+2 and no order's /S/ word is on ``ord_txd`` from w+4, where w is the
       cycle the risk window takes a write that sets the kill switch. For a heartbeat lapse the
       same bounds hold from h+W+3 and h+W+5.
     - ``tbt_risk`` and ``tbt_order_tx``
     - 6 steps
     - 48 s (smtbmc, yices)
   * - ``risk_order_pass``
     - Every pushed leg has a passing result of its lane, a pair never sends more orders than the
       gate passed legs of it, and a pair never has more than one action's legs (two) listed in
       ``ord_all_queue`` and on ``risk_ord_push`` together
     - ``tbt_risk`` and ``tbt_order_tx``
     - PDR, unbounded
     - 111 s (abc pdr, one output)
   * - ``book_rollback``
     - After a bad verdict on a frame in cycle V, no book row is flagged from V+1, every row's
       committed copy is as before the frame, and every checked read from V+2 on merges into
       exactly that state (view and committed copy)
     - ``tbt_book_array`` (the price and the size rows)
     - 5 steps
     - 54 s (smtbmc, yices)
   * - ``risk_rollback``
     - While a bad frame is open and up to its rollback, no write reaches the risk gate's position
       table, slot table or lane mirrors, and no bucket level falls other than to its depth
     - ``tbt_risk_host`` (tables and buckets of the risk gate)
     - 3 steps
     - 2 s (smtbmc, yices)

The run times are those of the formal step of ``.ci/run`` on this tree, on eight cores with
nothing else running, where all nine runs passed, the longest (the delivery proof's cover run) in
112 s. Much of each run is the elaboration
through ``read_slang``. ``risk_order_pass`` has one output for all its assertions (ABC's ``orpos``
ahead of ``pdr``), which makes its search take the same path on every run. With one output per
assertion, ``pdr`` gives each output a time limit and retries it in a later pass, so its run time
followed the machine's load, and one run of the whole target in CI timed out at 900 s.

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
pair to one action: a lane shows no action of a pair that acted in either of the two cycles before
or that ``ord_all_queue`` lists. That is the pair lane section's rule without its exception for a
first action removed by a bad verdict. A counter per pair adds the legs
pushed and takes off the legs whose FCS left (``ord_risk_done`` with ``aborted`` clear), and it
must stay at or above the pair's listed entries. The harness proves with it that the gate's
pipeline holds only actions it has seen, that at most one listed entry is started, that the order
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
  (``book_rollback``) and the risk gate's tables and buckets (``risk_rollback``) only. The order
  builder's part (queue and ``snd_nxt``, ``order_rollback``) has a harness that opens a window at
  a cycle the solver picks with the queue empty, lets only the frame's orders in (from lanes 0 and
  1, the only lanes that act at 2 pairs), and checks two cycles after the frame's bad verdict that
  the queue is empty and ``snd_nxt`` is unchanged unless an order's FCS had already left. The
  events unit's room signal and the session header banks are cut points there. Its base case
  passes at 5 steps, but the induction step was still undecided when ``python3 dv/formal/run.py
  --open`` stopped it after 15 minutes at 3 steps, and a run at 5 steps was stopped undecided
  after 6 minutes, so nothing is claimed for it. A smaller harness of the queue alone
  (``queue_rollback``) takes the builder as its rules: it starts the queue's choice only with no
  other order started, removes only a started order, and removes the started order in the cycle a
  bad verdict meets its dep. The frame is id 0 there, since the queue treats every id alike. Its
  base case passes, but its induction step was still undecided after 5 minutes at 4 steps, and
  ``python3 dv/formal/run.py --open`` stopped it after 15 minutes at 2 steps. The lane mirrors and pair versions have no harness.
* A good FCS at the end of every order frame (``order_fcs``). The monitor takes the four bytes
  before each /T/ as the FCS and runs its own CRC over the data bytes on ``ord_txd``, and the
  invariants tie it to the transmit MAC's running CRC word by word. The monitor forms a word's CRC
  as the state's share and the data's share, as the MAC does, which equals the byte-serial CRC
  because the CRC is linear. That identity is taken as given. Its base case passes at 4 steps,
  but the induction step was still undecided after 4 minutes with yices and 5 minutes with
  bitwuzla. Each step needs the solver to show that two copies of the CRC network give equal
  results for equal inputs held in different registers, which the SAT-based engines find hard.
  ``order_frame`` proves the frame's end and length only, and the FCS is checked in simulation by
  ``frame_fcs_or_abort``.
* One pending action a pair is proved (``risk_order_pass``) under the lanes' rule that a lane shows
  no action of a pair that acted in either of the two cycles before or that ``ord_all_queue``
  lists. No proof of that rule on ``tbt_pair_lane`` exists yet, so the two halves do not compose
  into a proof of the whole property.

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
comes once, after the ``sof`` word and at most one word before ``eof``, is good only once the
sequence field has landed, and comes before the next frame starts. Every frame starts in lane 2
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
monitor follows EVT_GAP, which names the expected number before the gap and the new one. At each
event it asserts that the old number is its own expected number, that the new number is ahead of
it (0 < d < 2^31) and that a line has shown a good verdict for a frame of that number, and it then
takes the new number. An expired gap that finds no frame raises no event and changes nothing. The
monitor does not check that the new number is the held frame with the smallest d. The unit tests
check that. ``line_arb_host`` follows EVT_GAP in the same way for early gaps on a full buffer.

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
     - 201 s (smtbmc, bitwuzla)
   * - ``line_arb_delivery_cover``
     - A replay, a live frame of line B and two frames of one channel are delivered
     - as above
     - 10 steps (cover)
     - 24 s (smtbmc, bitwuzla)
   * - ``line_arb_gap``
     - As ``line_arb_delivery``, and every EVT_GAP starts from the expected number and moves it
       ahead to a number that arrived good
     - Channel 0, one-word frames, ``ext_arb_ready`` high, tags 0 to 7 from 0, host idle, gap
       window a cut point
     - 17 steps (BMC)
     - 249 s (smtbmc, bitwuzla, ``--nopresat``)
   * - ``line_arb_gap_cover``
     - A delivery after a gap resolves, a winner whose verdict is bad, the replay of its standby
       and the channel's next frame, and the last step
     - as above
     - 17 steps (cover)
     - 86 s (smtbmc, bitwuzla)
   * - ``line_arb_host``
     - As ``line_arb_gap``, with the host's numbers accepted as described above
     - Channel 0, one-word frames, ``ext_arb_ready`` high, tags 0 to 7 from 0xFFFFFFFC, host
       writes of CHAN_EXPECTED in any cycle, gap windows at their reset value
     - 15 steps (BMC)
     - 235 s (smtbmc, bitwuzla, ``--nopresat``)
   * - ``line_arb_host_cover``
     - A delivery of 0 right after one of 0xFFFFFFFF, a host write that changes the expected
       number followed by a close of the written number, a frame in flight that closes with its
       own number after such a write, and the last step
     - as above
     - 15 steps (cover)
     - 60 s (smtbmc, bitwuzla)

Each run was measured with its own command, ``make formal FORMAL='^name$' FORMAL_JOBS=1`` (for
example ``make formal FORMAL='^line_arb_gap$' FORMAL_JOBS=1``), up to three at a time on a shared
machine with 8 cores. sby gave each run's process time within a few seconds of its wall time, so the
times are those of one core. Run one after another with ``make formal FORMAL='^line_arb_'
FORMAL_JOBS=1``, all six passed in 729 s, each in less than the time given. The scripts map the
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
runs, more than one channel together with gaps or host writes, ``ext_arb_ready``
low while a gap resolves, a host write that falls between a gap's move and its EVT_GAP (the event
is raised a few cycles after the move, so the monitor would take a number the host has already
overwritten, and no such trace exists within the depth), and every trace longer than the depths
are covered in simulation only. A k-induction proof would need invariants that tie the monitor to
the descriptors, the replay readers and the contexts, and there are none yet.

In simulation the bound checker ``tbt_line_arb_chk`` asserts the same rule with
``delivered_in_order`` and ``one_delivery_per_channel``. It takes a live frame's number from its
line's landing and a replay's from its descriptor, and moves its expected number with deliveries,
resolved gaps and host writes. The first delivery after a host write is not compared, because a
frame already in flight may still close with its own number. ``tbt_replay_buf_chk`` adds
``sof_first_only`` and ``nothing_after_last``, so each replay shows its first part once and no part
after its last.
