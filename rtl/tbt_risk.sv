// Pre-trade risk gate. The lanes' actions of one message are resolved in lane
// order in two cycles: the first sums the legs that the lanes' position samples
// could not see and reads the buckets, the second checks every lane against
// every combination of lower lanes passing and picks the real one by a short
// mux chain. Passing legs go to the order queue in lane order, leg A first.
module tbt_risk
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned NUM_LANES       = tbt_pkg::NUM_LANES
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  tbt_host_req_t                            host_req,
    output tbt_host_rsp_t                            host_rsp,
    output tbt_event_t                               evt,
    output logic                                     evt_valid,
    input  logic                                     evt_ready,
    output logic                                     evt_drop,
    input  tbt_verdict_t                             arb_all_verdict,
    input  tbt_chan_status_t [     NUM_CHANNELS-1:0] arb_all_chan_status,
    input  tbt_lane_action_t [        NUM_LANES-1:0] lane_risk_action,
    input  tbt_pos_read_t    [        NUM_LANES-1:0] lane_risk_pos_rd,
    input  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    input  tbt_order_done_t                          ord_risk_done,
    input  logic             [        QUEUE_IDX_W:0] ord_risk_free,
    output tbt_risk_result_t [        NUM_LANES-1:0] risk_lane_result,
    output tbt_pos_pair_t    [        NUM_LANES-1:0] risk_lane_pos,
    output tbt_order_entry_t [      2*NUM_LANES-1:0] risk_ord_push,
    output logic                                     risk_ord_kill
);

  localparam int unsigned NUM_LEGS = 2 * NUM_LANES;
  localparam int unsigned HISTORY = 3;
  localparam int unsigned SUM_W = QTY_W + 6;
  localparam int unsigned PAIR_LEVEL_W = 8;
  localparam int unsigned GLOBAL_LEVEL_W = 16;

  // Host-set state, defined in the host section
  logic [     NUM_LANES-1:0]             taken;
  logic [     NUM_LANES-1:0][PAIR_W-1:0] taken_pair;
  logic                                  kill_switch;
  logic                                  heartbeat_lapse;
  logic                                  parity_fault;
  logic [GLOBAL_LEVEL_W-1:0]             global_level;
  logic [  PAIR_LEVEL_W-1:0]             pair_level      [NUM_PAIRS];

  logic                                  bad_now;
  assign bad_now = arb_all_verdict.valid && !arb_all_verdict.good;

  function automatic logic signed [SUM_W-1:0] signed_qty(input tbt_order_side_e side,
                                                         input logic [QTY_W-1:0] qty);
    return (side == ORDER_BUY) ? SUM_W'(qty) : -SUM_W'(qty);
  endfunction

  // Legs of one lane matching the instrument of another lane's leg
  function automatic logic signed [SUM_W-1:0] lane_match_sum(input tbt_leg_order_t [1:0] legs,
                                                             input logic [INST_W-1:0] instrument);
    logic signed [SUM_W-1:0] sum;
    sum = '0;
    for (int leg = 0; leg < 2; leg++) begin
      if (legs[leg].valid && legs[leg].instrument == instrument) begin
        sum += signed_qty(legs[leg].side, legs[leg].qty);
      end
    end
    return sum;
  endfunction

  // A quantity seen from the leg's side: positive uses room for a buy
  function automatic logic signed [SUM_W-1:0] directed(input tbt_order_side_e side,
                                                       input logic signed [SUM_W-1:0] value);
    return (side == ORDER_BUY) ? value : -value;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle 20: sums of older pushes, bucket reads

  // Pushes of this and the two previous cycles
  tbt_order_entry_t [  HISTORY-1:0][NUM_LEGS-1:0]                           push_history;

  logic             [NUM_LANES-1:0]                                         a_active;
  logic signed      [NUM_LANES-1:0][         1:0][    SUM_W-1:0]            a_history_sum;
  logic             [NUM_LANES-1:0]                                         a_pair_ok;
  logic signed      [NUM_LANES-1:0][         1:0][    SUM_W-1:0]            a_room;
  logic signed      [NUM_LANES-1:0][         1:0][NUM_LANES-1:0][SUM_W-1:0] a_cross;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      a_active[lane] = lane_risk_action[lane].valid && lane_risk_action[lane].action != ACT_NONE
          && !lane_risk_action[lane].shadow
          && !(bad_now && arb_all_verdict.epoch == lane_risk_action[lane].epoch);
      a_pair_ok[lane] = pair_level[lane_risk_action[lane].pair]
          > PAIR_LEVEL_W'(taken[lane] && taken_pair[lane] == lane_risk_action[lane].pair);
      for (int leg = 0; leg < 2; leg++) begin
        a_history_sum[lane][leg] = '0;
        for (int age = 0; age < HISTORY; age++) begin
          for (int slot = 0; slot < NUM_LEGS; slot++) begin
            if (push_history[age][slot].valid
                && push_history[age][slot].instrument == lane_risk_action[lane].leg[leg].instrument) begin
              a_history_sum[lane][leg] += SUM_W'(push_history[age][slot].qty);
            end
          end
        end

        // Room left in the leg's direction, and what each lower lane would take of it
        a_room[lane][leg] = SUM_W'($signed(lane_risk_action[lane].leg[leg].headroom)) -
            SUM_W'(lane_risk_action[lane].leg[leg].qty) -
            directed(lane_risk_action[lane].leg[leg].side, a_history_sum[lane][leg]);
        for (int lower = 0; lower < NUM_LANES; lower++) begin
          a_cross[lane][leg][lower] = '0;
          if (lower < lane) begin
            a_cross[lane][leg][lower] = directed(
              lane_risk_action[lane].leg[leg].side,
              lane_match_sum(
                lane_risk_action[lower].leg, lane_risk_action[lane].leg[leg].instrument)
            );
          end
        end
      end
    end
  end

  tbt_lane_action_t [NUM_LANES-1:0]                                b_action;
  logic             [NUM_LANES-1:0]                                b_active;
  logic             [NUM_LANES-1:0]                                b_pair_ok;
  logic signed      [NUM_LANES-1:0][1:0][    SUM_W-1:0]            b_room;
  logic signed      [NUM_LANES-1:0][1:0][NUM_LANES-1:0][SUM_W-1:0] b_cross;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_active <= '0;
    end else begin
      b_active <= a_active;
    end
  end

  always_ff @(posedge clk) begin
    b_action  <= lane_risk_action;
    b_room    <= a_room;
    b_cross   <= a_cross;
    b_pair_ok <= a_pair_ok;
  end

  // ---------------------------------------------------------------------------
  // Cycle 21: resolve in lane order

  logic             [  NUM_LANES-1:0]                 b_live;
  logic signed      [  NUM_LANES-1:0][1:0][SUM_W-1:0] b_unseen;
  logic signed      [  NUM_LANES-1:0][1:0][SUM_W-1:0] b_room_now;
  logic             [  NUM_LANES-1:0][1:0]            b_leg_valid;
  logic             [  NUM_LANES-1:0][1:0]            b_leg_count;
  logic             [QUEUE_IDX_W+1:0]                 b_queue_space;
  logic             [  NUM_LANES-1:0]                 b_pass;
  tbt_risk_reason_t [  NUM_LANES-1:0]                 b_reason;


  always_comb begin
    logic [QUEUE_IDX_W+1:0] pushed_now;

    pushed_now = '0;
    for (int slot = 0; slot < NUM_LEGS; slot++) begin
      pushed_now += (QUEUE_IDX_W + 2)'(push_history[0][slot].valid);
    end
    b_queue_space = {1'b0, ord_risk_free} - pushed_now;
    if (b_queue_space[QUEUE_IDX_W+1]) begin
      b_queue_space = '0;
    end

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      b_live[lane] = b_active[lane] && !(bad_now && arb_all_verdict.epoch == b_action[lane].epoch);
      b_leg_count[lane] = '0;
      for (int leg = 0; leg < 2; leg++) begin
        b_leg_valid[lane][leg] = b_action[lane].leg[leg].valid;
        b_leg_count[lane] += 2'(b_action[lane].leg[leg].valid);
        // Orders pushed by the message just ahead, now on risk_ord_push
        b_unseen[lane][leg] = '0;
        for (int slot = 0; slot < NUM_LEGS; slot++) begin
          if (push_history[0][slot].valid
              && push_history[0][slot].instrument == b_action[lane].leg[leg].instrument) begin
            b_unseen[lane][leg] += SUM_W'(push_history[0][slot].qty);
          end
        end
        b_room_now[lane][leg] = b_room[lane][leg] -
            directed(b_action[lane].leg[leg].side, b_unseen[lane][leg]);
      end
    end
  end

  // Each lane is checked against every set of lower lanes that could pass
  // (bit j of the set is lane j), so the lane-order chain is only muxes.
  logic [NUM_LANES-1:0][(1<<NUM_LANES)-1:0] b_ok;
  tbt_risk_reason_t [NUM_LANES-1:0][(1<<NUM_LANES)-1:0] b_set_reason;

  always_comb begin
    tbt_risk_reason_t                      reason;
    logic             [   QUEUE_IDX_W+1:0] slots_used;
    logic             [GLOBAL_LEVEL_W-1:0] tokens_used;
    logic signed      [         SUM_W-1:0] taken_room;
    logic signed      [         SUM_W-1:0] room;

    b_set_reason = '0;
    b_ok         = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int set = 0; set < (1 << NUM_LANES); set++) begin
        reason      = '0;
        slots_used  = '0;
        tokens_used = '0;
        for (int lower = 0; lower < lane; lower++) begin
          if (set[lower]) begin
            slots_used += (QUEUE_IDX_W + 2)'(b_leg_count[lower]);
            tokens_used += 1'b1;
          end
        end

        for (int leg = 0; leg < 2; leg++) begin
          taken_room = '0;
          for (int lower = 0; lower < lane; lower++) begin
            if (set[lower]) begin
              taken_room += b_cross[lane][leg][lower];
            end
          end
          room = b_room_now[lane][leg];
          if (b_leg_valid[lane][leg]) begin
            if (taken_room > room) begin
              reason.position = 1'b1;
            end
            reason |= b_action[lane].leg[leg].precheck_fail;
          end
        end

        reason.pair_tokens = !b_pair_ok[lane];
        reason.global_tokens = global_level - GLOBAL_LEVEL_W'($countones(taken)) <= tokens_used;
        reason.queue_full = b_queue_space < slots_used + (QUEUE_IDX_W + 2)'(b_leg_count[lane]);
        reason.kill = kill_switch;
        reason.heartbeat = heartbeat_lapse;
        reason.inhibit = reason.inhibit || parity_fault;

        b_set_reason[lane][set] = reason;
        b_ok[lane][set] = reason == '0;
      end
    end
  end

  always_comb begin
    logic [NUM_LANES-1:0] lower_pass;
    lower_pass = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      b_reason[lane]   = b_set_reason[lane][lower_pass];
      b_pass[lane]     = b_live[lane] && b_ok[lane][lower_pass];
      lower_pass[lane] = b_pass[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle 22: pushes and results

  logic             [ NUM_LEGS-1:0] push_valid;
  tbt_order_entry_t [ NUM_LEGS-1:0] push_body;
  logic             [NUM_LANES-1:0] result_valid;
  tbt_risk_result_t [NUM_LANES-1:0] result_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid   <= '0;
      result_valid <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        result_valid[lane] <= b_live[lane];
        for (int leg = 0; leg < 2; leg++) begin
          push_valid[2*lane+leg] <= b_pass[lane] && b_leg_valid[lane][leg];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      result_body[lane].valid  <= 1'b1;
      result_body[lane].row    <= b_action[lane].pair[PAIR_W-1:LANE_W];
      result_body[lane].pass   <= b_pass[lane];
      result_body[lane].reason <= b_reason[lane];
      for (int leg = 0; leg < 2; leg++) begin
        push_body[2*lane+leg].valid <= 1'b1;
        push_body[2*lane+leg].started <= 1'b0;
        push_body[2*lane+leg].verify <= arb_all_chan_status[b_action[lane].channel].verify_mode;
        push_body[2*lane+leg].verified <= 1'b0;
        push_body[2*lane+leg].instrument <= b_action[lane].leg[leg].instrument;
        push_body[2*lane+leg].qty <= QTY_W'(signed_qty(
            b_action[lane].leg[leg].side, b_action[lane].leg[leg].qty
        ));
        push_body[2*lane+leg].price <= b_action[lane].leg[leg].price;
        push_body[2*lane+leg].pair <= b_action[lane].pair;
        push_body[2*lane+leg].session <= b_action[lane].leg[leg].session;
        push_body[2*lane+leg].epoch <= b_action[lane].epoch;
        push_body[2*lane+leg].stamp <= b_action[lane].stamp;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < NUM_LEGS; slot++) begin
      risk_ord_push[slot]       = push_body[slot];
      risk_ord_push[slot].valid = push_valid[slot];
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      risk_lane_result[lane]       = result_body[lane];
      risk_lane_result[lane].valid = result_valid[lane];
    end
  end

  // History of pushes: [0] is what risk_ord_push shows now
  logic             [HISTORY-1:1][NUM_LEGS-1:0] history_valid;
  tbt_order_entry_t [HISTORY-1:1][NUM_LEGS-1:0] history_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid <= '0;
    end else begin
      history_valid[1] <= push_valid;
      for (int age = 2; age < HISTORY; age++) begin
        history_valid[age] <= history_valid[age-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    history_body[1] <= push_body;
    for (int age = 2; age < HISTORY; age++) begin
      history_body[age] <= history_body[age-1];
    end
  end

  always_comb begin
    push_history[0] = risk_ord_push;
    for (int age = 1; age < HISTORY; age++) begin
      for (int slot = 0; slot < NUM_LEGS; slot++) begin
        push_history[age][slot]       = history_body[age][slot];
        push_history[age][slot].valid = history_valid[age][slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buckets, kill, heartbeat and the host window

  logic pos_parity_error;
  logic kill_event;
  logic lapse_event;

  function automatic logic [NUM_LANES-1:0][PAIR_W-1:0] pair_of_lane(
      input tbt_lane_action_t [NUM_LANES-1:0] action);
    logic [NUM_LANES-1:0][PAIR_W-1:0] pairs;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      pairs[lane] = action[lane].pair;
    end
    return pairs;
  endfunction


  logic [NUM_LANES-1:0] failed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed <= '0;
    end else begin
      failed <= b_live & ~b_pass;
    end
  end

  // Takes reach the buckets a cycle late to keep the pass chain off the
  // bucket update, and the reads below subtract the take still on its way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
    end else begin
      taken <= b_pass;
    end
  end

  always_ff @(posedge clk) begin
    taken_pair <= pair_of_lane(b_action);
  end

  tbt_risk_host #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LANES      (NUM_LANES)
  ) u_host (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_req        (host_req),
      .host_rsp        (host_rsp),
      .taken           (taken),
      .taken_pair      (taken_pair),
      .failed          (failed),
      .pos_parity_error(pos_parity_error),
      .ord_risk_done   (ord_risk_done),
      .lane_risk_pos_rd(lane_risk_pos_rd),
      .risk_lane_pos   (risk_lane_pos),
      .kill_switch     (kill_switch),
      .heartbeat_lapse (heartbeat_lapse),
      .parity_fault    (parity_fault),
      .global_level    (global_level),
      .pair_level      (pair_level),
      .kill_event      (kill_event),
      .lapse_event     (lapse_event)
  );


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      risk_ord_kill <= 1'b0;
    end else begin
      risk_ord_kill <= kill_switch || heartbeat_lapse;
    end
  end

  // ---------------------------------------------------------------------------
  // Events: one queue per lane for fails, one for the rest

  localparam int unsigned NUM_QUEUES = NUM_LANES + 1;

  logic       [NUM_QUEUES-1:0] queue_push;
  tbt_event_t [NUM_QUEUES-1:0] queue_data;
  logic       [NUM_QUEUES-1:0] queue_push_ready;
  logic       [NUM_QUEUES-1:0] queue_pop_valid;
  logic       [NUM_QUEUES-1:0] queue_pop_ready;
  tbt_event_t [NUM_QUEUES-1:0] queue_pop_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_push <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        queue_push[lane] <= b_live[lane] && !b_pass[lane];
      end
      queue_push[NUM_LANES] <= kill_event || lapse_event || pos_parity_error;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      queue_data[lane].code <= EVT_RISK_FAIL;
      queue_data[lane].unit <= UNIT_RISK;
      queue_data[lane].flags <= {2'b00, b_action[lane].action};
      queue_data[lane].id <= 16'(b_action[lane].pair);
      queue_data[lane].aux <= {
        b_action[lane].stamp, 6'd0, b_action[lane].channel, b_action[lane].epoch
      };
      queue_data[lane].data0 <= 64'(b_reason[lane]);
      queue_data[lane].data1 <= {b_action[lane].leg[1].qty, b_action[lane].leg[0].qty};
    end
    queue_data[NUM_LANES].unit  <= UNIT_RISK;
    queue_data[NUM_LANES].flags <= '0;
    queue_data[NUM_LANES].id    <= '0;
    queue_data[NUM_LANES].aux   <= '0;
    queue_data[NUM_LANES].data0 <= '0;
    queue_data[NUM_LANES].data1 <= '0;
    if (pos_parity_error) begin
      queue_data[NUM_LANES].code <= EVT_PARITY;
    end else if (lapse_event) begin
      queue_data[NUM_LANES].code <= EVT_HEARTBEAT_LAPSE;
    end else begin
      queue_data[NUM_LANES].code <= EVT_KILL;
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    logic [2:0] count;

    tbt_fifo #(
        .DEPTH(4),
        .WIDTH($bits(tbt_event_t))
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(queue_push[queue]),
        .push_ready(queue_push_ready[queue]),
        .push_data (queue_data[queue]),
        .pop_valid (queue_pop_valid[queue]),
        .pop_ready (queue_pop_ready[queue]),
        .pop_data  (queue_pop_data[queue]),
        .count     (count)
    );
  end

  // Lowest queue first
  always_comb begin
    logic found;
    found           = 1'b0;
    evt_valid       = 1'b0;
    evt             = queue_pop_data[0];
    queue_pop_ready = '0;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      if (!found && queue_pop_valid[queue]) begin
        found                  = 1'b1;
        evt_valid              = 1'b1;
        evt                    = queue_pop_data[queue];
        queue_pop_ready[queue] = evt_ready;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_drop <= 1'b0;
    end else begin
      evt_drop <= |(queue_push & ~queue_push_ready);
    end
  end

endmodule
