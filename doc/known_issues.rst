Known issues
============

Each line is a feature not yet built, a target not yet met or measured, a listed failing test, or a
weakness found by reasoning, with its reason. A release has none of the first kind and no known data
corruption or hang.

Features not yet built
----------------------

- ``make pnr`` lays the reduced block out unit by unit, because ``tbt_top`` at the reduced sizes
  synthesized to about 846,000 cells before the risk gate took the pair count, and even without
  the risk gate's 263,000 of them (four lanes about 267,000, the message extractor about 125,000,
  the order builder about 67,000) it stays several times what one run of the flow takes on this
  machine. ``make pnr`` lays every unit out with the unit SDC, and on this tree each has every net
  routed, no router DRC violation, no negative setup, hold, recovery or removal slack at WC and BC
  and its routed netlist proved equal to its RTL (figures in the README).
  Each unit's ports carry the SDC's budget of 30% of the period, so the layout does not time the
  paths between units, which only the full-size ``make synth`` times. Lane 0 and receive line A
  stand for the repeated units. The reset synchronizer (two flops) and the block's reset tree are
  not laid out, and each unit's ``rst_n`` carries a budget for them instead (the synchronizer's
  clock-to-Q and a quarter of the period).
- One of the five formal properties is proved only to a bounded depth, and two others rest on a
  rule taken as given or are proved in halves joined by hand. Delivery once and in order is proved
  to 13 cycles for frames of any length, 17 cycles with expiring gaps and 15 with host writes of
  CHAN_EXPECTED and the wrap of the sequence number, the last two on one channel with one-word
  frames and ``ext_arb_ready`` high. State after a bad frame is proved for the book's rows, the
  risk gate's positions, slot rows, mirrors and buckets, the lanes' mirrors and pair versions
  (without MIRROR_RESET) and the order builder's queue and ``snd_nxt``. The FCS of an order frame
  is proved given the CRC step of one frame word (the state's share XOR the data's share equals
  the byte-serial CRC), whose own proof does not close. One pending action a pair is proved for
  one lane and for the gate and order builder under the lane's rule, and the gate's half still
  takes the pairs, instruments and sessions of the lanes' actions as given. The verification
  plan's Formal proofs section gives each one's state.

Targets not yet met or measured
-------------------------------

- Timing at 2.56 ns is not met for the full-size block (``make synth``, figures in the README).
  The worst slack is -910 ps and the layout estimate of the period 3,003 ps, against -817 ps and
  3,064 ps before the events dropped in one cycle were counted, -782 ps and 3,072 ps before the
  risk gate's cycle 21 was split and -968 ps and 3,103 ps before the sums and products were
  written as operators. The latest paths now run from the risk gate's position update stage
  through ``risk_lane_pos`` into a lane's cycle 12 position total, which the run before had third
  at -794 ps. That run's latest path came from the line arbiter's descriptors through the verdict
  masks into the risk gate's cycle 21 sums of recent pushes, because cycle 21's bad mask still
  picks their terms. Registering ``risk_lane_pos`` before the lane's total, and registering the
  verdict masks ahead of the risk gate or taking them off cycle 21's sums, are the next steps.
  Synthesis relaxes the whole clock when one path is out of reach, so the other figures are not
  final.
- The risk gate alone meets 2.56 ns (``make synth SYNTH_TOP=tbt_risk SYNTH_LIST=rtl/tbt_risk.f``):
  worst slack +3.8 ps, from ``ord_risk_done`` into the position update stage, and +204.8 ps into the
  sums of recent pushes, with 280,668 cells. It missed by 223 ps in cycle 21 while each leg's room
  took the recent pushes and then each set of lower lanes as two sums in a row. Now each set's room
  is one sum of up to eight terms, and the pushes of cycles 19 to 21 are summed apart in two halves
  of 12 slots, which cycle 22 adds to what the actions ahead take. Cycle 21's bad mask still picks
  the terms of those halves and of the token and slot counts, so in the block the verdict's own
  arrival still counts on that path, through a sum half as deep as before. At the unit level the
  inputs carry the SDC's input budget of 30% of the period, although ``lane_risk_action`` leaves a
  lane register. The +3.8 ps of the position update stage is well inside the 0.4 ns that results
  varied by between runs of nearly the same RTL.
- The book's margin alone is +232.5 ps (``make synth SYNTH_TOP=tbt_book SYNTH_LIST=rtl/tbt_book.f``,
  from the token's instrument to the instrument RAM's read address, through a select that the port's
  valid bit alone drives). The size path's band copy takes a write address register of its own,
  because on the instrument RAM's it cost 367 ps through a fanout of 58. The margin is well inside
  the 0.4 ns that results varied by between runs of nearly the same RTL.
- The Verilator results of the top-level cases ``inhibit_gap``, ``inhibit_crossed``,
  ``inhibit_band``, ``inhibit_band_sizes``, ``risk_fail_price``, ``queue_full``,
  ``abort_no_header``, ``wait_start``, ``book_route_copy``, ``live_same_start`` and
  ``remap_refresh`` come from ``make coverage`` only. They have no result from
  ``make test SIM=verilator``, whose build of the top did not finish for them. The top-level
  build with the risk window monitor also timed out after the test runner's 20 minutes
  (``make test SIM=verilator TESTS='top_risk_(kill|heartbeat)'``) on a machine busy with other
  builds, so the kill and heartbeat sweeps run in Verilator only within ``make coverage``.
- The sequence field must end within the first two payload words for a live frame's landing. A
  later field sends the winner through the replay buffer.

Weaknesses found by reasoning
-----------------------------

- A feed frame padded past 64 bytes (a tagged frame padded to 68, say) is judged at byte 64 and
  fails. Feed datagrams are long enough that they are never padded.
- A frame with more than 2,048 payload bytes is cut off in the replay buffer and counted as a bad
  copy.
- A risk gate slot row with both copies bad stops every pair until the book copies the row again
  and the host clears PARITY_FAULT bit 0. After a fault in one copy, every slot update of that
  instrument raises EVT_PARITY again until the book rewrites the row, which can fill the event
  queue, and any slot update that names the same lane, row and leg lifts that pair's stop.
- A fault in both copies of an instrument entry's channel, session and slots in the book drops its
  price tokens, and the lanes keep its last prices until the entry is committed again.
- The lanes drop an inhibit carried by a message whose frame later turns bad, until the next
  message on that instrument. This holds for route, price row and limit faults alike, and was found
  by reading the lane section, not by a test.
- An order pushed by the risk gate and dropped or aborted later is still counted against the
  buckets and the queue space for the check that counted it. The error is on the safe side.
- A bucket's level counts the tokens that queued orders have promised, so a bucket at its depth
  with orders queued does not refill until they are sent. Bucket levels and refill counters carry
  no parity, only the pair table rows and the global settings do.
- The book answers every host request within 266 cycles of its first cycle on the port
  (HOST_WAIT_CYCLES + 10), but an access that finds no datapath cycle in 256 cycles answers SLVERR
  and changes nothing, and the host must try it again. Under dense traffic on both lines (a
  qualifying 16-byte message every 16 bytes on each, the frame gaps apart) BOOK_READ and
  BOOK_CLEAR never find an empty port and pipeline and may give up every time. A table read or
  commit that finds the stretch's two lost cycles spent may give up in the same way while traffic
  such as a full-rate replay keeps every cycle busy. A table read under the hold waits up to the
  end of the live frame that ends first, ceil(P/8) + 5 cycles for P payload bytes still to come
  (190 cycles for frames of MAX_FRAME_LEN's reset value), so an oversize frame delivered up to its
  verdict can make it give up too. A slot commit's refresh keeps that wait with no limit after the
  commit has answered, and book requests shown meanwhile give up when it lasts past theirs. A
  request that the book takes only in its last allowed cycle, after waiting behind a refresh, gives
  up without trying for its cycle.
- A pair lane's parameter read or PAIR_COMMAND write gives up when messages take every cycle up to
  ``s+255`` (s being the first cycle of its request), answers SLVERR and changes nothing. Under
  traffic that fills every cycle of a lane for that long, such an access fails each time and the
  host must retry, so a fill cannot be confirmed and a halt cannot be cleared until the traffic
  leaves a gap, and a pending timeout may halt the pair meanwhile. The host cannot tell this SLVERR
  from that of a parameter bank with bad parity, except by retrying or reading PAIR_STATUS.
- With four risk window writes waiting for their responses behind a held write, a fifth (a kill,
  say) is taken only after the held write's response and the first of theirs, up to
  ``max(B, R) - 1`` cycles after it is offered (control unit section). While the master holds
  ``bready`` low it is not taken at all.
- A risk window write that follows another one closely waits on the risk gate's host port, which
  answers a register write in the cycle after its request and takes the next request one cycle
  later. A kill taken in the cycle after a HEARTBEAT write thus reaches the gate in ``a+2``, and
  its last /S/ bound is ``a+5`` rather than ``a+4``.
- A leg is present when the side its price select uses is non-zero, but its order is priced from
  the side it trades against, which can still be zero (a buy of a leg priced by its bid, with the
  ask absent). Such an order is priced at the aggression alone, and only the collar against the
  committed mid stops it. Found by reading the lane section, not by a test.
- The book's size path checks a quote's prices against its own RAM copy of the band. A single
  fault in the band and limits of an instrument entry drops the price token only, and the quote's
  sizes are still written when they pass the copy. The limits bit of PARITY_INJECT reaches both
  words, so a test of it sees the whole quote dropped and two EVT_PARITY events.
- A host that commits a slot on a new instrument before clearing it on the old one leaves that pair
  marked until the new instrument is committed again.
- A lane's MIRROR_RESET that meets a message of the row in the message's cycle 8 or 9 is lost, as
  the pair lane section's meeting table gives it: the message writes back the word it read, so the
  row stays valid with both legs from before the reset. When the message's frame then turns bad,
  the rollback leaves that old word, not the reset row. A bounded run of the lane rollback harness
  with resets let into its window shows the merge taking the old word.
- The line arbiter can show a channel's gap for a single cycle, when a held ahead-frame is followed
  a cycle later by the expected frame's start. The lanes then hold back the decisions of exactly
  the next cycle on that channel's pairs (``tbt_pair_lane_gap``, checker assertions
  ``gap_holds_decision`` and ``decision_status_one_cycle``).
- The remap hold can last longer than needed, because it also waits for the frames of the pair's
  other leg and for frames written to the moved leg before its refresh. A leg's mirror entry can
  still see a second open writer if the host remaps while frames are open. EVENT_DROPS in
  PAIR_STATUS has five bits and saturates at 31, to make room for the remap bits.
- The line arbiter decides at a frame's first word whether it starts live. A frame whose ``sof``
  beat comes in the cycle of its channel's re-sort, with its sequence field in its second word,
  wins at its landing and is replayed, so its orders miss cycle 26. This needs the previous frame
  to close the cycle before, which does not happen while frames arrive good on both lines in order
  and none waits in a buffer (``tbt_line_arb_all_live_clean_lines``).
- A withdrawn tentative frame's id is shown in the bad mask though the frame is not bad, and
  same-cycle tentative starts on both lines make this more frequent. No unit counts bad frames
  from the mask, so no counter sees it.
- At fewer than four channels the arbiter reads only the low bits of a frame's channel, so the host
  must not enable channel entries at or above NUM_CHANNELS.
- TIME_ERR_STALE can count a marking a few cycles late, because the line arbiter reports
  simultaneous stale markings one a cycle.
- The book's ``parity`` and ``foreign`` pulses to time and statistics, and PARITY_COUNT with them,
  carry one event a cycle and keep the rest in a backlog of 255. Both paths can raise such an event
  for every quote, and both lines live on two channels at full rate carry about 0.95 quotes a cycle
  with 16-byte messages and 0.62 with 24-byte ones, each a price and a size token, so about 1.9 and
  1.2 such events a cycle.
  Instruments whose parity is bad on both paths, or whose channel differs from the one their feed
  carries, then fill the backlog, and the pulses past it are lost, so PARITY_COUNT,
  TIME_ERR_PARITY and TIME_ERR_CHANNEL_MISMATCH count low. The events themselves are queued
  or counted in CTRL_EVT_OVERFLOW.
- Lint is run at the default sizes and at the proof sizes (4 instruments, 2 pairs, 2 sessions,
  2 replay frames), where every shipped build is clean. At two lanes or two channels the top gives
  width warnings on ports of the lanes, the risk gate and time and statistics, which take their
  lane and channel counts from the package, and the risk gate's position table truncates the slot
  word at two lanes. The book and the line arbiter are clean there.

Listed failing tests
--------------------

- ``tbt_risk_event_held``: with ``evt_ready`` low, an event that arrives in a lower queue while
  another is shown takes its place on ``evt``, because the risk gate drains the lowest queue that
  holds an event in every cycle. The risk checker's ``event_held``
  assertion fails. No event is lost, because the control unit takes whatever is shown when it
  grants the gate, but the shown event does not hold until it is taken.
- ``top_live_buffer_full``: a lost frame with both lines busy until the buffers run out. The design
  reads LINE_OVERFLOW_A = 2 where the model expects 3. The line arbiter section now gives the room
  of the buffer context cycle by cycle (Replay timing), but the model still drains a replay at a
  fixed 16 bytes a cycle.

Verification gaps
-----------------

- The reference model starts a host frame that finds the order port idle at an estimate, 8 cycles
  after its last beat, so neither its start nor that of an order waiting behind it is checked, and
  it refuses a case in which that estimate comes within 16 cycles of an order's start. A host frame
  listed while the port is busy starts exactly when the port frees and is checked.
- A PARITY_INJECT bit 2 whose next store row belongs to a host frame that is later dropped as too
  long is used up by that row, and nothing is aborted. This follows the order builder section's
  rule, but no test covers it.
- In ``top_throughput`` the model leaves free to go live or be replayed every frame whose first
  word comes within 16 cycles of its estimate of the end of a replay that catches up with its
  writer, so CHAN_REPLAYS is read as a range and the start cycles of about 39 orders are not
  checked. The line arbiter section now gives that end exactly (Replay timing), and the model has
  not been brought to it.
- The reference model ends a heartbeat lapse only at a HEARTBEAT write, not from c+2 after a CONTROL
  write in c that clears bit 1, as the risk gate section gives. The top-level cases send a HEARTBEAT
  before clearing bit 1, so none depends on it, and no test checks that end of a lapse.
- The kill and heartbeat sweeps (``make test TESTS='top_risk_(kill|heartbeat)'``) take w and h
  from the risk gate's own ``host_req``, through a monitor bound into the gate, and check that no
  new /S/ word comes after w+3 (h+W+4), with one placing at the bound and one a cycle past it. The
  step from the AXI4-Lite handshake to w (one cycle) is checked by the control unit's checker
  (``risk_write_next``) and unit test. The ``bound_kill_*`` cases write the kill behind a held
  access and check a+4 from the port, but no order of theirs starts near that bound.
  ``top_bound_kill_heartbeat`` checks a+4 too, one cycle stricter than the a+5 that the risk gate
  section gives for a kill right after a HEARTBEAT write.
- ``top_bound_kill_inst_read`` does not spend the book's hold budget, because every token of its
  stream is live, so its INST_READ is answered within the budget. A table read that gives up
  after a spent budget is tested by the book's unit tests only (``tbt_book_give_up_table``,
  ``tbt_book_give_up_budget``).
- The line arbiter's delivery proofs assume that a good verdict never comes before its frame's
  landing, and the unit tests simulate a verdict one cycle before the ``sof`` beat only in its bad
  form, because their 4-byte sequence field cannot end in the end word of a frame that short.
- The deliberate test bugs M43 and M52, drawn in the new logic, left the table because their lines
  were rewritten, and each was equivalent. M32 left the table because the risk gate's carry-save
  function it pointed at is gone. M13 and M20 are proved equivalent by eqy in ``make mutants``, so
  no waiver is in use.
- The Murphi models were not run again after the RTL of both lines live was written, and their
  files did not change. They do not cover the line arbiter's start decision at a frame's first word
  (now also at one cycle on both lines), the withdrawal of a tentative frame or a known-good replay
  that moves its channel on after its last part.
- ``hold_passes_early`` (line A's early token shown in a cycle kept by the book's hold) is reached
  only by the extractor's unit tests. ``unit_event_queue_full`` is a unit's point by design.
- Frames of the usual length allow about 11 standing orders at once, because every frame closes
  within about 190 cycles of its first word and orders leave 18 cycles apart. A replay does not
  help, since a replay known good takes no id, and one that catches up with its writer is only a
  few words behind when the copy ends and gets room in the header cycles of the next live frame.
  ``top_standing_full`` therefore fills the table with a 4,330-byte live frame and MAX_FRAME_LEN
  raised to 4,400. The line arbiter section limits a stored frame to 8 pages (2,048 bytes of
  payload), and the case relies on a live winner giving its pages back at its landing, so that the
  limit does not cut it off. The section says so under held frames but does not say it next to the
  limit.
- The cover points of latency, rollback, replay, forwarding and the other outcomes that only the
  model can judge are still written by the post-checks to ``cover.txt`` and are not covergroups.
  ``kill_on_wire`` and ``heartbeat_lapse_on_wire`` are taken at the cycle the event is taken, not
  at the kill or lapse itself, and ``parity_risk_*`` credits the table of the last PARITY_INJECT
  write, because the risk gate's EVT_PARITY does not name its table.
- The reference model times the orders of live-frame tokens that waited in the extractor and
  compares the epoch ids of live frames in every event, but leaves the start cycles of buffer
  tokens and the epoch ids of replays unchecked.
- A bad verdict that arrives while the last beat of a good replay still waits for the extractor is
  broadcast at once, and that beat is taken after it. No test covers this case.
- The fields of an ORDER_ABORT for an order cancelled by a parity error have unit tests but no
  top-level case yet.
- The reference model moves waiting tokens for ``book_ext_hold`` only in the post-check of
  ``top_host_live_tokens``, which fits the register port's latency to the book. Elsewhere its merge
  has no holds, so the start of a waiting token's order near a table access is not timed. It does
  not time buffer tokens either, so the replay of that case ends before the accesses, because
  buffer tokens would decide where the extractor's queues empty.
- No test or proof makes a host write of SND_NXT, IP_ID or ORDER_ID meet the order path's change
  of that counter in one cycle (the order builder's Where requests meet).
- ``tbt_pair_lane_exact_math`` does not check r's latency on its own. A build with both
  multipliers a cycle short failed only on z.

Open questions of the specification
-----------------------------------

- The lane section does not say that a lead-leg action's leg B order carries the pair's leg B
  quantity, which EVT_RISK_FAIL reports in data1. The model no longer compares that half.
- The time and statistics section does not say whether an order aborted after its /S/ word is a
  sample of the tick-to-trade histogram. The block and the model both count it.
