// Cycle 22 of the risk gate. The passes of the actions just ahead are known
// only now, so every check is made for every subset of them and every set of
// lower lanes that could pass, each as one sum and compare on registers. The
// real subset and set are then picked lane by lane. This cycle's bad mask only
// selects among those results.
module tbt_risk_check
  import tbt_pkg::*;
  import tbt_risk_pkg::*;
#(
    parameter  int unsigned NUM_LANES = tbt_pkg::NUM_LANES,
    localparam int unsigned NUM_SETS  = 1 << NUM_LANES,
    localparam int unsigned NUM_LOWER = NUM_SETS - 1
) (
    input logic clk,
    input logic rst_n,
    input tbt_verdict_t arb_all_verdict,
    input logic kill_switch,
    input logic heartbeat_lapse,
    input tbt_lane_action_t [NUM_LANES-1:0] b_action,
    input logic [NUM_LANES-1:0] b_active,
    input logic [NUM_LANES-1:0][LEGS_W-1:0] b_legs,
    input logic signed [1:0][NUM_LOWER-1:0][SUM_W-1:0] b_room_left,
    input logic [NUM_LANES-1:0][1:0][1:0][SUM_W-1:0] b_recent_qty,
    input logic [NUM_LANES-1:0][1:0][NUM_LANES-1:0][SUM_W-1:0] b_ahead_qty,
    input logic signed [NUM_LOWER-1:0][TOKEN_W:0] b_global_left,
    input logic signed [NUM_LOWER-1:0][SLOT_W:0] b_queue_left,
    input logic [NUM_LANES-1:0] b_pair_short,
    input logic [NUM_LANES-1:0] b_pair_short_behind,
    input logic [NUM_LANES-1:0] b_inhibit,
    input tbt_risk_reason_t [NUM_LANES-1:0] b_precheck,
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

  // What every subset of the actions just ahead takes, with the recent pushes
  // of the same side for the position check
  logic [NUM_SETS-1:0][LEGS_W-1:0] ahead_set_legs;
  logic [NUM_LANES-1:0][1:0][NUM_SETS-1:0][SUM_W-1:0] ahead_set_qty;

  always_comb begin
    for (int set = 0; set < NUM_SETS; set++) begin
      ahead_set_legs[set] = '0;
      for (int ahead = 0; ahead < NUM_LANES; ahead++) begin
        ahead_set_legs[set] += set[ahead] ? ahead_legs[ahead] : '0;
      end
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int leg = 0; leg < 2; leg++) begin
        for (int set = 0; set < NUM_SETS; set++) begin
          ahead_set_qty[lane][leg][set] = b_recent_qty[lane][leg][0] + b_recent_qty[lane][leg][1];
          for (int ahead = 0; ahead < NUM_LANES; ahead++) begin
            ahead_set_qty[lane][leg][set] += set[ahead] ? b_ahead_qty[lane][leg][ahead] : '0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      b_live[lane] = b_active[lane] && !squashed(b_action[lane].dep);
      b_dep[lane]  = cleared(b_action[lane].dep);
    end
  end

  // Every check for every subset of the actions just ahead and every set of
  // lower lanes. A lane's sets name only lanes below it, so the rows of the
  // other sets repeat them. An element of a packed array reads as unsigned, so
  // every compare casts it back. The 32 leg quantities of the recent pushes and
  // the actions ahead stay far below the sign bit of SUM_W, so their sum
  // compares as a signed word.
  tbt_risk_reason_t [NUM_SETS-1:0][NUM_LANES-1:0][NUM_SETS-1:0] ahead_reason;
  logic             [NUM_SETS-1:0][NUM_LANES-1:0][NUM_SETS-1:0] ahead_ok;

  for (genvar ahead = 0; ahead < NUM_SETS; ahead++) begin : g_ahead
    tbt_risk_reason_t [NUM_LANES-1:0][NUM_SETS-1:0] b_set_reason;
    logic             [NUM_LANES-1:0][NUM_SETS-1:0] b_ok;

    always_comb begin
      tbt_risk_reason_t reason;
      int               index;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int set = 0; set < NUM_SETS; set++) begin
          index  = (1 << lane) - 1 + (set % (1 << lane));
          reason = b_precheck[lane];
          for (int leg = 0; leg < 2; leg++) begin
            if (b_action[lane].leg[leg].valid && $signed(
                    b_room_left[leg][index]
                ) < $signed(
                    ahead_set_qty[lane][leg][ahead]
                )) begin
              reason.position = 1'b1;
            end
          end
          reason.pair_tokens = ahead[lane] ? b_pair_short_behind[lane] : b_pair_short[lane];
          reason.global_tokens = $signed(b_global_left[index]) <
              $signed((TOKEN_W + 1)'(ahead_set_legs[ahead]));
          reason.queue_full = $signed(b_queue_left[index]) <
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
