// Cycle 23 of the risk gate: the results, the pushes in lane order with leg A
// first, and the pushes of the last three cycles that later checks count.
module tbt_risk_push
  import tbt_pkg::*;
  import tbt_risk_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = tbt_pkg::NUM_LANES,
    localparam int unsigned NUM_LEGS   = 2 * NUM_LANES,
    localparam int unsigned NUM_RECENT = HISTORY * NUM_LEGS
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  tbt_verdict_t                        arb_all_verdict,
    input  tbt_chan_status_t [NUM_CHANNELS-1:0] arb_all_chan_status,
    input  tbt_lane_action_t [   NUM_LANES-1:0] b_action,
    input  logic             [   NUM_LANES-1:0] b_live,
    input  tbt_emask_t       [   NUM_LANES-1:0] b_dep,
    input  logic             [   NUM_LANES-1:0] b_pass,
    input  tbt_risk_reason_t [   NUM_LANES-1:0] b_reason,
    output tbt_risk_result_t [   NUM_LANES-1:0] risk_lane_result,
    output tbt_order_entry_t [    NUM_LEGS-1:0] risk_ord_push,
    output tbt_risk_recent_t [  NUM_RECENT-1:0] recent
);

  // Verdict masks of this cycle
  function automatic logic squashed(input tbt_emask_t dep);
    return |(dep & arb_all_verdict.bad);
  endfunction

  function automatic tbt_emask_t cleared(input tbt_emask_t dep);
    return dep & ~arb_all_verdict.good;
  endfunction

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
          push_valid[2*lane+leg] <= b_pass[lane] && b_action[lane].leg[leg].valid;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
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
        push_body[2*lane+leg].replay <= b_action[lane].replay;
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
  tbt_risk_recent_t [HISTORY-1:0][NUM_LEGS-1:0] recent_body;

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
        recent[age*NUM_LEGS+slot].valid = recent_valid[age][slot];
      end
    end
  end

endmodule
