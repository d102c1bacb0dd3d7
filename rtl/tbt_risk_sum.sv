// Cycle 21 of the risk gate. Everything an action needs but the passes just
// ahead is summed here and registered: each leg's room once every set of lower
// lanes has taken its share, the same-side pushes of the last three cycles in
// two halves, what each lane of the actions just ahead would take, and the free
// tokens and queue slots left after each set of lower lanes. Every result is
// one sum on the inputs, and pushes that this cycle's bad mask drops are left
// out of it.
module tbt_risk_sum
  import tbt_pkg::*;
  import tbt_risk_pkg::*;
#(
    parameter  int unsigned NUM_PAIRS  = tbt_pkg::NUM_PAIRS,
    parameter  int unsigned NUM_LANES  = tbt_pkg::NUM_LANES,
    localparam int unsigned NUM_LEGS   = 2 * NUM_LANES,
    localparam int unsigned NUM_LOWER  = (1 << NUM_LANES) - 1,
    localparam int unsigned NUM_RECENT = HISTORY * NUM_LEGS
) (
    input logic clk,
    input logic rst_n,
    input tbt_verdict_t arb_all_verdict,
    input tbt_lane_action_t [NUM_LANES-1:0] lane_risk_action,
    input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    input logic [QUEUE_IDX_W:0] ord_risk_free,
    input tbt_risk_recent_t [NUM_RECENT-1:0] recent,
    input logic global_inhibit,
    input logic [NUM_PAIRS-1:0] pair_inhibit,
    input logic [NUM_PAIRS-1:0] pair_row_bad,
    input logic [GLOBAL_LEVEL_W-1:0] global_level,
    input logic [PAIR_LEVEL_W-1:0] pair_level[NUM_PAIRS],
    output tbt_lane_action_t [NUM_LANES-1:0] b_action,
    output logic [NUM_LANES-1:0] b_active,
    output logic [NUM_LANES-1:0][LEGS_W-1:0] b_legs,
    output logic signed [1:0][NUM_LOWER-1:0][SUM_W-1:0] b_room_left,
    output logic [NUM_LANES-1:0][1:0][1:0][SUM_W-1:0] b_recent_qty,
    output logic [NUM_LANES-1:0][1:0][NUM_LANES-1:0][SUM_W-1:0] b_ahead_qty,
    output logic signed [NUM_LOWER-1:0][TOKEN_W:0] b_global_left,
    output logic signed [NUM_LOWER-1:0][SLOT_W:0] b_queue_left,
    output logic [NUM_LANES-1:0] b_pair_short,
    output logic [NUM_LANES-1:0] b_pair_short_behind,
    output logic [NUM_LANES-1:0] b_inhibit,
    output tbt_risk_reason_t [NUM_LANES-1:0] b_precheck
);

  localparam int unsigned PAIR_INDEX_W = (NUM_PAIRS > 1) ? $clog2(NUM_PAIRS) : 1;

  // A pair past the last one has no table row, so it is inhibited
  function automatic logic known_pair(input logic [PAIR_W-1:0] pair);
    return 32'(pair) < NUM_PAIRS;
  endfunction

  // Verdict masks of this cycle
  function automatic logic squashed(input tbt_emask_t dep);
    return |(dep & arb_all_verdict.bad);
  endfunction

  function automatic tbt_emask_t cleared(input tbt_emask_t dep);
    return dep & ~arb_all_verdict.good;
  endfunction

  // Recent pushes that this cycle's bad mask leaves standing
  logic [NUM_RECENT-1:0] recent_live;

  always_comb begin
    for (int slot = 0; slot < NUM_RECENT; slot++) begin
      recent_live[slot] = recent[slot].valid && !squashed(recent[slot].dep);
    end
  end

  tbt_lane_action_t [NUM_LANES-1:0]                                          a_action;
  logic             [NUM_LANES-1:0]                                          a_active;
  logic             [NUM_LANES-1:0][   LEGS_W-1:0]                           a_legs;
  logic signed      [          1:0][NUM_LOWER-1:0][    SUM_W-1:0]            a_room_left;
  logic             [NUM_LANES-1:0][          1:0][          1:0][SUM_W-1:0] a_recent_qty;
  logic             [NUM_LANES-1:0][          1:0][NUM_LANES-1:0][SUM_W-1:0] a_ahead_qty;
  logic signed      [NUM_LOWER-1:0][    TOKEN_W:0]                           a_global_left;
  logic signed      [NUM_LOWER-1:0][     SLOT_W:0]                           a_queue_left;
  logic             [NUM_LANES-1:0]                                          a_pair_short;
  logic             [NUM_LANES-1:0]                                          a_pair_short_behind;
  logic             [NUM_LANES-1:0]                                          a_inhibit;
  tbt_risk_reason_t [NUM_LANES-1:0]                                          a_precheck;

  // Lanes: activity, inhibit, prechecks and pair tokens
  always_comb begin
    logic [PAIR_INDEX_W-1:0] pair_index;
    logic [     TOKEN_W-1:0] pair_left;
    logic [     TOKEN_W-1:0] pair_left_behind;
    logic [      LEGS_W-1:0] ahead_own;

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      a_action[lane] = lane_risk_action[lane];
      a_action[lane].dep = cleared(lane_risk_action[lane].dep);
      a_active[lane] = lane_risk_action[lane].valid && lane_risk_action[lane].action != ACT_NONE
          && !lane_risk_action[lane].shadow && !squashed(lane_risk_action[lane].dep);
      a_legs[lane] = LEGS_W'(lane_risk_action[lane].leg[0].valid)
          + LEGS_W'(lane_risk_action[lane].leg[1].valid);
      pair_index = PAIR_INDEX_W'(lane_risk_action[lane].pair);
      a_inhibit[lane] = !known_pair(lane_risk_action[lane].pair) || pair_inhibit[pair_index] ||
          pair_row_bad[pair_index] || global_inhibit;
      a_precheck[lane] = '0;
      for (int leg = 0; leg < 2; leg++) begin
        if (lane_risk_action[lane].leg[leg].valid) begin
          a_precheck[lane] |= lane_risk_action[lane].leg[leg].precheck_fail;
        end
      end

      // Pair tokens: the committed level less the action's legs and the pair's
      // queued and pushed legs, with and without the same pair's action just ahead
      ahead_own = (b_action[lane].pair == lane_risk_action[lane].pair) ? b_legs[lane] : '0;
      pair_left = TOKEN_W'(pair_level[pair_index]) - TOKEN_W'(a_legs[lane]);
      pair_left_behind = TOKEN_W'(pair_level[pair_index]) - TOKEN_W'(a_legs[lane]) -
          TOKEN_W'(ahead_own);
      for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
        pair_left -= TOKEN_W'(ord_all_queue[entry].valid
            && ord_all_queue[entry].pair == lane_risk_action[lane].pair);
        pair_left_behind -= TOKEN_W'(ord_all_queue[entry].valid
            && ord_all_queue[entry].pair == lane_risk_action[lane].pair);
      end
      for (int slot = 0; slot < NUM_LEGS; slot++) begin
        pair_left -= TOKEN_W'(recent_live[slot] && recent[slot].pair == lane_risk_action[lane].pair);
        pair_left_behind -= TOKEN_W'(recent_live[slot]
            && recent[slot].pair == lane_risk_action[lane].pair);
      end
      a_pair_short[lane] = $signed(pair_left) < 0;
      a_pair_short_behind[lane] = $signed(pair_left_behind) < 0;
    end
  end

  // Tokens and queue slots left once each set of lower lanes and the lane
  // itself have taken their legs, after the queued orders and the pushes now
  always_comb begin
    int index;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int set = 0; set < (1 << lane); set++) begin
        index = (1 << lane) - 1 + set;
        a_global_left[index] = (TOKEN_W + 1)'(global_level) - (TOKEN_W + 1)'(a_legs[lane]);
        a_queue_left[index] = (SLOT_W + 1)'(ord_risk_free) - (SLOT_W + 1)'(a_legs[lane]);
        for (int lower = 0; lower < lane; lower++) begin
          if (set[lower]) begin
            a_global_left[index] -= (TOKEN_W + 1)'(a_legs[lower]);
            a_queue_left[index] -= (SLOT_W + 1)'(a_legs[lower]);
          end
        end
        for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
          a_global_left[index] -= (TOKEN_W + 1)'(ord_all_queue[entry].valid);
        end
        for (int slot = 0; slot < NUM_LEGS; slot++) begin
          a_global_left[index] -= (TOKEN_W + 1)'(recent_live[slot]);
          a_queue_left[index] -= (SLOT_W + 1)'(recent_live[slot]);
        end
      end
    end
  end

  // Position: the headroom less the leg's quantity and what each set of lower
  // lanes adds. The same-side legs pushed since the lane's sample are summed
  // apart, in two halves, so that no sum here has more than a dozen terms.
  always_comb begin
    int index;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int leg = 0; leg < 2; leg++) begin
        for (int set = 0; set < (1 << lane); set++) begin
          index = (1 << lane) - 1 + set;
          a_room_left[leg][index] = SUM_W'($signed(lane_risk_action[lane].leg[leg].headroom)) -
              SUM_W'(lane_risk_action[lane].leg[leg].qty);
          for (int lower = 0; lower < lane; lower++) begin
            for (int other = 0; other < 2; other++) begin
              if (set[lower]) begin
                a_room_left[leg][index] -= same_side_qty(
                    lane_risk_action[lower].leg[other].valid,
                    lane_risk_action[lower].leg[other].instrument,
                    lane_risk_action[lower].leg[other].side,
                    lane_risk_action[lower].leg[other].qty,
                    lane_risk_action[lane].leg[leg].instrument,
                    lane_risk_action[lane].leg[leg].side
                );
              end
            end
          end
        end

        for (int half = 0; half < 2; half++) begin
          a_recent_qty[lane][leg][half] = '0;
          for (int slot = half * NUM_RECENT / 2; slot < (half + 1) * NUM_RECENT / 2; slot++) begin
            a_recent_qty[lane][leg][half] += same_side_qty(
                recent_live[slot],
                recent[slot].instrument,
                recent[slot].side,
                recent[slot].qty,
                lane_risk_action[lane].leg[leg].instrument,
                lane_risk_action[lane].leg[leg].side
            );
          end
        end

        // What each lane of the actions just ahead would take
        for (int ahead = 0; ahead < NUM_LANES; ahead++) begin
          a_ahead_qty[lane][leg][ahead] = '0;
          for (int other = 0; other < 2; other++) begin
            a_ahead_qty[lane][leg][ahead] += same_side_qty(
                b_action[ahead].leg[other].valid,
                b_action[ahead].leg[other].instrument,
                b_action[ahead].leg[other].side,
                b_action[ahead].leg[other].qty,
                lane_risk_action[lane].leg[leg].instrument,
                lane_risk_action[lane].leg[leg].side
            );
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_active <= '0;
    end else begin
      b_active <= a_active;
    end
  end

  always_ff @(posedge clk) begin
    b_action            <= a_action;
    b_legs              <= a_legs;
    b_room_left         <= a_room_left;
    b_recent_qty        <= a_recent_qty;
    b_ahead_qty         <= a_ahead_qty;
    b_global_left       <= a_global_left;
    b_queue_left        <= a_queue_left;
    b_pair_short        <= a_pair_short;
    b_pair_short_behind <= a_pair_short_behind;
    b_inhibit           <= a_inhibit;
    b_precheck          <= a_precheck;
  end

endmodule
