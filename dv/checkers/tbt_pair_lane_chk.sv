// Port and budget checks for every tbt_pair_lane
module tbt_pair_lane_chk
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned NUM_ROWS = NUM_PAIRS / NUM_LANES
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input tbt_host_req_t                              host_req,
    input tbt_host_rsp_t                              host_rsp,
    input logic                                       evt_valid,
    input logic                                       evt_ready,
    input tbt_event_t                                 evt,
    input logic                                       evt_drop,
    input logic                                       msg_take,
    input tbt_book_lane_t                             book_lane_msg,
    input tbt_remap_t                                 book_lane_remap,
    input logic                                       lane_time_parity,
    input tbt_lane_action_t                           lane_risk_action,
    input tbt_pos_read_t                              lane_risk_pos_rd,
    input tbt_risk_result_t                           risk_lane_result,
    input tbt_verdict_t                               arb_all_verdict,
    input tbt_order_entry_t   [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    input tbt_chan_status_t   [     NUM_CHANNELS-1:0] arb_all_chan_status,
    input tbt_lane_versions_t                         versions           [NUM_ROWS],
    input tbt_lane_ctx_t                              ctx_s12,
    input tbt_lane_leg_t      [                  1:0] legs_s2,
    input tbt_price_sel_e     [                  1:0] select_s2,
    input tbt_lane_update_t                           decision_update,
    input logic               [                  3:0] update_hit,
    input tbt_lane_chain_t    [                  2:0] update_result,
    input logic               [     NUM_CHANNELS-1:0] chan_blocked_s12
);

  function automatic logic queue_holds(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue,
                                       input logic [PAIR_W-1:0] pair);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
      found |= queue[entry].valid && (queue[entry].pair == pair);
    end
    return found;
  endfunction

  // Known control after reset
  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        host_rsp.ready,
        evt_valid,
        evt_drop,
        lane_risk_action.valid,
        lane_risk_pos_rd.valid,
        lane_time_parity
      }
  ));

  // Host port: one answer per request, one cycle long
  host_answer_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |-> host_req.valid);

  host_answer_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |=> !host_rsp.ready);

  // Host port: a request first shown in cycle s is answered by s + HOST_WAIT_CYCLES + 1, whatever
  // the traffic
  logic [$clog2(HOST_WAIT_CYCLES + 2)-1:0] host_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_age <= '0;
    end else if (host_req.valid && !host_rsp.ready) begin
      host_age <= host_age + 1'b1;
    end else begin
      host_age <= '0;
    end
  end

  host_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.valid && !host_rsp.ready |-> 32'(host_age) <= HOST_WAIT_CYCLES);

  // Event port holds its record until taken
  event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));

  // Budget: an action leaves exactly LAT_LANE cycles after its message entered
  action_on_budget :
  assert property (@(posedge clk) disable iff (!rst_n) lane_risk_action.valid |-> $past(
      msg_take, LAT_LANE
  ));

  // Position read in cycle 18 of a message that entered in cycle 8
  position_read_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) lane_risk_pos_rd.valid |-> $past(
      msg_take, 10
  ));

  // A refresh record never decides
  no_action_from_refresh :
  assert property (@(posedge clk) disable iff (!rst_n) lane_risk_action.valid |-> !$past(
      msg_take && book_lane_msg.refresh, LAT_LANE
  ));

  // A leg whose selected side was zero in cycle 10 neither acts nor arms in cycle 20
  logic absent_s2;

  always_comb begin
    absent_s2 = 1'b0;
    for (int leg = 0; leg < 2; leg++) begin
      absent_s2 |= (select_s2[leg] != PRICE_SEL_ASK) && (legs_s2[leg].bid == '0);
      absent_s2 |= (select_s2[leg] != PRICE_SEL_BID) && (legs_s2[leg].ask == '0);
    end
  end

  no_decision_on_absent_leg :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_update.op.kind inside {OP_ACT, OP_ARM} |-> !$past(absent_s2, 10));

  // A remapped leg holds its pair from the next decision on
  no_action_after_remap :
  assert property (@(posedge clk) disable iff (!rst_n) lane_risk_action.valid |-> !($past(
      book_lane_remap.valid, 2
  ) && ($past(
      book_lane_remap.row, 2
  ) == lane_risk_action.pair[PAIR_W-1:LANE_W])));

  // Both legs of an action belong to one decision
  action_leg_a_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_risk_action.valid |-> lane_risk_action.leg[0].valid
          && (lane_risk_action.action != ACT_NONE) && !lane_risk_action.shadow);

  // At most one action per pair in flight: the risk result comes two cycles later, and the
  // decision in that cycle still sees the action in flight. Only a bad verdict on the first
  // action's mask frees the pair earlier.
  typedef struct packed {
    logic              valid;
    logic [PAIR_W-1:0] pair;
    tbt_emask_t        dep;
  } recent_t;

  recent_t recent[3];

  function automatic recent_t recent_verdict(input recent_t entry, input tbt_verdict_t verdict);
    recent_t next;
    next = entry;
    if ((entry.dep & verdict.bad) != '0) begin
      next.valid = 1'b0;
    end
    next.dep = entry.dep & ~verdict.good;
    return next;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent[0] <= '0;
      recent[1] <= '0;
      recent[2] <= '0;
    end else begin
      recent[0] <= recent_verdict(
          '{
              valid: lane_risk_action.valid,
              pair: lane_risk_action.pair,
              dep: lane_risk_action.dep
          },
          arb_all_verdict
      );
      recent[1] <= recent_verdict(recent[0], arb_all_verdict);
      recent[2] <= recent_verdict(recent[1], arb_all_verdict);
    end
  end

  one_action_per_pair :
  assert property (@(posedge clk) disable iff (!rst_n) lane_risk_action.valid |-> !(
      (recent[0].valid && (recent[0].pair == lane_risk_action.pair))
      || (recent[1].valid && (recent[1].pair == lane_risk_action.pair))
      || (recent[2].valid && (recent[2].pair == lane_risk_action.pair))));

  // A decision depends on at most two frames, one per channel of the pair's legs
  action_dep_two_ids :
  assert property (@(posedge clk) disable iff (!rst_n) lane_risk_action.valid |-> $countones(
      lane_risk_action.dep
  ) <= 2);

  // Versions: at most two speculative ones, none with an empty mask, the older strictly inside
  // the newer, and no mask of more than two ids
  function automatic logic versions_nested(input tbt_lane_versions_t entry);
    logic ok;
    ok = entry.count <= 2'd2;
    if (entry.count >= 2'd1) begin
      ok &= (entry.mask[1] != '0) && ($countones(entry.mask[1]) <= 2);
    end
    if (entry.count == 2'd2) begin
      ok &= ((entry.mask[1] & ~entry.mask[2]) == '0) && (entry.mask[1] != entry.mask[2])
          && ($countones(entry.mask[2]) <= 2);
    end
    return ok;
  endfunction

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    versions_nested_row :
    assert property (@(posedge clk) disable iff (!rst_n) versions_nested(versions[r]));
  end

  // No decision for a pair while an order of its last action is queued, built or on the wire
  no_action_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n) lane_risk_action.valid |-> !queue_holds(
      $past(ord_all_queue), lane_risk_action.pair
  ));

  // A verdict and a risk result carry known fields, and the verdict's masks never share a bit
  verdict_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      arb_all_verdict
  ) && ((arb_all_verdict.good & arb_all_verdict.bad) == '0));

  risk_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) risk_lane_result.valid |-> !$isunknown(
      risk_lane_result
  ));

  // Every update that writes a cooldown deadline clears the armed flag. The decision's cooldown
  // compare is taken on the deadlines of the cycle before, and it is safe only because a version
  // whose deadline was written in that cycle is disarmed and cannot enter.
  function automatic logic cooldown_disarms(input tbt_lane_chain_t chain);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      if ((k <= int'(chain.versions.count))
          && ((chain.deadline_from[k] == DEADLINE_DECIDE)
              || (chain.deadline_from[k] == DEADLINE_HOST))
          && (chain.versions.value[k].state == PAIR_FLAT)
          && chain.versions.value[k].deadline_active) begin
        ok &= !chain.versions.value[k].armed;
      end
    end
    return ok;
  endfunction

  for (genvar u = 0; u < 3; u++) begin : g_update
    cooldown_write_disarms :
    assert property (@(posedge clk) disable iff (!rst_n) update_hit[u] |-> cooldown_disarms(
        update_result[u]
    ));
  end

  // The lane assumes no more of a gap bit than a known value in every cycle. It registers the
  // status every cycle and keeps nothing of it, so a gap shown for a single cycle holds back the
  // decisions of exactly the next cycle and is never missed.
  logic [NUM_CHANNELS-1:0] gap_now;
  logic [NUM_CHANNELS-1:0] gap_q;
  logic [NUM_CHANNELS-1:0] blocked_now;
  logic [NUM_CHANNELS-1:0] blocked_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gap_now[c]     = arb_all_chan_status[c].gap;
      blocked_now[c] = arb_all_chan_status[c].stale || arb_all_chan_status[c].gap;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q     <= '0;
      blocked_q <= '0;
    end else begin
      gap_q     <= gap_now;
      blocked_q <= blocked_now;
    end
  end

  gap_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(gap_now));

  gap_holds_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_s12.valid && (decision_update.op.kind == OP_ACT) |-> !gap_q[ctx_s12.channel_a]
          && !gap_q[ctx_s12.channel_b]);

  // The decision sees the status of exactly the cycle before and nothing older, so a one-cycle
  // gap holds back the decisions of the next cycle only and is released in the cycle after
  decision_status_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) chan_blocked_s12 == blocked_q);

endmodule

bind tbt_pair_lane tbt_pair_lane_chk #(
    .NUM_ROWS(NUM_ROWS)
) u_pair_lane_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .host_req           (host_req),
    .host_rsp           (host_rsp),
    .evt_valid          (evt_valid),
    .evt_ready          (evt_ready),
    .evt                (evt),
    .evt_drop           (evt_drop),
    .msg_take           (msg_take),
    .book_lane_msg      (book_lane_msg),
    .book_lane_remap    (book_lane_remap),
    .lane_time_parity   (lane_time_parity),
    .lane_risk_action   (lane_risk_action),
    .lane_risk_pos_rd   (lane_risk_pos_rd),
    .risk_lane_result   (risk_lane_result),
    .arb_all_verdict    (arb_all_verdict),
    .ord_all_queue      (ord_all_queue),
    .arb_all_chan_status(arb_all_chan_status),
    .versions           (u_fsm.pair_ver),
    .ctx_s12            (u_fsm.ctx_s12),
    .legs_s2            (legs_s2),
    .select_s2          (select_s2),
    .decision_update    (u_fsm.decision_update),
    .update_hit         (u_fsm.update_hit),
    .update_result      (u_fsm.update_result),
    .chan_blocked_s12   (u_fsm.u_decide.chan_blocked_s12)
);

// Rollback: an open write leaves the committed slot of its leg and the other leg as its read saw
// them, a bad verdict on a leg's open writer drops the flag and keeps the pointer, and a bad
// verdict drops every version that holds a bad id and leaves the older ones in place
module tbt_pair_lane_rollback_chk
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned NUM_ROWS = NUM_PAIRS / NUM_LANES
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input tbt_verdict_t                                        arb_all_verdict,
    input logic               [NUM_ROWS-1:0][1:0]              mirror_committed,
    input logic               [NUM_ROWS-1:0][1:0]              mirror_flag,
    input logic               [NUM_ROWS-1:0][1:0][EPOCH_W-1:0] mirror_writer,
    input logic                                                mirror_write,
    input logic                                                write_open_s1,
    input logic                                                refresh_s1,
    input logic               [NUM_ROWS-1:0]                   row_hit_s1,
    input tbt_leg_e                                            leg_s1,
    input logic               [         1:0]                   committed_now_s1,
    input tbt_lane_mirror_t                                    word_s1,
    input tbt_lane_mirror_t                                    mirror_write_data,
    input tbt_lane_versions_t                                  versions         [NUM_ROWS]
);

  logic own_slot;

  assign own_slot = committed_now_s1[leg_s1];

  rollback_open_write_keeps_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      mirror_write && write_open_s1 && !refresh_s1 |->
      mirror_write_data[own_slot][leg_s1] == word_s1[own_slot][leg_s1]
      && mirror_write_data[0][!leg_s1] == word_s1[0][!leg_s1]
      && mirror_write_data[1][!leg_s1] == word_s1[1][!leg_s1]);

  // Verdict of the cycle before
  tbt_emask_t bad_q;
  logic       no_good_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bad_q     <= '0;
      no_good_q <= 1'b0;
    end else begin
      bad_q     <= arb_all_verdict.bad;
      no_good_q <= arb_all_verdict.good == '0;
    end
  end

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    for (genvar leg = 0; leg < 2; leg++) begin : g_leg
      logic rolled_back;
      logic rolled_back_q;
      logic committed_q;

      assign rolled_back = mirror_flag[r][leg] && arb_all_verdict.bad[mirror_writer[r][leg]]
          && !(mirror_write && write_open_s1 && row_hit_s1[r] && (leg_s1 == tbt_leg_e'(leg)));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rolled_back_q <= 1'b0;
        end else begin
          rolled_back_q <= rolled_back;
        end
      end

      always_ff @(posedge clk) committed_q <= mirror_committed[r][leg];

      rollback_bad_keeps_pointer :
      assert property (@(posedge clk) disable iff (!rst_n)
          rolled_back_q |-> !mirror_flag[r][leg] && (mirror_committed[r][leg] == committed_q));
    end

    logic               [1:0] kept;
    logic               [1:0] kept_q;
    tbt_lane_versions_t       versions_q;

    assign kept = newest_kept(
        versions[r].count, versions[r].mask[NUM_VERSIONS-1:1], arb_all_verdict.bad
    );

    always_ff @(posedge clk) begin
      kept_q     <= kept;
      versions_q <= versions[r];
    end

    rollback_drops_bad_versions :
    assert property (@(posedge clk) disable iff (!rst_n)
        (versions[r].count < 2'd1 || (versions[r].mask[1] & bad_q) == '0)
        && (versions[r].count < 2'd2 || (versions[r].mask[2] & bad_q) == '0));

    rollback_keeps_clean_versions :
    assert property (@(posedge clk) disable iff (!rst_n)
        no_good_q |-> versions[r].count >= kept_q
        && (kept_q < 2'd1 || versions[r].mask[1] == versions_q.mask[1])
        && (kept_q < 2'd2 || versions[r].mask[2] == versions_q.mask[2]));
  end

endmodule

bind tbt_pair_lane tbt_pair_lane_rollback_chk #(
    .NUM_ROWS(NUM_ROWS)
) u_pair_lane_rollback_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .arb_all_verdict  (arb_all_verdict),
    .mirror_committed (mirror_committed),
    .mirror_flag      (mirror_flag),
    .mirror_writer    (mirror_writer),
    .mirror_write     (mirror_write),
    .write_open_s1    (u_mirror.write_open_s1),
    .refresh_s1       (refresh_s1),
    .row_hit_s1       (row_hit_s1),
    .leg_s1           (msg_s1.slot.leg),
    .committed_now_s1 (committed_now_s1),
    .word_s1          (u_mirror.word_s1),
    .mirror_write_data(mirror_write_data),
    .versions         (u_fsm.pair_ver)
);
