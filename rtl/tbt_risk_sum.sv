// Cycle 21 of the risk gate. Everything an action needs but the passes just
// ahead is summed here: each leg's room less the pushes its lane could not
// see, what every lower lane and every lane ahead would take of it, and the
// free tokens and queue slots. Pushes that this cycle's bad mask drops are
// still summed and flagged, and cycle 22 gives them back.
module tbt_risk_sum
  import tbt_pkg::*;
  import tbt_risk_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = tbt_pkg::NUM_LANES,
    localparam int unsigned NUM_LEGS   = 2 * NUM_LANES,
    localparam int unsigned NUM_SETS   = 1 << NUM_LANES,
    localparam int unsigned NUM_RECENT = HISTORY * NUM_LEGS
) (
    input logic clk,
    input logic rst_n,
    input tbt_verdict_t arb_all_verdict,
    input tbt_lane_action_t [NUM_LANES-1:0] lane_risk_action,
    input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    input logic [QUEUE_IDX_W:0] ord_risk_free,
    input tbt_risk_recent_t [NUM_RECENT-1:0] recent,
    input logic [NUM_RECENT-1:0] recent_gone,
    input logic global_inhibit,
    input logic [NUM_PAIRS-1:0] pair_inhibit,
    input logic [NUM_PAIRS-1:0] pair_row_bad,
    input logic [GLOBAL_LEVEL_W-1:0] global_level,
    input logic [PAIR_LEVEL_W-1:0] pair_level[NUM_PAIRS],
    output tbt_lane_action_t [NUM_LANES-1:0] b_action,
    output logic [NUM_LANES-1:0] b_active,
    output logic [NUM_LANES-1:0][LEGS_W-1:0] b_legs,
    output logic [NUM_LANES-1:0][1:0][1:0][SUM_W-1:0] b_room,
    output logic [NUM_LANES-1:0][1:0][NUM_LANES-1:0][SUM_W-1:0] b_lower_qty,
    output logic [NUM_LANES-1:0][1:0][NUM_LANES-1:0][SUM_W-1:0] b_ahead_qty,
    output logic [NUM_LANES-1:0][NUM_SETS-1:0][LEGS_W-1:0] b_set_legs,
    output logic signed [NUM_LANES-1:0][TOKEN_W-1:0] b_pair_free,
    output logic [NUM_LANES-1:0] b_same_pair,
    output logic [NUM_LANES-1:0] b_inhibit,
    output tbt_risk_reason_t [NUM_LANES-1:0] b_precheck,
    output logic signed [TOKEN_W-1:0] b_global_free,
    output logic signed [SLOT_W-1:0] b_queue_free,
    output logic [NUM_LANES-1:0][1:0][NUM_RECENT-1:0] b_gone,
    output logic [NUM_LANES-1:0][LEGS_W-1:0] b_gone_pair,
    output logic [LEGS_W-1:0] b_gone_legs
);

  // Verdict masks of this cycle
  function automatic logic squashed(input tbt_emask_t dep);
    return |(dep & arb_all_verdict.bad);
  endfunction

  function automatic tbt_emask_t cleared(input tbt_emask_t dep);
    return dep & ~arb_all_verdict.good;
  endfunction

  tbt_lane_action_t [NUM_LANES-1:0]                                          a_action;
  logic             [NUM_LANES-1:0]                                          a_active;
  logic             [NUM_LANES-1:0][  LEGS_W-1:0]                            a_legs;
  logic             [NUM_LANES-1:0][         1:0][           1:0][SUM_W-1:0] a_room;
  logic             [NUM_LANES-1:0][         1:0][ NUM_LANES-1:0][SUM_W-1:0] a_lower_qty;
  logic             [NUM_LANES-1:0][         1:0][ NUM_LANES-1:0][SUM_W-1:0] a_ahead_qty;
  logic             [NUM_LANES-1:0][NUM_SETS-1:0][    LEGS_W-1:0]            a_set_legs;
  logic signed      [NUM_LANES-1:0][ TOKEN_W-1:0]                            a_pair_free;
  logic             [NUM_LANES-1:0]                                          a_same_pair;
  logic             [NUM_LANES-1:0]                                          a_inhibit;
  tbt_risk_reason_t [NUM_LANES-1:0]                                          a_precheck;
  logic signed      [  TOKEN_W-1:0]                                          a_global_free;
  logic signed      [   SLOT_W-1:0]                                          a_queue_free;
  logic             [NUM_LANES-1:0][         1:0][NUM_RECENT-1:0]            a_gone;
  logic             [NUM_LANES-1:0][  LEGS_W-1:0]                            a_gone_pair;
  logic             [   LEGS_W-1:0]                                          a_gone_legs;

  always_comb begin
    logic [CSA_OPS-1:0][SUM_W-1:0] ops;
    logic match;
    logic [TOKEN_W-1:0] queued;
    logic [TOKEN_W-1:0] in_flight;

    // Orders in the queue or on risk_ord_push now, for the token and slot checks
    queued = '0;
    for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
      queued += TOKEN_W'(ord_all_queue[entry].valid);
    end
    in_flight   = '0;
    a_gone_legs = '0;
    for (int slot = 0; slot < NUM_LEGS; slot++) begin
      in_flight += TOKEN_W'(recent[slot].valid);
      a_gone_legs += LEGS_W'(recent_gone[slot]);
    end
    a_global_free = $signed(TOKEN_W'(global_level)) - $signed(queued) - $signed(in_flight);
    a_queue_free  = $signed(SLOT_W'(ord_risk_free)) - $signed(SLOT_W'(in_flight));

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      a_action[lane] = lane_risk_action[lane];
      a_action[lane].dep = cleared(lane_risk_action[lane].dep);
      a_active[lane] = lane_risk_action[lane].valid && lane_risk_action[lane].action != ACT_NONE
          && !lane_risk_action[lane].shadow && !squashed(lane_risk_action[lane].dep);
      a_legs[lane] = LEGS_W'(lane_risk_action[lane].leg[0].valid)
          + LEGS_W'(lane_risk_action[lane].leg[1].valid);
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
      a_gone_pair[lane] = '0;
      for (int slot = 0; slot < NUM_LEGS; slot++) begin
        queued += TOKEN_W'(recent[slot].valid && recent[slot].pair == lane_risk_action[lane].pair);
        a_gone_pair[lane] += LEGS_W'(recent_gone[slot]
            && recent[slot].pair == lane_risk_action[lane].pair);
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

      // Position: the headroom less the leg's quantity and the same-side legs
      // pushed since the lane's sample, and what each lower lane and the
      // message ahead would add. The room is kept as two carry-save rows, with
      // each term taken off as its complement and the ones added back at the end.
      for (int leg = 0; leg < 2; leg++) begin
        ops = '0;
        ops[0] = SUM_W'($signed(lane_risk_action[lane].leg[leg].headroom));
        ops[1] = ~SUM_W'(lane_risk_action[lane].leg[leg].qty);
        for (int slot = 0; slot < NUM_RECENT; slot++) begin
          match = recent[slot].valid
              && recent[slot].instrument == lane_risk_action[lane].leg[leg].instrument
              && recent[slot].side == lane_risk_action[lane].leg[leg].side;
          ops[slot+2] = ~(match ? SUM_W'(recent[slot].qty) : '0);
          a_gone[lane][leg][slot] = match && recent_gone[slot];
        end
        ops[NUM_RECENT+2] = SUM_W'(NUM_RECENT + 1);
        a_room[lane][leg] = carry_save(ops);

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
    b_gone        <= a_gone;
    b_gone_pair   <= a_gone_pair;
    b_gone_legs   <= a_gone_legs;
  end

endmodule
