// Bound checks of tbt_risk: budget, verdict masks, legs together, queue space, kill, counts
module tbt_risk_chk
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned NUM_PAIRS       = tbt_pkg::NUM_PAIRS,
    parameter int unsigned NUM_LANES       = tbt_pkg::NUM_LANES
) (
    input logic                               clk,
    input logic                               rst_n,
    input tbt_host_req_t                      host_req,
    input tbt_host_rsp_t                      host_rsp,
    input tbt_event_t                         evt,
    input logic                               evt_valid,
    input logic                               evt_ready,
    input tbt_verdict_t                       arb_all_verdict,
    input tbt_chan_status_t [ NUM_CHANNELS-1:0] arb_all_chan_status,
    input tbt_lane_action_t [  NUM_LANES-1:0] lane_risk_action,
    input logic             [  QUEUE_IDX_W:0] ord_risk_free,
    input tbt_risk_result_t [  NUM_LANES-1:0] risk_lane_result,
    input tbt_order_entry_t [2*NUM_LANES-1:0] risk_ord_push,
    input logic                               risk_ord_kill,
    input tbt_order_done_t                    ord_risk_done,
    input tbt_slot_upd_t                      book_risk_slot_upd,
    input logic                               risk_book_slot_done,
    input tbt_risk_stat_t                     risk_time_stat,
    input logic             [           15:0] global_level,
    input logic             [           15:0] global_depth,
    input logic                               host_write,
    input logic                               lapse_event,
    input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    input logic             [    NUM_PAIRS-1:0] slot_stopped
);

  logic [2*NUM_LANES-1:0] push_valid;
  logic [2*NUM_LANES-1:0] push_kept;

  // A push whose mask meets this cycle's bad mask never reaches the queue
  always_comb begin
    for (int slot = 0; slot < 2 * NUM_LANES; slot++) begin
      push_valid[slot] = risk_ord_push[slot].valid;
      push_kept[slot] = risk_ord_push[slot].valid
          && (risk_ord_push[slot].dep & arb_all_verdict.bad) == '0;
    end
  end

  logic [NUM_CHANNELS-1:0] verify_seen;

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      verify_seen[channel] <= arb_all_chan_status[channel].verify_mode;
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane

    // Budget: a result answers the lane's action of LAT_RISK cycles before
    result_budget :
    assert property (@(posedge clk) disable iff (!rst_n) risk_lane_result[lane].valid |-> $past(
        lane_risk_action[lane].valid, LAT_RISK
    ) && risk_lane_result[lane].row == $past(
        lane_risk_action[lane].pair[PAIR_W-1:LANE_W], LAT_RISK
    ));

    // Both legs of an action go or neither, each with its replay mark
    for (genvar leg = 0; leg < 2; leg++) begin : g_leg
      push_with_pass :
      assert property (@(posedge clk) disable iff (!rst_n)
          risk_ord_push[2*lane+leg].valid |-> risk_lane_result[lane].valid && risk_lane_result[lane].pass);

      legs_together :
      assert property (@(posedge clk) disable iff (!rst_n)
          risk_lane_result[lane].valid && risk_lane_result[lane].pass
              |-> risk_ord_push[2*lane+leg].valid == $past(
          lane_risk_action[lane].leg[leg].valid, LAT_RISK
      ));

      push_replay :
      assert property (@(posedge clk) disable iff (!rst_n)
          risk_ord_push[2*lane+leg].valid |-> risk_ord_push[2*lane+leg].replay == $past(
          lane_risk_action[lane].replay, LAT_RISK
      ));
    end

    // Squash on a bad verdict in either cycle, good bits cleared from the mask
    logic       valid_first;
    logic       valid_second;
    tbt_emask_t dep_first;
    tbt_emask_t dep_second;
    logic       hit_first;
    logic       hit_second;

    always_ff @(posedge clk) begin
      valid_first  <= lane_risk_action[lane].valid;
      dep_first    <= lane_risk_action[lane].dep & ~arb_all_verdict.good;
      hit_first    <= (lane_risk_action[lane].dep & arb_all_verdict.bad) != '0;
      valid_second <= valid_first;
      dep_second   <= dep_first & ~arb_all_verdict.good;
      hit_second   <= hit_first || (dep_first & arb_all_verdict.bad) != '0;
    end

    squash_on_bad :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_second && hit_second |-> !risk_lane_result[lane].valid);

    result_dep :
    assert property (@(posedge clk) disable iff (!rst_n) risk_lane_result[lane].valid |->
        risk_lane_result[lane].dep == dep_second);

    last_leg_marked :
    assert property (@(posedge clk) disable iff (!rst_n) risk_ord_push[2*lane].valid |->
        risk_ord_push[2*lane].last_leg == !risk_ord_push[2*lane+1].valid);

    last_leg_b :
    assert property (@(posedge clk) disable iff (!rst_n)
        risk_ord_push[2*lane+1].valid |-> risk_ord_push[2*lane+1].last_leg);

    for (genvar leg = 0; leg < 2; leg++) begin : g_copy
      push_copied :
      assert property (@(posedge clk) disable iff (!rst_n) risk_ord_push[2*lane+leg].valid |->
          risk_ord_push[2*lane+leg].dep == risk_lane_result[lane].dep
          && risk_ord_push[2*lane+leg].early == $past(lane_risk_action[lane].early, LAT_RISK)
          && risk_ord_push[2*lane+leg].epoch == $past(lane_risk_action[lane].epoch, LAT_RISK)
          && risk_ord_push[2*lane+leg].channel == $past(lane_risk_action[lane].channel, LAT_RISK)
          && risk_ord_push[2*lane+leg].verify == verify_seen[risk_ord_push[2*lane+leg].channel]
          && !risk_ord_push[2*lane+leg].started);
    end

    fail_has_reason :
    assert property (@(posedge clk) disable iff (!rst_n)
        risk_lane_result[lane].valid |-> risk_lane_result[lane].pass == (risk_lane_result[lane].reason == '0));
  end

  // Pushes fit in the queue space sampled two cycles before, less the pushes
  // since that reached the queue
  queue_space :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid != '0 |-> $countones(
      push_valid
  ) + $past(
      $countones(push_kept)
  ) + $past(
      $countones(push_kept), 2
  ) <= $past(
      ord_risk_free, 2
  ));

  // Error counts match the results shown a cycle earlier
  for (genvar reason_bit = 0; reason_bit < NUM_RISK_REASONS; reason_bit++) begin : g_stat
    logic [LANE_W:0] failing;
    logic [LANE_W:0] failing_q;

    always_comb begin
      failing = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        failing += (LANE_W + 1)'(risk_lane_result[lane].valid && !risk_lane_result[lane].pass
            && risk_lane_result[lane].reason[reason_bit]);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        failing_q <= '0;
      end else begin
        failing_q <= failing;
      end
    end

    fails_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        risk_time_stat.fails[reason_bit] == failing_q);
  end

  // One answer for each slot update, and none without one
  logic slot_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_outstanding <= 1'b0;
    end else if (book_risk_slot_upd.valid) begin
      slot_outstanding <= 1'b1;
    end else if (risk_book_slot_done) begin
      slot_outstanding <= 1'b0;
    end
  end

  slot_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) risk_book_slot_done |-> slot_outstanding);

  slot_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_risk_slot_upd.valid |-> !slot_outstanding || risk_book_slot_done);

  // Answer cycle: the update stage takes a slot update in the first cycle after
  // it with no order done (t), and the answer pulses in t+3 and in no other cycle
  logic       slot_waiting;
  logic       slot_taken;
  logic [2:0] slot_taken_q;

  assign slot_taken = slot_waiting && !(ord_risk_done.valid && !ord_risk_done.aborted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_waiting <= 1'b0;
      slot_taken_q <= '0;
    end else begin
      slot_waiting <= book_risk_slot_upd.valid || (slot_waiting && !slot_taken);
      slot_taken_q <= {slot_taken_q[1:0], slot_taken};
    end
  end

  slot_done_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) risk_book_slot_done == slot_taken_q[2]);

  // Kill and heartbeat lapse stop every new order
  no_push_when_killed :
  assert property (@(posedge clk) disable iff (!rst_n) risk_ord_kill |-> push_valid == '0);

  // One pending action a pair: when a lane keeps one action of a pair in flight (none in the two
  // cycles before, none while ord_all_queue lists the pair), the legs the gate pushes for it find
  // the pair unlisted
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_pending
    logic acted_q;
    logic acted_2q;
    logic alone;
    logic alone_q;
    logic alone_2q;
    logic [PAIR_W-1:0] pair_q;
    logic [PAIR_W-1:0] pair_2q;

    function automatic logic pair_listed(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue,
                                         input logic [PAIR_W-1:0] pair);
      logic found;
      found = 1'b0;
      for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
        found |= queue[i].valid && queue[i].pair == pair;
      end
      return found;
    endfunction

    assign alone = lane_risk_action[lane].valid
        && !(acted_q && pair_q == lane_risk_action[lane].pair)
        && !(acted_2q && pair_2q == lane_risk_action[lane].pair)
        && !pair_listed(ord_all_queue, lane_risk_action[lane].pair);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acted_q  <= 1'b0;
        acted_2q <= 1'b0;
        alone_q  <= 1'b0;
        alone_2q <= 1'b0;
        pair_q   <= '0;
        pair_2q  <= '0;
      end else begin
        acted_q  <= lane_risk_action[lane].valid;
        acted_2q <= acted_q;
        alone_q  <= alone;
        alone_2q <= alone_q;
        pair_q   <= lane_risk_action[lane].pair;
        pair_2q  <= pair_q;
      end
    end

    one_pending_pair :
    assert property (@(posedge clk) disable iff (!rst_n)
        risk_ord_push[2*lane].valid && alone_2q |-> !pair_listed(
        ord_all_queue, risk_ord_push[2*lane].pair
    ));
  end

  // Stop bound: risk_ord_kill is high two cycles after the window takes a write that sets the
  // kill switch (w+2), and two cycles after the heartbeat count reaches the window (h+W+3)
  kill_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_write && host_req.addr == '0 && host_req.wdata[0] |-> ##2 risk_ord_kill);

  lapse_stop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lapse_event |-> ##2 risk_ord_kill);

  bucket_within_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> global_level <= $past(
      global_depth
  ));

  host_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |-> host_req.valid);

  event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {evt_valid, host_rsp.ready, push_valid, risk_ord_kill}
  ));

  // A slot update lifts the slot row stop of every pair its new slots name
  logic [NUM_PAIRS-1:0] slot_named;
  logic                 slot_in_range;

  always_ff @(posedge clk) begin
    if (book_risk_slot_upd.valid) begin
      slot_in_range <= 32'(book_risk_slot_upd.instrument) < NUM_INSTRUMENTS;
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        slot_named[pair] <= book_risk_slot_upd.slots[pair%NUM_LANES].valid
            && 32'(book_risk_slot_upd.slots[pair%NUM_LANES].row) == pair / NUM_LANES;
      end
    end
  end

  slot_update_lifts_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      risk_book_slot_done && slot_in_range |-> (slot_named & slot_stopped) == '0);

endmodule

bind tbt_risk tbt_risk_chk #(
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
    .NUM_PAIRS      (NUM_PAIRS),
    .NUM_LANES      (NUM_LANES)
) u_tbt_risk_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .host_req           (host_req),
    .host_rsp           (host_rsp),
    .evt                (evt),
    .evt_valid          (evt_valid),
    .evt_ready          (evt_ready),
    .arb_all_verdict    (arb_all_verdict),
    .arb_all_chan_status(arb_all_chan_status),
    .lane_risk_action   (lane_risk_action),
    .ord_risk_free      (ord_risk_free),
    .risk_lane_result   (risk_lane_result),
    .risk_ord_push      (risk_ord_push),
    .risk_ord_kill      (risk_ord_kill),
    .ord_risk_done      (ord_risk_done),
    .book_risk_slot_upd (book_risk_slot_upd),
    .risk_book_slot_done(risk_book_slot_done),
    .risk_time_stat     (risk_time_stat),
    .global_level       (global_level),
    .global_depth       (u_host.global_depth),
    .host_write         (u_host.host_write),
    .lapse_event        (u_host.lapse_event),
    .ord_all_queue      (ord_all_queue),
    .slot_stopped       (u_host.u_pos.slot_stopped)
);

// Rollback: a done order that was aborted, or no done at all, takes no token and writes no
// position, slot row or lane mirror, so a bad frame's orders leave the gate's state alone
module tbt_risk_rollback_chk
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_PAIRS_P = tbt_pkg::NUM_PAIRS
) (
    input logic                  clk,
    input logic                  rst_n,
    input tbt_host_req_t         host_req,
    input tbt_order_done_t       ord_risk_done,
    input tbt_slot_upd_t         book_risk_slot_upd,
    input logic           [15:0] global_level,
    input logic           [15:0] global_depth,
    input logic           [ 7:0] pair_level      [NUM_PAIRS_P],
    input logic           [24:0] pair_row        [NUM_PAIRS_P],
    input logic                  host_idle,
    input logic                  slot_pending,
    input logic                  update_valid,
    input logic                  write_valid,
    input logic                  table_write
);

  logic done_kept;
  logic quiet;
  logic stage_idle;
  logic [7:0] pair_level_q[NUM_PAIRS_P];
  logic pair_fell;

  assign done_kept = ord_risk_done.valid && !ord_risk_done.aborted;
  assign quiet = !done_kept && !host_req.valid && !book_risk_slot_upd.valid;
  assign stage_idle = host_idle && !slot_pending && !update_valid && !write_valid;

  // A pair level below its value a cycle ago and not at the pair's depth
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
      pair_level_q[pair] <= pair_level[pair];
    end
  end

  always_comb begin
    pair_fell = 1'b0;
    for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
      pair_fell |= pair_level[pair] < pair_level_q[pair]
          && pair_level[pair] != pair_row[pair][23:16];
    end
  end

  rollback_global_no_charge :
  assert property (@(posedge clk) disable iff (!rst_n)
      !done_kept |=> global_level >= $past(global_level) || global_level == global_depth);

  rollback_pair_no_charge :
  assert property (@(posedge clk) disable iff (!rst_n) !done_kept |=> !pair_fell);

  rollback_stage_stays_idle :
  assert property (@(posedge clk) disable iff (!rst_n) stage_idle && quiet |=> stage_idle);

  rollback_no_table_write :
  assert property (@(posedge clk) disable iff (!rst_n) stage_idle |-> !table_write);

endmodule

bind tbt_risk_host tbt_risk_rollback_chk #(
    .NUM_PAIRS_P(NUM_PAIRS)
) u_tbt_risk_rollback_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .host_req          (host_req),
    .ord_risk_done     (ord_risk_done),
    .book_risk_slot_upd(book_risk_slot_upd),
    .global_level      (global_level),
    .global_depth      (global_depth),
    .pair_level        (pair_level),
    .pair_row          (u_bucket.pair_row),
    .host_idle         (state == HOST_IDLE),
    .slot_pending      (u_pos.slot_pending),
    .update_valid      (u_pos.u1_valid),
    .write_valid       (u_pos.u2_valid),
    .table_write       (u_pos.pos_we || u_pos.slot_we || u_pos.mirror_we_any)
);

// Event queues: the codes of one cycle enter in order while there is room, the code queue's
// count follows its pushes and pops, and every raised event is queued or counted on evt_drop
module tbt_risk_evt_chk
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_LANES = tbt_pkg::NUM_LANES
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [NUM_LANES-1:0] queue_push,
    input logic [NUM_LANES-1:0] queue_push_ready,
    input logic [NUM_LANES-1:0] queue_pop_valid,
    input logic [          2:0] code_raised,
    input logic [          2:0] code_push,
    input logic [          2:0] code_count,
    input logic                 code_pop,
    input tbt_event_t           evt,
    input logic                 evt_valid,
    input logic                 evt_ready,
    input tbt_unit_drop_t       evt_drop
);

  localparam int unsigned CODE_DEPTH = 4;

  int code_room;
  int code_taken;
  int refused;

  assign code_room  = CODE_DEPTH - int'(code_count);
  assign code_taken = ($countones(code_raised) < code_room) ? $countones(code_raised) : code_room;
  assign refused    = $countones(queue_push & ~queue_push_ready) + $countones(code_raised & ~code_push);

  code_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) code_count <= 3'(CODE_DEPTH));

  code_push_raised :
  assert property (@(posedge clk) disable iff (!rst_n) (code_push & ~code_raised) == '0);

  code_push_while_room :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(code_push) == code_taken);

  // A code refused for want of room is never passed over by one behind it
  for (genvar code = 1; code < 3; code++) begin : g_order
    code_push_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        code_push[code] |-> (code_raised[code-1:0] & ~code_push[code-1:0]) == '0);
  end

  code_count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> code_count == $past(
      code_count + 3'($countones(code_push)) - 3'(code_pop)
  ));

  code_pop_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_pop |-> code_count != '0 && evt_valid && evt_ready && queue_pop_valid == '0);

  code_shown_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_count != '0 && queue_pop_valid == '0 |-> evt_valid && code_pop == evt_ready);

  code_event_fields :
  assert property (@(posedge clk) disable iff (!rst_n) code_pop |-> evt.unit == UNIT_RISK
      && evt.flags == '0 && evt.id == '0 && evt.aux == '0 && evt.data0 == '0 && evt.data1 == '0
      && (evt.code == EVT_PARITY || evt.code == EVT_HEARTBEAT_LAPSE || evt.code == EVT_KILL));

  drops_counted :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> 32'(evt_drop) == $past(refused));

endmodule

bind tbt_risk_evt tbt_risk_evt_chk #(
    .NUM_LANES(NUM_LANES)
) u_tbt_risk_evt_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .queue_push      (queue_push),
    .queue_push_ready(queue_push_ready),
    .queue_pop_valid (queue_pop_valid),
    .code_raised     (code_raised),
    .code_push       (code_push),
    .code_count      (code_count),
    .code_pop        (code_pop),
    .evt             (evt),
    .evt_valid       (evt_valid),
    .evt_ready       (evt_ready),
    .evt_drop        (evt_drop)
);
