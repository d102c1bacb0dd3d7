// Cycle 22 of the risk gate. The passes of the actions just ahead are known
// only now, so every subset of them and every set of lower lanes that could
// pass is checked, and the real set is then picked lane by lane. This cycle's
// bad mask only selects among results that were formed from registers.
module tbt_risk_check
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
    input logic kill_switch,
    input logic heartbeat_lapse,
    input tbt_lane_action_t [NUM_LANES-1:0] b_action,
    input logic [NUM_LANES-1:0] b_active,
    input logic [NUM_LANES-1:0][LEGS_W-1:0] b_legs,
    input logic [NUM_LANES-1:0][1:0][1:0][SUM_W-1:0] b_room,
    input logic [NUM_LANES-1:0][1:0][NUM_LANES-1:0][SUM_W-1:0] b_lower_qty,
    input logic [NUM_LANES-1:0][1:0][NUM_LANES-1:0][SUM_W-1:0] b_ahead_qty,
    input logic [NUM_LANES-1:0][NUM_SETS-1:0][LEGS_W-1:0] b_set_legs,
    input logic signed [NUM_LANES-1:0][TOKEN_W-1:0] b_pair_free,
    input logic [NUM_LANES-1:0] b_same_pair,
    input logic [NUM_LANES-1:0] b_inhibit,
    input tbt_risk_reason_t [NUM_LANES-1:0] b_precheck,
    input logic signed [TOKEN_W-1:0] b_global_free,
    input logic signed [SLOT_W-1:0] b_queue_free,
    input logic [NUM_LANES-1:0][1:0][NUM_RECENT-1:0] b_gone,
    input logic [NUM_LANES-1:0][LEGS_W-1:0] b_gone_pair,
    input logic [LEGS_W-1:0] b_gone_legs,
    input logic [HISTORY-1:0][NUM_LEGS-1:0][QTY_W-1:0] recent_prev_qty,
    output logic [NUM_LANES-1:0] b_live,
    output tbt_emask_t [NUM_LANES-1:0] b_dep,
    output logic [NUM_LANES-1:0] b_pass,
    output tbt_risk_reason_t [NUM_LANES-1:0] b_reason
);

  // Verdict masks of this cycle
  function automatic logic squashed(input tbt_emask_t dep);
    return |(dep & arb_all_verdict.bad);
  endfunction

  function automatic tbt_emask_t cleared(input tbt_emask_t dep);
    return dep & ~arb_all_verdict.good;
  endfunction

  // Actions just ahead: their passes, legs and masks, as pushed now
  logic       [NUM_LANES-1:0]             ahead_pass;
  logic       [NUM_LANES-1:0][LEGS_W-1:0] ahead_legs;
  tbt_emask_t [NUM_LANES-1:0]             ahead_dep;
  logic       [NUM_LANES-1:0]             ahead_live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_pass <= '0;
    end else begin
      ahead_pass <= b_pass;
    end
  end

  always_ff @(posedge clk) begin
    ahead_legs <= b_legs;
    ahead_dep  <= b_dep;
  end

  // A push dropped by a bad verdict in its own cycle never reaches the queue,
  // so it takes neither room, tokens nor slots from the actions behind it.
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      ahead_live[lane] = ahead_pass[lane] && !squashed(ahead_dep[lane]);
    end
  end

  // Pushes dropped by the bad mask of cycle 21 were still counted there. Their
  // sizes, tokens and slots are given back here from registers, so that mask
  // never reaches a sum.
  logic        [NUM_LANES-1:0][        1:0][SUM_W-1:0] b_room_now;
  logic signed [NUM_LANES-1:0][TOKEN_W-1:0]            b_pair_now;
  logic signed [  TOKEN_W-1:0]                         b_global_now;
  logic signed [   SLOT_W-1:0]                         b_queue_now;

  always_comb begin
    logic [CSA_OPS-1:0][SUM_W-1:0] ops;

    b_global_now = b_global_free + $signed(TOKEN_W'(b_gone_legs));
    b_queue_now  = b_queue_free + $signed(SLOT_W'(b_gone_legs));
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      b_pair_now[lane] = b_pair_free[lane] + $signed(TOKEN_W'(b_gone_pair[lane]));
      for (int leg = 0; leg < 2; leg++) begin
        ops = '0;
        ops[0] = b_room[lane][leg][0];
        ops[1] = b_room[lane][leg][1];
        for (int age = 0; age < HISTORY; age++) begin
          for (int slot = 0; slot < NUM_LEGS; slot++) begin
            ops[age*NUM_LEGS+slot+2] = b_gone[lane][leg][age*NUM_LEGS+slot]
                ? SUM_W'(recent_prev_qty[age][slot]) : '0;
          end
        end
        b_room_now[lane][leg] = add_many(ops);
      end
    end
  end

  // What every subset of the actions just ahead takes
  logic [NUM_SETS-1:0][LEGS_W-1:0] ahead_set_legs;
  logic [NUM_LANES-1:0][1:0][NUM_SETS-1:0][SUM_W-1:0] ahead_set_qty;

  always_comb begin
    for (int set = 0; set < NUM_SETS; set++) begin
      ahead_set_legs[set] = '0;
      for (int lower = 0; lower < NUM_LANES; lower++) begin
        ahead_set_legs[set] += set[lower] ? ahead_legs[lower] : '0;
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int leg = 0; leg < 2; leg++) begin
        for (int set = 0; set < NUM_SETS; set++) begin
          ahead_set_qty[lane][leg][set] = '0;
          for (int lower = 0; lower < NUM_LANES; lower++) begin
            ahead_set_qty[lane][leg][set] += set[lower] ? b_ahead_qty[lane][leg][lower] : '0;
          end
        end
      end
    end
  end

  // What is left for the actions just ahead once each set of lower lanes has
  // taken its share, all from registers. An element of a packed array reads as
  // unsigned, so every compare below casts it back.
  logic [NUM_LANES-1:0][1:0][NUM_SETS-1:0][SUM_W:0] room_left;
  logic [NUM_LANES-1:0][NUM_SETS-1:0][TOKEN_W:0] global_left;
  logic [NUM_LANES-1:0][NUM_SETS-1:0][SLOT_W:0] queue_left;
  logic [NUM_LANES-1:0] pair_short;
  logic [NUM_LANES-1:0] pair_short_behind;

  always_comb begin
    logic [ SUM_W-1:0] set_qty;
    logic [LEGS_W-1:0] ahead_own;

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      b_live[lane] = b_active[lane] && !squashed(b_action[lane].dep);
      b_dep[lane] = cleared(b_action[lane].dep);

      // Pair tokens, with and without the same pair's push just ahead
      ahead_own = b_same_pair[lane] ? ahead_legs[lane] : '0;
      pair_short[lane] = $signed(b_pair_now[lane]) < $signed(TOKEN_W'(b_legs[lane]));
      pair_short_behind[lane] = $signed(b_pair_now[lane]) <
          $signed(TOKEN_W'(b_legs[lane]) + TOKEN_W'(ahead_own));

      for (int set = 0; set < NUM_SETS; set++) begin
        for (int leg = 0; leg < 2; leg++) begin
          set_qty = '0;
          for (int lower = 0; lower < lane; lower++) begin
            set_qty += set[lower] ? b_lower_qty[lane][leg][lower] : '0;
          end
          room_left[lane][leg][set] = $signed({b_room_now[lane][leg][SUM_W-1],
                                               b_room_now[lane][leg]}) - $signed({1'b0, set_qty});
        end
        global_left[lane][set] = $signed({b_global_now[TOKEN_W-1], b_global_now}) -
            $signed((TOKEN_W + 1)'(b_set_legs[lane][set]));
        queue_left[lane][set] = $signed({b_queue_now[SLOT_W-1], b_queue_now}) -
            $signed((SLOT_W + 1)'(b_set_legs[lane][set]));
      end
    end
  end

  // Every check for every subset of the actions just ahead. The compares all
  // start from registers, and the bad mask of this cycle only picks a result.
  tbt_risk_reason_t [NUM_SETS-1:0][NUM_LANES-1:0][NUM_SETS-1:0] ahead_reason;
  logic             [NUM_SETS-1:0][NUM_LANES-1:0][NUM_SETS-1:0] ahead_ok;

  for (genvar ahead = 0; ahead < NUM_SETS; ahead++) begin : g_ahead
    tbt_risk_reason_t [NUM_LANES-1:0][NUM_SETS-1:0] b_set_reason;
    logic             [NUM_LANES-1:0][NUM_SETS-1:0] b_ok;

    always_comb begin
      tbt_risk_reason_t reason;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int set = 0; set < NUM_SETS; set++) begin
          reason = b_precheck[lane];
          for (int leg = 0; leg < 2; leg++) begin
            if (b_action[lane].leg[leg].valid && $signed(
                    room_left[lane][leg][set]
                ) < $signed(
                    {1'b0, ahead_set_qty[lane][leg][ahead]}
                )) begin
              reason.position = 1'b1;
            end
          end
          reason.pair_tokens = ahead[lane] ? pair_short_behind[lane] : pair_short[lane];
          reason.global_tokens = $signed(global_left[lane][set]) <
              $signed((TOKEN_W + 1)'(ahead_set_legs[ahead]));
          reason.queue_full = $signed(queue_left[lane][set]) <
              $signed((SLOT_W + 1)'(ahead_set_legs[ahead]));
          reason.kill = kill_switch;
          reason.heartbeat = heartbeat_lapse;
          reason.inhibit = reason.inhibit || b_inhibit[lane];
          b_set_reason[lane][set] = reason;
          b_ok[lane][set] = reason == '0;
        end
      end
    end

    assign ahead_reason[ahead] = b_set_reason;
    assign ahead_ok[ahead]     = b_ok;
  end

  // Lane order: the surviving ahead subset first, then only muxes on the pass
  // bits of the lower lanes
  logic [NUM_LANES-1:0][NUM_SETS-1:0] live_ok;

  assign live_ok = ahead_ok[ahead_live];

  always_comb begin
    logic [NUM_LANES-1:0] lower_pass;
    lower_pass = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      b_reason[lane]   = ahead_reason[ahead_live][lane][lower_pass];
      b_pass[lane]     = b_live[lane] && live_ok[lane][lower_pass];
      lower_pass[lane] = b_pass[lane];
    end
  end

endmodule
