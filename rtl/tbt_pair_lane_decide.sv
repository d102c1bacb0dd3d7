// Decision of a message in cycle 20 on the newest version of its pair. We take the version's
// flags from the state machines, check the inhibits, the thresholds and the cooldown, and hand back
// one update for the pair state and the action to the risk gate. Shadow and parity events of the
// decision come from here too.
module tbt_pair_lane_decide
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic               [  DEADLINE_W-1:0]                      now,
    input  logic               [  DEADLINE_W-1:0]                      ctx_cooldown_s11,
    input  logic               [  DEADLINE_W-1:0]                      ctx_timeout_s11,
    input  tbt_lane_ctx_t                                              ctx_s12,
    input  logic                                                       lane_fsm_remap_s12,
    input  tbt_lane_compare_t                                          math_fsm_compare_s12,
    input  logic               [      ZREP_W-1:0]                      math_fsm_z_report_s12,
    input  logic                                                       math_fsm_z_saturated_s12,
    input  tbt_lane_precheck_t [             1:0][1:0]                 check_fsm_order_s12,
    input  logic signed        [             1:0][1:0][HEADROOM_W-1:0] check_fsm_headroom_s12,
    input  tbt_verdict_t                                               arb_all_verdict,
    input  tbt_chan_status_t   [NUM_CHANNELS-1:0]                      arb_all_chan_status,
    input  logic                                                       queue_fsm_busy_s12,
    input  tbt_pair_state_e                                            view_state,
    input  logic                                                       view_short,
    input  logic                                                       view_armed,
    input  logic                                                       view_halt,
    input  logic                                                       view_in_flight,
    input  logic                                                       view_active,
    input  logic                                                       view_ahead,
    input  tbt_emask_t                                                 view_mask,
    input  logic               [             1:0]                      view_index,
    output tbt_lane_update_t                                           decision_update,
    output logic                                                       decide_fsm_order,
    output tbt_lane_action_t                                           lane_risk_action,
    output logic                                                       fsm_evt_valid,
    output tbt_event_t                                                 fsm_evt
);

  // Deadlines are added up a cycle ahead, since now moves by one a cycle. A timeout of 0
  // starts no deadline, so the pending state waits for the host.
  logic [DEADLINE_W-1:0] cooldown_end_s12;
  logic [DEADLINE_W-1:0] timeout_end_s12;
  logic                  timeout_set_s12;

  always_ff @(posedge clk) begin
    cooldown_end_s12 <= now + 1'b1 + ctx_cooldown_s11;
    timeout_end_s12  <= now + 1'b1 + ctx_timeout_s11;
    timeout_set_s12  <= ctx_timeout_s11 != '0;
  end

  // Channel status, taken a cycle before the decision to keep the arbiter's status logic off the
  // pair state update. A stale or gap change therefore reaches decisions one cycle later.
  logic [NUM_CHANNELS-1:0] chan_blocked_s12;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_blocked_s12 <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        chan_blocked_s12[c] <= arb_all_chan_status[c].stale || arb_all_chan_status[c].gap;
      end
    end
  end

  // Decision
  logic            live_now;
  logic            valid_now;
  tbt_emask_t      dep_now;
  logic            inhibit;
  logic            halted;
  logic            can_act;
  logic            cooling;
  logic            enter_short;
  logic            enter_long;
  logic            leave;
  logic            act;
  logic            shadow;
  logic            rearm;
  tbt_action_e     action;
  tbt_order_side_e side_a;
  tbt_order_side_e side_b;

  // The decision depends on the message's mask and on the version it read. A mask can name a
  // third frame only if a moved leg's pair were not held until its old frames closed, and a
  // decision that would need a third version then does nothing.
  assign dep_now = (ctx_s12.dep & ~arb_all_verdict.good) | view_mask;
  assign live_now = ctx_s12.valid && ((ctx_s12.dep & arb_all_verdict.bad) == '0);
  assign valid_now = live_now && !((view_index == 2'd2) && (dep_now != view_mask));
  assign inhibit = ctx_s12.inhibit || !ctx_s12.z_valid || (ctx_s12.parity_error != '0)
      || lane_fsm_remap_s12 || chan_blocked_s12[ctx_s12.channel_a]
      || chan_blocked_s12[ctx_s12.channel_b];
  assign halted = view_halt || (view_state == PAIR_HALTED);
  assign can_act = valid_now && !inhibit && (ctx_s12.mode != MODE_OFF) && !view_in_flight
      && !queue_fsm_busy_s12 && !halted;
  assign cooling = view_active && view_ahead;
  assign enter_short = (view_state == PAIR_FLAT) && view_armed && !cooling
      && math_fsm_compare_s12.at_or_above_entry;
  assign enter_long = (view_state == PAIR_FLAT) && view_armed && !cooling
      && !math_fsm_compare_s12.at_or_above_entry && math_fsm_compare_s12.at_or_below_minus_entry;
  assign leave = ((view_state == PAIR_LONG) && math_fsm_compare_s12.at_or_above_minus_exit)
      || ((view_state == PAIR_SHORT) && math_fsm_compare_s12.at_or_below_exit);
  assign act = can_act && (enter_short || enter_long || leave);
  assign shadow = ctx_s12.mode == MODE_SHADOW;
  assign rearm = valid_now && ctx_s12.z_valid && !lane_fsm_remap_s12
      && math_fsm_compare_s12.inside_rearm;

  always_comb begin
    if (enter_short) begin
      action = ACT_ENTER_SHORT;
    end else if (enter_long) begin
      action = ACT_ENTER_LONG;
    end else begin
      action = ACT_EXIT;
    end
  end

  // Leg A buys when entering long or leaving short
  assign side_a = ((action == ACT_ENTER_LONG) || ((action == ACT_EXIT) && view_short))
      ? ORDER_BUY : ORDER_SELL;
  assign side_b = (side_a == ORDER_BUY) ? ORDER_SELL : ORDER_BUY;

  always_comb begin
    decision_update     = '0;
    decision_update.row = ctx_s12.row;
    decision_update.dep = dep_now;
    if (act) begin
      decision_update.op.kind = OP_ACT;
      if (shadow) begin
        if (action == ACT_EXIT) begin
          decision_update.op.state           = PAIR_FLAT;
          decision_update.op.deadline_active = 1'b1;
          decision_update.op.deadline        = cooldown_end_s12;
        end else begin
          decision_update.op.state      = enter_short ? PAIR_SHORT : PAIR_LONG;
          decision_update.op.short_side = enter_short;
        end
      end else begin
        decision_update.op.state = (action == ACT_EXIT) ? PAIR_EXIT_PENDING : PAIR_ENTRY_PENDING;
        decision_update.op.short_side = (action == ACT_EXIT) ? view_short : enter_short;
        decision_update.op.in_flight = 1'b1;
        decision_update.op.deadline_active = timeout_set_s12;
        decision_update.op.deadline = timeout_end_s12;
      end
    end else if (rearm) begin
      decision_update.op.kind  = OP_ARM;
      decision_update.op.armed = 1'b1;
    end
  end

  // Action to the risk gate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_risk_action <= '0;
    end else begin
      lane_risk_action.valid                <= act && !shadow;
      lane_risk_action.early                <= ctx_s12.early;
      lane_risk_action.replay               <= ctx_s12.replay;
      lane_risk_action.dep                  <= dep_now;
      lane_risk_action.epoch                <= ctx_s12.epoch;
      lane_risk_action.channel              <= ctx_s12.channel;
      lane_risk_action.stamp                <= ctx_s12.stamp;
      lane_risk_action.pair                 <= {ctx_s12.row, LANE_W'(LANE)};
      lane_risk_action.action               <= act ? action : ACT_NONE;
      lane_risk_action.shadow               <= 1'b0;
      lane_risk_action.z_report             <= math_fsm_z_report_s12;
      lane_risk_action.z_saturated          <= math_fsm_z_saturated_s12;
      lane_risk_action.leg[0].valid         <= act && !shadow;
      lane_risk_action.leg[0].instrument    <= ctx_s12.instrument_a;
      lane_risk_action.leg[0].session       <= ctx_s12.session_a;
      lane_risk_action.leg[0].side          <= side_a;
      lane_risk_action.leg[0].qty           <= ctx_s12.qty_a;
      lane_risk_action.leg[0].price         <= check_fsm_order_s12[0][side_a].price;
      lane_risk_action.leg[0].headroom      <= check_fsm_headroom_s12[0][side_a];
      lane_risk_action.leg[0].precheck_fail <= check_fsm_order_s12[0][side_a].fail;
      lane_risk_action.leg[1].valid         <= act && !shadow && (ctx_s12.mode == MODE_BOTH_LEGS);
      lane_risk_action.leg[1].instrument    <= ctx_s12.instrument_b;
      lane_risk_action.leg[1].session       <= ctx_s12.session_b;
      lane_risk_action.leg[1].side          <= side_b;
      lane_risk_action.leg[1].qty           <= ctx_s12.qty_b;
      lane_risk_action.leg[1].price         <= check_fsm_order_s12[1][side_b].price;
      lane_risk_action.leg[1].headroom      <= check_fsm_headroom_s12[1][side_b];
      lane_risk_action.leg[1].precheck_fail <= check_fsm_order_s12[1][side_b].fail;
    end
  end

  // An action that goes to the gate, followed up to its risk result
  assign decide_fsm_order = act && !shadow;

  // Events
  always_comb begin
    fsm_evt       = '0;
    fsm_evt.unit  = UNIT_LANE;
    fsm_evt_valid = 1'b0;
    if (act && shadow) begin
      fsm_evt_valid = 1'b1;
      fsm_evt.code  = EVT_SHADOW;
      fsm_evt.flags = {3'b000, math_fsm_z_saturated_s12};
      fsm_evt.id    = 16'({ctx_s12.row, LANE_W'(LANE)});
      fsm_evt.aux   = {25'd0, decision_update.op.state, 2'd0, action};
      fsm_evt.data0 = 64'(signed'(math_fsm_z_report_s12));
      fsm_evt.data1 = {32'd0, 8'(ctx_s12.epoch), 6'd0, ctx_s12.channel, ctx_s12.stamp};
    end else if (live_now && (ctx_s12.parity_error != '0)) begin
      fsm_evt_valid = 1'b1;
      fsm_evt.code  = EVT_PARITY;
      fsm_evt.id    = 16'({ctx_s12.row, LANE_W'(LANE)});
      fsm_evt.aux   = {29'd0, ctx_s12.parity_error};
      fsm_evt.data1 = {32'd0, 8'(ctx_s12.epoch), 6'd0, ctx_s12.channel, ctx_s12.stamp};
    end
  end

endmodule
