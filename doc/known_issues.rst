Known issues
============

Each line is a feature not yet built, a target not yet met or measured, a listed failing test, or a
weakness found by reasoning, with its reason. A release has none of the first kind and no known data
corruption or hang.

Features not yet built
----------------------

- ``make pnr`` does not reach a routed layout. At the reduced sizes of ``syn/config_reduced.mk``
  the block still synthesizes to about 745,000 cells, because the risk gate keeps its tables for
  256 pairs and every lane keeps its full-width math, and the flow was stopped for lack of memory
  after clock tree synthesis (timing repair needed more than 6.5 GB beside the other work of the
  machine). Routing, the router's DRC count, setup and hold slack at the WC and BC corners, the
  report check on real reports and the equivalence of the routed netlist were therefore not
  reached. The synthesized netlist of the same sizes passes ``top_one_pair`` and leaves reset with
  every control output known (``make pnr-gate-one-pair``, ``make pnr-gate-reset``), on the RTL
  before the last timing changes of the book, the lanes and the risk gate. Neither was repeated
  since. The settings ``GPL_TIMING_DRIVEN = 0`` and ``TNS_END_PERCENT = 5`` were set to bound the
  flow's memory and run time, and should go once the block fits.
- Two of the five formal properties are not proved in full. Delivery once and in order is proved
  to a depth of 10 cycles only, without gaps, host writes or wrap. State after a bad frame equal to
  the state before it has no closed proof: the order builder's part does not close and the book,
  lane and risk parts have no harness. The FCS part of the frame end proof does not close either,
  so the FCS is checked in simulation only. The verification plan's Formal proofs section gives
  each one's state.
- The risk gate has no pair-count parameter. It keeps its tables for 256 pairs at every size of
  ``tbt_top``, so the proofs use 2 of its 256 pairs and the reduced layout cannot shrink it.

Targets not yet met or measured
-------------------------------

- Timing at 2.56 ns is not met for the full-size block (``make synth``, figure in the README).
  The worst slack is -968 ps and the layout estimate of the period 3,103 ps, against -728 ps and
  2,650 ps before. The book's host target was copied per reader, the lane multipliers fold their
  partial products in a Wallace tree with a sliced final add, the lanes' state updates are built
  once per cycle, and the risk gate now keeps the verdict masks off its sums. Each of these units
  met 2.56 ns when synthesized alone with its own constraints (book +138 ps, lane math +1,006 ps,
  lane +494 ps, risk gate +52 ps), but at full size the risk gate's cycle 22 is the latest path:
  the registered bits of the pushes that a bad verdict drops feed the add-back sums, the checks of
  all 16 subsets and the lane-order muxes in one cycle. Keeping the add-back sum in carry-save form
  and folding the per-subset subtraction into it would save one full add. The next worst path is
  the top add slice of a lane's z multiplier (-800 ps). Synthesis relaxes the whole clock when one
  path misses by far, so the figures of the other paths are not final. One round of fixes was
  synthesized at full size, and the miss is listed with its figures.
- The book's margin alone (+138 ps, from the token's instrument to the instrument RAM's read
  address, one net to 40 macros) and the risk gate's (+52 ps) are inside the 0.4 ns that results
  varied by between runs of nearly the same RTL.
- An order of a cut-through channel whose mask is not empty waits while 15 or more of the
  16 standing-order entries are taken, so it misses cycle 26. With the longest frame that goes live
  this cannot happen, but a long frame delivered from a replay buffer while both lines are busy can
  keep its id long enough.
- Unit synthesis of the line arbiter was not repeated after it was rebuilt for both lines live.
  Before, it was about 0.14 ns short, and the pair lane's result varied by up to 0.4 ns between
  runs of nearly the same RTL.
- The sequence field must end within the first two payload words for a live frame's landing. A
  later field sends the winner through the replay buffer.

Weaknesses found by reasoning
-----------------------------

- A feed frame padded past 64 bytes (a tagged frame padded to 68, say) is judged at byte 64 and
  fails. Feed datagrams are long enough that they are never padded.
- A frame with more than 2,048 payload bytes is cut off in the replay buffer and counted as a bad
  copy.
- A parity error in the risk gate's slot table stops every pair until the book copies the row again
  and the host clears PARITY_FAULT, because a bad slot row cannot name its pairs.
- A parity error over an instrument entry's channel, session or slots in the book drops the
  instrument's tokens, and the lanes cannot be told which pairs to inhibit, so they keep its last
  prices until the host commits the entry again.
- An order pushed by the risk gate and cleared by a bad verdict before it reaches the queue is still
  counted against the buckets and the queue space for up to two cycles. The error is on the safe
  side.
- A bucket's level counts the tokens that queued orders have promised, so a bucket at its depth
  with orders queued does not refill until they are sent. Bucket levels and refill counters carry
  no parity, only the pair table rows and the global settings do.
- The refresh of a slot commit waits for a cycle without a token, and a run of tokens has no bound,
  so neither has the answer to the host's write.
- A host that commits a slot on a new instrument before clearing it on the old one leaves that pair
  marked until the new instrument is committed again.
- The line arbiter can show a channel's gap for a single cycle, when a held ahead-frame is followed
  a cycle later by the expected frame's start. The lanes then hold back the decisions of exactly
  the next cycle on that channel's pairs, which the lane checker asserts (``gap_holds_decision``).
- PAIR_STATUS has no bit that shows a leg's remap mark.
- A quote dropped by the band check still writes its sizes, because sizes take their own path and
  are not band-checked.
- ``tbt_book_stat_t`` has one bit for a token dropped for an instrument of another channel, and the
  price and size paths can each drop one in the same cycle. The book keeps a backlog of such pulses
  (up to 255), so CHANNEL_MISMATCH counts both, one cycle apart.
- The size path checks a token's channel against a flop copy of each entry's channel, so it does
  not see a parity error of the stored entry.
- A leg moved to an instrument of another channel while a frame of its old channel is still open
  can get a second open writer, and a decision could then need a third id in its mask. The lane
  then neither acts nor arms for that decision, and the book row takes the newer epoch. The host
  should move legs between channels only while their channels are quiet.
- The line arbiter decides at a frame's first word whether it starts live. A frame that did not
  start then is never live: if it wins at its landing, it is stored and replayed, so its orders miss
  cycle 26. This happens when the channel's previous frame is still open or being re-sorted at that
  first word.
- A withdrawn tentative frame's id is shown in the bad mask though the frame is not bad. No unit
  counts bad frames from the mask, so no counter sees it.
- TIME_ERR_STALE can count a marking a few cycles late, because the line arbiter reports
  simultaneous stale markings one a cycle.
- Lint is run at the default sizes and at the proof sizes named in the requirements (4 instruments,
  2 pairs, 2 sessions, 2 replay frames). At two lanes or two channels the arbiter and the book still
  give width warnings.

Listed failing tests
--------------------

- ``top_live_buffer_full``: a lost frame with both lines busy until the buffers run out. The design
  reads LINE_OVERFLOW_A = 2 where the model expects 3. The model drains a replay at a fixed 16
  bytes a cycle and does not follow the buffer context's room cycle by cycle, and it was matched to
  the design before blanked live parts gave their room back to the buffer context. The model needs
  the room of each cycle before the count can be checked.

Verification gaps
-----------------

- In ``top_throughput`` the model leaves free to go live or be replayed every frame whose first
  word comes within 16 cycles of its estimate of the end of a replay that catches up with its
  writer, so CHAN_REPLAYS is read as a range (the design gives 27 against 18 certain replays) and
  the start cycles of about 39 orders are not checked. Before both lines were live the window was
  64 cycles and fewer frames fell in it.
- The deliberate test bugs M43 and M52, drawn in the new logic, left the table because their lines
  were rewritten. Each was equivalent: a host status loop whose extra pass wraps onto row 0, and a
  default overwritten before use. M13 is now proved equivalent by eqy in ``make mutants``, so one
  waiver is taken (M20). The eqy proof of M20 did not finish within an hour, because the lane
  splits into about 2,100 partitions.
- The Murphi models were not run again after the RTL of both lines live was written, and their
  files did not change.
- Six cover points are reached only by unit tests, not at the top level: ``risk_fail_price``,
  ``risk_fail_queue_full`` with ``order_queue_full``, ``standing_table_near_full``,
  ``parity_order_host_store`` and ``abort_no_header`` (``unit_event_queue_full`` is a unit's point
  by design). The model refused a burst case that would fill the order queue, and it has no case
  of a host store parity error or a missing header.
- The cover points of latency, rollback, replay, forwarding and the other outcomes that only the
  model can judge are still written by the post-checks to ``cover.txt`` and are not covergroups.
  ``kill_on_wire`` and ``heartbeat_lapse_on_wire`` are taken at the cycle the event is taken, not
  at the kill or lapse itself, and ``parity_risk_*`` credits the table of the last PARITY_INJECT
  write, because the risk gate's EVT_PARITY does not name its table.
- The reference model does not check the start cycle of an order whose token waited in the
  extractor (a template that does not qualify or a buffer token), and leaves an epoch id in an
  event record uncompared when another frame opened or an id was freed within 4 cycles.
- The Murphi arbitration model does not cover the line arbiter's start decision at a frame's first
  word, the withdrawal of a tentative frame or a known-good replay that moves its channel on after
  its last part.
- A bad verdict that arrives while the last beat of a good replay still waits for the extractor is
  broadcast at once, and that beat is taken after it. No test covers this case.
- No test holds back a decision because of a gap. The lane's unit testbench never drives the gap
  bits, and with the gap ignored by the lane the top-level gap tests still pass.

Open questions of the specification
-----------------------------------

The ORDER_SENT flag of a send before the verdict, MSG_OVERRUN for blanked bytes, a pending timeout
of 0, the start after a cancelled order and the collar's centre are now settled in the order
builder, extractor and pair lane sections. These remain:

- The end of a replay that catches up with its writer is bounded only from below, so whether the
  next winner of that channel goes live or is replayed is not specified. The flow model accepts
  either for a winner landing within 64 cycles of such a replay's verdict.
- The lane section does not say that a lead-leg action's leg B order carries the pair's leg B
  quantity, which EVT_RISK_FAIL reports in data1.
- The lane section says both that a message meeting a parity error in a limit entry does not act
  and that its pre-check reports the inhibit bit.
- The risk gate section does not give the bit positions of the fail reasons, which only the time
  and statistics section lists.
- The time and statistics section counts a price token and a size token dropped for another
  channel in one cycle as one, while the book spreads such pulses one a cycle, so the counter
  moves by two for one message.
- The latency of a replay that catches up with its arriving frame is not specified (see the first
  point above).
- The epoch and mask fields of an ORDER_ABORT for an order cancelled by a parity error are not
  stated.
- The order builder section puts an order's /S/ word two cycles after its start, which makes w+3
  the last cycle of a new /S/ word after a kill written in cycle w, and the risk section counts
  three cycles and gives w+4. The stop proof checks the risk section's bound.
