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
random initial state with assertions on.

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

Each cover point is a condition that a test must reach and check. The post-check writes the ones a
run reached to ``cover.txt`` in its run folder.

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
   * - ``fcs_bad_on_wire``
     - An inbound frame fails while its order is on the port: the order ends with /E/ and a bad FCS,
       and the next order reuses its sequence number.
     - fcs_before
   * - ``fcs_bad_after_fcs``
     - An inbound frame fails after its order's FCS left: the order stands, the pair halts and an
       unverified-send event goes out.
     - fcs_after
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
   * - ``seq_wrap``
     - A channel's expected number wraps from 0xFFFFFFFF to 0 with orders on both sides.
     - seq_wrap
   * - ``gap_stale``
     - A gap window expires: the event carries the old and new expected numbers, the held frames
       replay in order and the channel's pairs stop trading.
     - seq_wrap
   * - ``forward_live``, ``forward_replay``
     - A quote sees the update of the quote just ahead of it on the same instrument, on a live
       frame and on a replay.
     - forwarding
   * - ``z_saturated_report``
     - A reported z beyond the Q8.16 range saturates and is flagged, and the decision stays exact.
     - shadow_report
   * - ``verify_wait``
     - Orders of a verify-mode channel start only after the frame's good verdict, and a bad
       frame's queued orders never reach the port.
     - verify_mode
   * - ``reset_mid_traffic``
     - Reset asserted with frames on both feed lines and an order on the port. The order ends
       aborted and the block comes back with idles.
     - reset_mid
   * - ``first_cycle_access``
     - A register access, a host frame beat, a feed frame and event backpressure in the first cycle
       after reset ends.
     - reset_mid, reset_points
   * - ``throughput_full_rate``
     - Both lines at full line rate with 60-message datagrams and one copy in 100 failing its FCS.
       Every message leaves its mark once, in order, in the orders, the events or the book.
     - throughput
   * - ``silence_stale``
     - A channel without a frame start for its silence window is marked stale once, with
       EVT_STALE, and its pairs stop trading while the other channel's pairs trade.
     - silence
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
   * - ``event_queue_full``
     - The event queue fills behind a stalled sink: 64 records are kept, the rest are dropped and
       counted, and the overflow cause raises ``irq``. The queue then drains and the cause and the
       count clear.
     - event_queue
   * - ``reset_mid_feed``, ``reset_mid_host``, ``reset_mid_axil``, ``reset_events_waiting``
     - Reset asserted with a frame on both lines, a host frame half sent, a register write in
       flight and records waiting behind a stalled event sink.
     - reset_points
   * - ``reset_order_start``, ``reset_mid_replay``
     - Reset asserted one cycle after an order's start word, and in the middle of a replay while
       a slow event sink has taken part of a record.
     - reset_points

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
       decisions, 18 placings each.
     - The last /S/ after the kill write's response, at most 3 cycles after it, and after the
       last heartbeat's response plus the window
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
     - A token for an instrument of another channel.
     - EVT_CHANNEL_MISMATCH, the row unchanged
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
   * - error_counts, risk_kill, risk_heartbeat, risk_kill_sweep, risk_heartbeat_sweep,
       risk_limits, risk_tokens, risk_verify_dr4, risk_pair_commands, risk_swap_traffic,
       risk_dr21, risk_parity_order, risk_parity_lane, risk_remap
     - pass
     - pass
     - The last kill or lapse start came at most 2 cycles after the bound's reference point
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
   * - risk_pending_timeout, risk_parity_size, risk_adjust_race, risk_dr21_channels,
       blank_overrun
     - pass
     - pass
     - Each timeout's deadline exact (the forced one within its 13 cycles) and its visit 0 to 63
       cycles later. 27 adjusts landing from 16 cycles before to 32 cycles after a start word. Six
       blanked overruns, with one and two beats blanked
