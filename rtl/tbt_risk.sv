// Pre-trade risk gate. The lanes' actions of one cycle are resolved in lane
// order in two cycles. Cycle 21 sums what the lanes' samples could not see and
// what each lower lane would take. Cycle 22 adds what the actions just ahead
// passed, which is only known then, checks every set of lower lanes that could
// pass and picks the real set lane by lane. Passing legs go to the order queue
// in lane order, leg A first. Every held action and pushed leg applies the
// verdict masks in the cycle they are shown.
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
    input  tbt_slot_upd_t                            book_risk_slot_upd,
    output logic                                     risk_book_slot_done,
    output tbt_risk_result_t [        NUM_LANES-1:0] risk_lane_result,
    output tbt_pos_pair_t    [        NUM_LANES-1:0] risk_lane_pos,
    output tbt_order_entry_t [      2*NUM_LANES-1:0] risk_ord_push,
    output logic                                     risk_ord_kill,
    output tbt_risk_stat_t                           risk_time_stat
);

  localparam int unsigned NUM_LEGS = 2 * NUM_LANES;
  localparam int unsigned NUM_SETS = 1 << NUM_LANES;
  localparam int unsigned HISTORY = 3;
  localparam int unsigned NUM_RECENT = HISTORY * NUM_LEGS;
  localparam int unsigned SUM_W = QTY_W + 9;
  localparam int unsigned CSA_OPS = 32;
  localparam int unsigned PAIR_LEVEL_W = 8;
  localparam int unsigned GLOBAL_LEVEL_W = 16;
  localparam int unsigned TOKEN_W = GLOBAL_LEVEL_W + 2;
  localparam int unsigned SLOT_W = QUEUE_IDX_W + 3;
  localparam int unsigned LEGS_W = 4;

  // A pushed leg as the checks of later messages see it
  typedef struct packed {
    logic              valid;
    tbt_emask_t        dep;
    logic [INST_W-1:0] instrument;
    tbt_order_side_e   side;
    logic [QTY_W-1:0]  qty;
    logic [PAIR_W-1:0] pair;
  } recent_t;

  // State from the host section
  logic                      kill_switch;
  logic                      heartbeat_lapse;
  logic                      global_inhibit;
  logic [     NUM_PAIRS-1:0] pair_inhibit;
  logic [GLOBAL_LEVEL_W-1:0] global_level;
  logic [  PAIR_LEVEL_W-1:0] pair_level      [NUM_PAIRS];
  logic [     NUM_PAIRS-1:0] pair_row_bad;

  // Verdict masks of this cycle
  function automatic logic squashed(input tbt_emask_t dep);
    return |(dep & arb_all_verdict.bad);
  endfunction

  function automatic tbt_emask_t cleared(input tbt_emask_t dep);
    return dep & ~arb_all_verdict.good;
  endfunction

  // Sum of many operands: carry-save rows down to two, then one add
  function automatic logic [SUM_W-1:0] add_many(input logic [CSA_OPS-1:0][SUM_W-1:0] ops);
    logic [CSA_OPS-1:0][SUM_W-1:0] row;
    logic [CSA_OPS-1:0][SUM_W-1:0] next;
    int                            count;
    int                            kept;
    row   = ops;
    count = CSA_OPS;
    for (int level = 0; level < 10; level++) begin
      if (count > 2) begin
        next = '0;
        kept = 0;
        for (int group = 0; group + 2 < count; group += 3) begin
          next[kept] = row[group] ^ row[group+1] ^ row[group+2];
          next[kept+1] = ((row[group] & row[group+1]) | (row[group] & row[group+2])
              | (row[group+1] & row[group+2])) << 1;
          kept += 2;
        end
        for (int rest = count - (count % 3); rest < count; rest++) begin
          next[kept] = row[rest];
          kept += 1;
        end
        row   = next;
        count = kept;
      end
    end
    return row[0] + row[1];
  endfunction

  // Quantity of one leg of another order on the same side of the same instrument
  function automatic logic [SUM_W-1:0] same_side_qty(
      input logic valid, input logic [INST_W-1:0] instrument, input tbt_order_side_e side,
      input logic [QTY_W-1:0] qty, input logic [INST_W-1:0] leg_instrument,
      input tbt_order_side_e leg_side);
    return (valid && instrument == leg_instrument && side == leg_side) ? SUM_W'(qty) : '0;
  endfunction

  function automatic logic [LEGS_W-1:0] leg_count(input tbt_lane_action_t action);
    return LEGS_W'(action.leg[0].valid) + LEGS_W'(action.leg[1].valid);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle 21: everything but the actions just ahead

  recent_t          [NUM_RECENT-1:0]                                         recent;
  tbt_lane_action_t [ NUM_LANES-1:0]                                         a_action;
  tbt_lane_action_t [ NUM_LANES-1:0]                                         b_action;

  logic             [ NUM_LANES-1:0]                                         a_active;
  logic             [ NUM_LANES-1:0][  LEGS_W-1:0]                           a_legs;
  logic signed      [ NUM_LANES-1:0][         1:0][    SUM_W-1:0]            a_room;
  logic             [ NUM_LANES-1:0][         1:0][NUM_LANES-1:0][SUM_W-1:0] a_lower_qty;
  logic             [ NUM_LANES-1:0][         1:0][NUM_LANES-1:0][SUM_W-1:0] a_ahead_qty;
  logic             [ NUM_LANES-1:0][NUM_SETS-1:0][   LEGS_W-1:0]            a_set_legs;
  logic signed      [ NUM_LANES-1:0][ TOKEN_W-1:0]                           a_pair_free;
  logic             [ NUM_LANES-1:0]                                         a_same_pair;
  logic             [ NUM_LANES-1:0]                                         a_inhibit;
  tbt_risk_reason_t [ NUM_LANES-1:0]                                         a_precheck;
  logic signed      [   TOKEN_W-1:0]                                         a_global_free;
  logic signed      [    SLOT_W-1:0]                                         a_queue_free;

  always_comb begin
    logic [CSA_OPS-1:0][SUM_W-1:0] ops;
    logic [SUM_W-1:0] load;
    logic [TOKEN_W-1:0] queued;
    logic [TOKEN_W-1:0] in_flight;

    // Orders in the queue or on risk_ord_push now, for the token and slot checks
    queued = '0;
    for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
      queued += TOKEN_W'(ord_all_queue[entry].valid);
    end
    in_flight = '0;
    for (int slot = 0; slot < NUM_LEGS; slot++) begin
      in_flight += TOKEN_W'(recent[slot].valid);
    end
    a_global_free = $signed(TOKEN_W'(global_level)) - $signed(queued) - $signed(in_flight);
    a_queue_free  = $signed(SLOT_W'(ord_risk_free)) - $signed(SLOT_W'(in_flight));

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      a_action[lane] = lane_risk_action[lane];
      a_action[lane].dep = cleared(lane_risk_action[lane].dep);
      a_active[lane] = lane_risk_action[lane].valid && lane_risk_action[lane].action != ACT_NONE
          && !lane_risk_action[lane].shadow && !squashed(lane_risk_action[lane].dep);
      a_legs[lane] = leg_count(lane_risk_action[lane]);
      a_inhibit[lane] = pair_inhibit[lane_risk_action[lane].pair]
          || pair_row_bad[lane_risk_action[lane].pair] || global_inhibit;
      a_precheck[lane] = '0;
      for (int leg = 0; leg < 2; leg++) begin
        if (lane_risk_action[lane].leg[leg].valid) begin
          a_precheck[lane] |= lane_risk_action[lane].leg[leg].precheck_fail;
        end
      end

      // Pair tokens: the committed level less the pair's queued and pushed legs
      queued = '0;
      for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
        queued += TOKEN_W'(ord_all_queue[entry].valid
            && ord_all_queue[entry].pair == lane_risk_action[lane].pair);
      end
      for (int slot = 0; slot < NUM_LEGS; slot++) begin
        queued += TOKEN_W'(recent[slot].valid && recent[slot].pair == lane_risk_action[lane].pair);
      end
      a_pair_free[lane] = $signed(TOKEN_W'(pair_level[lane_risk_action[lane].pair])) -
          $signed(queued);
      a_same_pair[lane] = b_action[lane].pair == lane_risk_action[lane].pair;

      // Legs taken by each set of lower lanes, with this lane's own
      for (int set = 0; set < NUM_SETS; set++) begin
        a_set_legs[lane][set] = a_legs[lane];
        for (int lower = 0; lower < lane; lower++) begin
          if (set[lower]) begin
            a_set_legs[lane][set] += a_legs[lower];
          end
        end
      end

      // Position: the leg's quantity plus the same-side legs pushed since the
      // lane's sample, and what each lower lane and the message ahead would add
      for (int leg = 0; leg < 2; leg++) begin
        ops = '0;
        ops[0] = SUM_W'(lane_risk_action[lane].leg[leg].qty);
        for (int slot = 0; slot < NUM_RECENT; slot++) begin
          ops[slot+1] = (recent[slot].valid
              && recent[slot].instrument == lane_risk_action[lane].leg[leg].instrument
              && recent[slot].side == lane_risk_action[lane].leg[leg].side)
              ? SUM_W'(recent[slot].qty) : '0;
        end
        load = add_many(ops);

        for (int lower = 0; lower < NUM_LANES; lower++) begin
          a_lower_qty[lane][leg][lower] = '0;
          if (lower < lane) begin
            for (int other = 0; other < 2; other++) begin
              a_lower_qty[lane][leg][lower] += same_side_qty(
                  lane_risk_action[lower].leg[other].valid,
                  lane_risk_action[lower].leg[other].instrument,
                  lane_risk_action[lower].leg[other].side,
                  lane_risk_action[lower].leg[other].qty,
                  lane_risk_action[lane].leg[leg].instrument,
                  lane_risk_action[lane].leg[leg].side
              );
            end
          end
          a_ahead_qty[lane][leg][lower] = '0;
          for (int other = 0; other < 2; other++) begin
            a_ahead_qty[lane][leg][lower] += same_side_qty(
                b_action[lower].leg[other].valid,
                b_action[lower].leg[other].instrument,
                b_action[lower].leg[other].side,
                b_action[lower].leg[other].qty,
                lane_risk_action[lane].leg[leg].instrument,
                lane_risk_action[lane].leg[leg].side
            );
          end
        end

        a_room[lane][leg] = $signed(SUM_W'($signed(lane_risk_action[lane].leg[leg].headroom))) -
            $signed(load);
      end
    end
  end

  logic             [NUM_LANES-1:0]                                         b_active;
  logic             [NUM_LANES-1:0][  LEGS_W-1:0]                           b_legs;
  logic signed      [NUM_LANES-1:0][         1:0][    SUM_W-1:0]            b_room;
  logic             [NUM_LANES-1:0][         1:0][NUM_LANES-1:0][SUM_W-1:0] b_lower_qty;
  logic             [NUM_LANES-1:0][         1:0][NUM_LANES-1:0][SUM_W-1:0] b_ahead_qty;
  logic             [NUM_LANES-1:0][NUM_SETS-1:0][   LEGS_W-1:0]            b_set_legs;
  logic signed      [NUM_LANES-1:0][ TOKEN_W-1:0]                           b_pair_free;
  logic             [NUM_LANES-1:0]                                         b_same_pair;
  logic             [NUM_LANES-1:0]                                         b_inhibit;
  tbt_risk_reason_t [NUM_LANES-1:0]                                         b_precheck;
  logic signed      [  TOKEN_W-1:0]                                         b_global_free;
  logic signed      [   SLOT_W-1:0]                                         b_queue_free;

  // Actions just ahead: their passes, legs and masks, as pushed now
  logic             [NUM_LANES-1:0]                                         ahead_pass;
  logic             [NUM_LANES-1:0][  LEGS_W-1:0]                           ahead_legs;
  tbt_emask_t       [NUM_LANES-1:0]                                         ahead_dep;
  logic             [NUM_LANES-1:0]                                         ahead_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_active <= '0;
    end else begin
      b_active <= a_active;
    end
  end

  always_ff @(posedge clk) begin
    b_action      <= a_action;
    b_legs        <= a_legs;
    b_room        <= a_room;
    b_lower_qty   <= a_lower_qty;
    b_ahead_qty   <= a_ahead_qty;
    b_set_legs    <= a_set_legs;
    b_pair_free   <= a_pair_free;
    b_same_pair   <= a_same_pair;
    b_inhibit     <= a_inhibit;
    b_precheck    <= a_precheck;
    b_global_free <= a_global_free;
    b_queue_free  <= a_queue_free;
  end

  // ---------------------------------------------------------------------------
  // Cycle 22: the actions just ahead, then lane order

  // A push dropped by a bad verdict in its own cycle never reaches the queue,
  // so it takes neither room, tokens nor slots from the actions behind it.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ahead_live[lane] = ahead_pass[lane] && !squashed(ahead_dep[lane]);
    end
  end

  logic             [NUM_LANES-1:0]               b_live;
  tbt_emask_t       [NUM_LANES-1:0]               b_dep;
  logic             [NUM_LANES-1:0]               b_pass;
  tbt_risk_reason_t [NUM_LANES-1:0]               b_reason;
  tbt_risk_reason_t [NUM_LANES-1:0][NUM_SETS-1:0] b_set_reason;
  logic             [NUM_LANES-1:0][NUM_SETS-1:0] b_ok;

  always_comb begin
    logic             [       1:0][SUM_W-1:0] ahead_qty;
    logic             [LEGS_W-1:0]            ahead_total;
    logic             [LEGS_W-1:0]            ahead_own;
    logic             [ SUM_W-1:0]            set_qty;
    tbt_risk_reason_t                         reason;

    ahead_total = '0;
    for (int lower = 0; lower < NUM_LANES; lower++) begin
      ahead_total += ahead_live[lower] ? ahead_legs[lower] : '0;
    end

    b_set_reason = '0;
    b_ok         = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      b_live[lane] = b_active[lane] && !squashed(b_action[lane].dep);
      b_dep[lane] = cleared(b_action[lane].dep);
      ahead_own = (ahead_live[lane] && b_same_pair[lane]) ? ahead_legs[lane] : '0;
      for (int leg = 0; leg < 2; leg++) begin
        ahead_qty[leg] = '0;
        for (int lower = 0; lower < NUM_LANES; lower++) begin
          ahead_qty[leg] += ahead_live[lower] ? b_ahead_qty[lane][leg][lower] : '0;
        end
      end

      for (int set = 0; set < NUM_SETS; set++) begin
        reason = b_precheck[lane];
        for (int leg = 0; leg < 2; leg++) begin
          set_qty = '0;
          for (int lower = 0; lower < lane; lower++) begin
            set_qty += set[lower] ? b_lower_qty[lane][leg][lower] : '0;
          end
          if (b_action[lane].leg[leg].valid && $signed(
                  b_room[lane][leg]
              ) < $signed(
                  ahead_qty[leg] + set_qty
              )) begin
            reason.position = 1'b1;
          end
        end
        reason.pair_tokens = $signed(b_pair_free[lane]) <
            $signed(TOKEN_W'(b_legs[lane]) + TOKEN_W'(ahead_own));
        reason.global_tokens = b_global_free <
            $signed(TOKEN_W'(b_set_legs[lane][set]) + TOKEN_W'(ahead_total));
        reason.queue_full = b_queue_free <
            $signed(SLOT_W'(b_set_legs[lane][set]) + SLOT_W'(ahead_total));
        reason.kill = kill_switch;
        reason.heartbeat = heartbeat_lapse;
        reason.inhibit = reason.inhibit || b_inhibit[lane];
        b_set_reason[lane][set] = reason;
        b_ok[lane][set] = reason == '0;
      end
    end
  end

  // Lane order: only muxes on the pass bits of the lower lanes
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
  // Cycle 23: pushes and results

  logic             [ NUM_LEGS-1:0] push_valid;
  tbt_order_entry_t [ NUM_LEGS-1:0] push_body;
  logic             [NUM_LANES-1:0] result_valid;
  tbt_risk_result_t [NUM_LANES-1:0] result_body;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid   <= '0;
      result_valid <= '0;
      ahead_pass   <= '0;
    end else begin
      ahead_pass <= b_pass;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        result_valid[lane] <= b_live[lane];
        for (int leg = 0; leg < 2; leg++) begin
          push_valid[2*lane+leg] <= b_pass[lane] && b_action[lane].leg[leg].valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ahead_legs <= b_legs;
    ahead_dep  <= b_dep;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      result_body[lane].valid  <= 1'b1;
      result_body[lane].row    <= b_action[lane].pair[PAIR_W-1:LANE_W];
      result_body[lane].dep    <= b_dep[lane];
      result_body[lane].pass   <= b_pass[lane];
      result_body[lane].reason <= b_reason[lane];
      for (int leg = 0; leg < 2; leg++) begin
        push_body[2*lane+leg].valid <= 1'b1;
        push_body[2*lane+leg].started <= 1'b0;
        push_body[2*lane+leg].verify <= arb_all_chan_status[b_action[lane].channel].verify_mode;
        push_body[2*lane+leg].early <= b_action[lane].early;
        push_body[2*lane+leg].dep <= b_dep[lane];
        push_body[2*lane+leg].channel <= b_action[lane].channel;
        push_body[2*lane+leg].instrument <= b_action[lane].leg[leg].instrument;
        push_body[2*lane+leg].qty <= (b_action[lane].leg[leg].side == ORDER_BUY)
            ? b_action[lane].leg[leg].qty : -b_action[lane].leg[leg].qty;
        push_body[2*lane+leg].price <= b_action[lane].leg[leg].price;
        push_body[2*lane+leg].pair <= b_action[lane].pair;
        push_body[2*lane+leg].session <= b_action[lane].leg[leg].session;
        push_body[2*lane+leg].epoch <= b_action[lane].epoch;
        push_body[2*lane+leg].stamp <= b_action[lane].stamp;
      end

      // Leg B is last when it goes, so the builder starts both legs back to back
      push_body[2*lane].last_leg   <= !b_action[lane].leg[1].valid;
      push_body[2*lane+1].last_leg <= 1'b1;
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

  // Recent pushes with their side and size kept apart: [0] is on risk_ord_push now
  logic    [HISTORY-1:0][NUM_LEGS-1:0] recent_valid;
  logic    [HISTORY-1:0][NUM_LEGS-1:0] recent_live;
  recent_t [HISTORY-1:0][NUM_LEGS-1:0] recent_body;

  always_comb begin
    for (int age = 0; age < HISTORY; age++) begin
      for (int slot = 0; slot < NUM_LEGS; slot++) begin
        recent_live[age][slot] = recent_valid[age][slot] && !squashed(recent_body[age][slot].dep);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int leg = 0; leg < 2; leg++) begin
          recent_valid[0][2*lane+leg] <= b_pass[lane] && b_action[lane].leg[leg].valid;
        end
      end
      for (int age = 1; age < HISTORY; age++) begin
        recent_valid[age] <= recent_live[age-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int leg = 0; leg < 2; leg++) begin
        recent_body[0][2*lane+leg].valid      <= 1'b1;
        recent_body[0][2*lane+leg].dep        <= b_dep[lane];
        recent_body[0][2*lane+leg].instrument <= b_action[lane].leg[leg].instrument;
        recent_body[0][2*lane+leg].side       <= b_action[lane].leg[leg].side;
        recent_body[0][2*lane+leg].qty        <= b_action[lane].leg[leg].qty;
        recent_body[0][2*lane+leg].pair       <= b_action[lane].pair;
      end
    end
    for (int age = 1; age < HISTORY; age++) begin
      recent_body[age] <= recent_body[age-1];
      for (int slot = 0; slot < NUM_LEGS; slot++) begin
        recent_body[age][slot].dep <= cleared(recent_body[age-1][slot].dep);
      end
    end
  end

  always_comb begin
    for (int age = 0; age < HISTORY; age++) begin
      for (int slot = 0; slot < NUM_LEGS; slot++) begin
        recent[age*NUM_LEGS+slot]       = recent_body[age][slot];
        recent[age*NUM_LEGS+slot].valid = recent_live[age][slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Host window, buckets and positions

  logic [NUM_LANES-1:0] passed;
  logic [NUM_LANES-1:0] failed;
  logic                 parity_error;
  logic                 kill_event;
  logic                 lapse_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed <= '0;
      failed <= '0;
    end else begin
      passed <= b_pass;
      failed <= b_live & ~b_pass;
    end
  end

  tbt_risk_host #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LANES      (NUM_LANES)
  ) u_host (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_req           (host_req),
      .host_rsp           (host_rsp),
      .passed             (passed),
      .failed             (failed),
      .ord_risk_done      (ord_risk_done),
      .lane_risk_pos_rd   (lane_risk_pos_rd),
      .risk_lane_pos      (risk_lane_pos),
      .book_risk_slot_upd (book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .kill_switch        (kill_switch),
      .heartbeat_lapse    (heartbeat_lapse),
      .global_inhibit     (global_inhibit),
      .pair_inhibit       (pair_inhibit),
      .pair_row_bad       (pair_row_bad),
      .global_level       (global_level),
      .pair_level         (pair_level),
      .parity_error       (parity_error),
      .kill_event         (kill_event),
      .lapse_event        (lapse_event)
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
      queue_push[NUM_LANES] <= kill_event || lapse_event || parity_error;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      queue_data[lane].code <= EVT_RISK_FAIL;
      queue_data[lane].unit <= UNIT_RISK;
      queue_data[lane].flags <= {2'b00, b_action[lane].action};
      queue_data[lane].id <= 16'(b_action[lane].pair);
      queue_data[lane].aux <= {
        b_action[lane].stamp, 6'd0, b_action[lane].channel, b_dep[lane], 2'd0, b_action[lane].epoch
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
    if (parity_error) begin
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

  // Lanes failing with each reason bit, one cycle after their results. The
  // count is taken from the registered results to keep it off the pass chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      risk_time_stat <= '0;
    end else begin
      risk_time_stat.parity <= parity_error;
      for (int bit_index = 0; bit_index < NUM_RISK_REASONS; bit_index++) begin
        logic [LANE_W:0] count;
        count = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          count += (LANE_W + 1)'(failed[lane] && result_body[lane].reason[bit_index]);
        end
        risk_time_stat.fails[bit_index] <= count;
      end
    end
  end

endmodule
