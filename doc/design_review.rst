Design review
=============

The architecture was reviewed before design work by working concrete cases through it: operations
meeting on one piece of state, full queues, errors and resets in mid-operation, and the budgets. A
second pass over the plan and the requirements added cases R-1 to R-6, and a review of the change
that carries both lines at once added DR-17 to DR-21. DR-22 and DR-23 were added later, for a
weakness found by reasoning and a case found by a unit test, DR-24 to DR-28 for weaknesses
found by reasoning in which the block did something a user would call wrong, and DR-29 for a case
found by a top-level test. Each row gives the failing
case, its severity, the fix or the reason for none, and the test or run that covers it. A row whose
test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 7 28 25

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR-1
     - Two messages on one instrument one cycle apart. The second reads the row before the first
       has written it, writes back the old bid with its own ask, and the first update is lost.
     - high
     - The book forwards every in-flight row write to a later read of the same row, newest first,
       size writes included, with its slot and flag.
     - ``tbt_book_forward_back_to_back``, ``tbt_book_late_size``, ``tbt_book_forward_verdict_window``, ``top_forwarding``; the speculation model (``make model``)
   * - DR-2
     - A's copy of N fails while B's copy is buffered and N+1 arrives on both lines. Nothing
       releases the held copies of N+1 after the replay of N, so the channel goes stale or N+1 is
       delivered twice.
     - high
     - Every advance of the expected number, and every failure of the frame in flight, compares
       all held descriptors at once: the held copy of the expected number goes next, the other copy
       becomes its standby, and copies now behind are freed.
     - ``tbt_line_arb_held_copies_after_replay``, ``tbt_line_arb_model_a1_bad_winner_standby``; the arbitration model (``make model``); ``top_standby_replay``, ``top_throughput`` (standby replays at full line rate)
   * - DR-3
     - Risk fails pair p and writes it back to FLAT in the cycle in which the next message on p
       writes p's row. One RAM write port has two writers, so either the state or the prices are lost.
     - high
     - Trigger state, halt, action-in-flight and deadlines are per-pair flops with both slots. The RAM
       keeps only the leg mirrors, written at one fixed stage.
     - ``tbt_pair_lane_trigger_fsm`` and the lane checker's one-action-per-pair assertions
   * - DR-4
     - Two position writes in one cycle on a one-write table, and six refund writes after a bad frame
       in verify mode, which end long after two cycles.
     - high
     - Positions, tokens and snd_nxt change only when an order's FCS leaves or on a host adjust.
       Issued orders wait in a flop queue with their epoch, every check adds the matching valid
       entries, and a bad verdict clears their valid bits in one cycle.
     - ``tbt_order_tx_abort_on_wire``, ``tbt_order_tx_verify_wait``, ``tbt_risk_adjust_race``,
       ``tbt_risk_pair_buckets``, ``top_verify_mode``, and ``top_risk_verify_dr4`` (several queued
       two-leg orders in verify mode and a bad FCS, with positions and tokens read right after)
   * - DR-5
     - One quote triggers lanes 0 and 1, lane 0 fails risk and lane 1 passes. A gate that serves one
       action a cycle starts lane 1's order in cycle 27.
     - high
     - Each lane pre-checks its orders during the math. The gate resolves all lanes of a message in
       lane order in its two fixed cycles, and the first passing action starts on time.
     - ``tbt_risk_lanes_one_message``, ``tbt_risk_random_lanes``, ``top_risk_lanes``
   * - DR-6
     - The expected number is the last before the wrap and that frame is lost on both lines. Every
       later frame compares as behind and is dropped, with no gap event.
     - high
     - Sequence numbers are 32 bits inside the block and every compare is modular. The arbitration
       model uses 2-bit numbers so that wrap is exercised.
     - ``tbt_line_arb_sequence_wrap``; the arbitration model with 2-bit numbers (``make model``); ``top_seq_wrap``, ``top_throughput`` (wrap at full line rate)
   * - DR-7
     - A host confirm-fill for a pair whose speculative slot an open epoch has written is lost at the
       verdict, and the pair later times out into HALTED while it holds a position.
     - high
     - Host commands act on the per-pair flops, write both slots and enter the lane between messages.
     - ``tbt_pair_lane_trigger_fsm``; the speculation model (``make model``), ``top_risk_pair_commands``
   * - DR-8
     - A staged risk row (limits and position) is committed just after an order moved the position,
       so the old position comes back and a later order exceeds the limit.
     - high
     - The gate owns positions. The host changes one only by a signed adjust through the gate's update
       stage, and writes limits field by field.
     - ``tbt_risk_adjust_race``, ``tbt_book_limit_fanout``, ``top_risk_adjust_race``
   * - DR-9
     - A body commit lands while an order for the same instrument streams the old body, so the frame
       mixes two bodies under one checksum.
     - high
     - A body with its sum and parity is one 512-bit RAM word read in one access. Session headers are
       double-buffered and switch at a frame boundary.
     - ``tbt_order_tx_body_commit_race`` (frames checked by tshark)
   * - DR-10
     - A quiet channel holds an ahead frame for a long gap window while a busy channel's standby
       copies fill the buffer behind it, so the wrong channel goes stale.
     - medium
     - The replay buffer is paged with a free list, a freed frame returns its pages at once, and on a
       real overflow only the channel owning the oldest held ahead-frame has its gap declared early.
     - ``tbt_line_arb_long_gap_busy_channel``, ``tbt_line_arb_buffer_exhaustion_early_gap``, ``top_gap_early`` (early gap for the channel owning the oldest held frame only), ``top_gap_pages``
   * - DR-11
     - With a registered input, a CRC over a variable tail and then the broadcast, committed state is
       visible only in F+3 or F+4.
     - high
     - The verdict is formed in cycle F from CRC states prepared in F-1, registered once with its
       epoch, and every flag clears on the next edge.
     - ``tbt_rx_mac_fcs_every_tail``, ``tbt_rx_mac_predicted_end``, ``tbt_book_speculative_verdicts``, the line arbiter checker's F+1 assertion, ``top_rollback``
   * - DR-12
     - Two 16-byte messages put two price ends in one receive word. With one token a cycle, the
       second order starts in cycle 27.
     - medium
     - The 26-cycle figure is stated for templates whose price ends at message offset 7 or later. The
       extractor never loses a second token in one beat, and the specification states its latency.
     - ``tbt_msg_extract_dr12_two_prices_one_word``
   * - DR-13
     - Reset asserts while an order frame is on the port. The port falls to idles and the frame ends
       with neither a good FCS nor an abort.
     - medium
     - The transmit output register resets to error words, and idles follow the end of reset.
     - ``tbt_order_tx_reset_mid_order``, ``top_reset_mid``, ``top_reset_points`` (order cut one cycle after its start word, ports closed through reset release, idles after it)
   * - DR-14
     - A body or header word read for a frame has a parity error and the frame leaves with corrupt
       contents and a good FCS.
     - medium
     - The frame is aborted, the pair halted and an event raised.
     - ``tbt_order_tx_parity_abort``, ``tbt_order_tx_parity_inject``,
       ``tbt_order_tx_host_store_inject``, ``top_risk_parity_order``
   * - DR-15
     - The lines swap the lead, and the first copy of N+1 arrives on B while A's N is still live on
       the merged stream. N+1 waits, and its orders miss cycle 26.
     - medium
     - Both lines travel side by side on the merged stream in their own live contexts, so a
       winner of either line goes live at once whatever the other line carries (R-6).
     - ``tbt_line_arb_both_live_overlap``, ``tbt_line_arb_a12_other_line_live``,
       ``top_live_winner``, ``top_review_a12``, ``top_load_skew_1`` to ``top_load_skew_4``
   * - DR-16
     - A z of magnitude 128 or more cannot be represented in Q8.16, so the reported value cannot be
       within 2^-17 of it.
     - medium
     - No fix: the format is fixed. Decisions use the exact product. The reported z saturates and
       the event flags it.
     - ``tbt_pair_lane_exact_math``
   * - R-1
     - A 25GBASE-R sender aligns starts to 4 bytes, so at full rate about half the frames start in
       lane 4. A MAC that accepts lane 0 only drops them.
     - high
     - The receive MAC accepts starts in lanes 0 and 4. Words still pass on as received, with the
       byte mask and payload offset carrying the alignment.
     - ``tbt_rx_mac_fcs_every_tail`` and ``tbt_rx_mac_predicted_end`` (both start lanes), ``tbt_rx_mac_reset_lane4_frame``
   * - R-2
     - Message M1 makes lane 0 buy 60 of X (limit 100). M2 follows three cycles later and makes lane
       1 buy 60 of X. M2 sampled position and queue before M1's order was queued, so both pass.
     - high
     - Lanes hand the gate a position headroom. The gate also subtracts every leg order it passed
       after the lane's sample cycle.
     - ``tbt_risk_cross_message_position``, ``top_risk_limits``
   * - R-3
     - A's copy of 1000 has a corrupted sequence field and is held as far ahead. After a pause the gap
       expires and the expected number jumps to it, so every real frame after it is dropped as a
       duplicate.
     - high
     - Every held frame is freed at its own bad verdict, and a gap moves the expected number only to
       a held frame whose own verdict is good.
     - ``tbt_line_arb_corrupt_sequence_pause``, ``tbt_line_arb_model_a8_bad_ahead_freed``, ``tbt_line_arb_model_a9_gap_waits_pending``; the arbitration model
   * - R-4
     - The host moves a pair's leg to another instrument. The pair keeps the old instrument's position
       mirror, limits and prices, and an entry passes that breaks the new instrument's limit.
     - high
     - A slots commit in the book marks each moved leg in its lane, sends the slots to the risk gate,
       waits for its position mirrors to reload in order with order updates, fans out the limits,
       answers the host's write and then sends a refresh of the leg's prices before it takes the
       next request. The lane holds a pair while either leg is marked. The host writes the slots
       once.
     - ``tbt_book_remap_directed``, ``tbt_book_remap_random``, ``tbt_book_remap_reset``,
       ``tbt_pair_lane_remap``, ``tbt_risk_slot_commit_race``,
       ``top_risk_remap`` (a leg moved while both lines are loaded)
   * - R-5
     - Kill clears every valid bit while an order is on the wire. The order completes, but its
       position and snd_nxt are not committed, and the next host frame on that session reuses the
       sequence number.
     - high
     - Kill and heartbeat lapse drop only orders that have not started. The order on the wire
       finishes and commits its position, tokens and snd_nxt.
     - ``tbt_order_tx_kill_on_wire``; the speculation model, ``top_risk_kill``, ``top_risk_kill_sweep``, ``top_risk_heartbeat``, ``top_risk_heartbeat_sweep``
   * - R-6
     - Line A streams a long datagram of channel X when channel Y's next datagram arrives on B. Y
       waits for the whole frame, so its order starts about 200 cycles after its price on an idle
       port, against the fixed 26-cycle requirement.
     - high
     - The merged stream has three frame contexts (live A, live B and buffer). Epoch ids come from
       a pool of four with good and bad verdict masks, decisions carry dependency masks, and each
       pair keeps a committed and up to two speculative trigger-state versions (rows DR-17 to DR-21).
     - ``top_live_winner`` (both orders of the copies), ``top_live_same_cycle``,
       ``top_live_cross_pair``, ``top_live_full_load``, ``top_load_skew_1`` to ``top_load_skew_4``;
       the arbitration model of both lines live (``make model``)
   * - DR-17
     - 24-byte messages at full rate on both live lines, price at bytes 8 to 15 and sizes at 16 to
       23. Each line makes a price token and a size-only token every 3 cycles, 4 tokens for 3
       decision slots, so sizes are lost or written after their epoch id is reissued.
     - high
     - Sizes leave the decision path. Each message gives one size token, which reaches the book's
       own size array through a 16-entry skid and its own port. The size array keeps its own two
       slots, pointer, flag and writer id per row under the same rules as the prices, so a size may
       land before or after its price.
     - ``tbt_msg_extract_dr17_full_rate_sizes``, ``tbt_book_sizes``, ``top_review_dr17``
   * - DR-18
     - With the price ending at offset 7 or later, one context can put two price ends 8 bytes apart,
       and with the other line's price in the same cycle three live tokens need two slots.
     - high
     - The fixed latency holds for templates whose price ends at message offset 15 or later, and
       whose instrument, side and type end no later than the price. Tokens of other templates wait
       in their context's queue and take free cycles in order, with the latency the extractor
       section states.
     - ``tbt_msg_extract_dr18_late_second_price``, ``tbt_msg_extract_qualify_after_fields``,
       ``top_review_dr18``
   * - DR-19
     - Instrument I with limit 100 and position 90 is a leg of pairs in lanes 0 and 1. Messages on
       the two lines land together, both lanes sample 90 and both pass a buy of 10.
     - high
     - The gate subtracts every same-side quantity on the instrument that it passed after a lane's
       sample, from any message.
     - ``tbt_risk_two_lines`` (the actions in one cycle and in consecutive cycles),
       ``tbt_risk_cross_message_position``, ``top_review_dr19``
   * - DR-20
     - A verify-mode order at the queue head waits about 190 cycles for its frame while a cut-through
       order of another channel queues behind it and misses cycle 26.
     - high
     - The oldest ready order starts next, both legs of an action back to back, with the IPv4 ID
       and snd_nxt assigned at start. An order is ready when its dependency mask is empty or its
       channel is in cut-through mode.
     - ``tbt_order_tx_start_order``, ``tbt_order_tx_legs_back_to_back``,
       ``tbt_order_tx_verify_two_ids``, ``top_review_dr20``, ``top_live_verify_mixed``; the
       speculation model of both lines live
   * - DR-21
     - I has limit 100 and position +100. A queued sell of 50 is credited to a later buy of 50, the
       sell is then aborted and I reaches +150.
     - high
     - A queued order never gives credit. Queued buys count against the long limit and queued sells
       against the short limit, in the lanes' headroom and in the gate's subtraction.
     - ``tbt_pair_lane_queue_credit``, ``tbt_risk_no_credit``,
       ``top_risk_dr21`` (the sell on the wire, and the sell cancelled by a parity error),
       ``top_risk_dr21_channels`` (the sell cut by a bad FCS, the buy on another channel),
       ``top_review_dr21`` (the sell and the buy in frames of two channels, with a bad FCS and with
       a parity abort)
   * - DR-22
     - A long frame is delivered from a replay buffer while both lines are busy, so its id stays
       open for thousands of cycles. Cut-through orders that depend on it leave every 18 cycles and
       stand, the 16-entry table of standing orders fills, and the next such order waits and misses
       cycle 26.
     - high
     - Orders that stand while the table is full are kept by pair, as a mask of the ids each pair
       still waits for. A bad verdict halts those pairs after the table's, so no order waits for
       room.
     - ``tbt_order_tx_standing_full`` (20 orders on one open id, all started on time, 16 table
       halts and three pair halts), ``top_standing_full`` (20 orders on a 4,330-byte live frame,
       four kept by pair), deliberate test bug I11
   * - DR-23
     - Line B leads by a frame. A's late copy of N and B's N+1 of the same channel start in the same
       cycle, both with the sequence field in their second word. A went first, so B's N+1 was
       stored, won at its landing and was replayed, missing cycle 26.
     - medium
     - Both lines start tentative frames of one channel in the same cycle, as they already did one
       cycle apart, and the landings keep at most one.
     - ``tbt_line_arb_start_at_first_word``, ``tbt_line_arb_all_live_clean_lines``
   * - DR-24
     - A single-bit fault in an instrument entry's channel, session or slots. The book drops the
       instrument's price tokens and cannot tell the lanes which pairs to inhibit, so the pairs on
       that instrument keep trading on its last prices.
     - high
     - The entry keeps its channel, session and slots twice, each copy with its own parity bit. A
       token on an entry with one bad copy uses the other, is sent with ``inhibit`` set and raises
       EVT_PARITY, so exactly the instrument's pairs are inhibited until the entry is committed
       again. Two faults in one entry still drop the tokens (known issues).
     - ``tbt_book_route_copy``, ``top_book_route_copy``, deliberate test bug I6
   * - DR-25
     - A parity error in a risk gate slot row stops every pair, so one fault halts the whole book
       of pairs.
     - medium
     - Each slot row is kept twice. With one bad copy the gate goes on with the good one, raises
       EVT_PARITY and stops only the pairs the row names, until the book's next slot update of the
       instrument. Both copies bad still stop every pair (known issues).
     - ``tbt_risk_parity``, ``top_risk_slot_copy``, deliberate test bug I10
   * - DR-26
     - A quote that the band check drops still writes its sizes, because sizes take their own path
       and a size token carries no prices. The book then shows the old prices with the dropped
       quote's sizes.
     - medium
     - The extractor decides a message's size token only once its prices have landed and puts the
       prices on it. The size path checks them against its own copy of each entry's band, with
       parity, and a quote outside the band leaves the book unchanged, sizes included.
     - ``tbt_msg_extract_size_prices``, ``tbt_book_band_sizes``, ``tbt_book_band_commit``,
       ``tbt_book_band_copy_parity``, ``top_inhibit_band_sizes``, deliberate test bug I13
   * - DR-27
     - A slot commit's refresh waits for a cycle without a token, and a run of tokens on both lines
       and a replay has no bound, so neither has the answer to the host's write.
     - medium
     - The book raises ``book_ext_hold`` while an access waits, and the extractor then keeps
       waiting and buffer tokens off the port, so the access takes the first cycle that no live
       token takes. The book keeps the extractor's budget of two such cycles a stretch, and a
       commit starts only with both left, so its refresh is bounded by the end of the live frame
       that ends first (Host cycles in the book section). Live tokens never move.
     - ``tbt_book_host_bound``, ``tbt_book_host_budget``, ``tbt_msg_extract_hold_pairs_saturated``,
       ``top_remap_refresh``, ``top_host_live_tokens``
   * - DR-28
     - The host moves a leg to an instrument of another channel while a frame of its old channel is
       open. A decision can then need a third id in its mask, and the lane silently neither acts nor
       arms.
     - high
     - The lane holds the pair, with REMAP_WAIT in PAIR_STATUS, until the frames its versions and
       the old instrument depended on have closed, so no decision needs a third id. Each leg's
       remap mark shows in PAIR_STATUS too.
     - ``tbt_pair_lane_remap_hold``, ``top_remap_hold``, deliberate test bug I12
   * - DR-29
     - Both lines carry dense 16-byte quotes with their frame gaps apart. A BOOK_READ waits for an
       empty book pipeline until the stream ends, and a master that waits for each response
       cannot offer the kill meanwhile. A master that does not wait fills the four side slots of
       the control unit with HEARTBEAT writes, and its kill waits too. Orders keep starting for
       over a thousand cycles after the host wants to stop them.
     - high
     - An access that waits for a free datapath cycle gives up after HOST_WAIT_CYCLES (256)
       cycles on its unit's port, answers SLVERR and changes nothing, and a slot commit answers
       before its refresh. Every access is then answered within 266 cycles, and the last new /S/
       comes by ``o + 269`` from the kill's offer (risk gate section, Kill switch and heartbeat).
     - ``tbt_book_give_up_rows``, ``tbt_book_give_up_table``, ``tbt_book_give_up_budget``,
       ``tbt_book_commit_refresh_owed``, ``tbt_pair_lane_host_wait``, the seven ``top_wait_*``
       cases, ``top_bound_kill_book_read``, ``top_bound_kill_book_clear``,
       ``top_bound_kill_heartbeat``
