// Trigger state machines of the lane's pairs and the decision in cycle 20.
// Every pair keeps its trigger state as a committed version and up to two speculative versions,
// each with the mask of open epochs it depends on. The decision reads the newest version and
// writes it back, or adds a version when its own mask is larger. In one cycle the timeout scan,
// the verdict, the decision, the risk result, a host command and an order halt can all touch the
// state, and we apply them in that order, each on the result of the one before. The scan, risk
// results, commands and halts write every version, each from its own value. The cooldown compare
// is taken one cycle ahead of the decision, so the decision only selects it.
module tbt_pair_lane_fsm
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned                  LANE        = 0,
    parameter int unsigned                  NUM_ROWS    = NUM_PAIRS / NUM_LANES,
    parameter logic        [DEADLINE_W-1:0] CYCLE_START = '0
) (
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic               [  DEADLINE_W-1:0]                      ctx_cooldown_s11,
    input  logic               [  DEADLINE_W-1:0]                      ctx_timeout_s11,
    input  logic               [       ROW_W-1:0]                      ctx_row_s11,
    input  tbt_lane_ctx_t                                              ctx_s12,
    input  logic                                                       lane_fsm_remap_s12,
    input  tbt_lane_compare_t                                          math_fsm_compare_s12,
    input  logic               [      ZREP_W-1:0]                      math_fsm_z_report_s12,
    input  logic                                                       math_fsm_z_saturated_s12,
    input  tbt_lane_precheck_t [             1:0][1:0]                 check_fsm_order_s12,
    input  logic signed        [             1:0][1:0][HEADROOM_W-1:0] check_fsm_headroom_s12,
    input  tbt_verdict_t                                               arb_all_verdict,
    input  tbt_chan_status_t   [NUM_CHANNELS-1:0]                      arb_all_chan_status,
    input  tbt_risk_result_t                                           risk_lane_result,
    input  logic                                                       queue_fsm_busy_s12,
    input  logic                                                       ord_lane_halt_valid,
    input  logic               [      PAIR_W-1:0]                      ord_lane_halt_pair,
    input  tbt_pair_cmd_t                                              host_fsm_cmd,
    input  logic               [  DEADLINE_W-1:0]                      host_fsm_cooldown,
    input  logic               [  DEADLINE_W-1:0]                      host_fsm_timeout,
    input  logic               [       ROW_W-1:0]                      host_fsm_status_row,
    output logic               [             7:0]                      fsm_host_status,
    output logic                                                       fsm_host_status_flag,
    output tbt_lane_action_t                                           lane_risk_action,
    output logic                                                       fsm_evt_valid,
    output tbt_event_t                                                 fsm_evt,
    output logic                                                       fsm_timeout_evt_valid,
    output tbt_event_t                                                 fsm_timeout_evt
);

  localparam int unsigned NUM_UPDATES = 4;
  localparam int unsigned SCAN_W = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1;

  // Per-pair state flops
  tbt_lane_versions_t                  pair_ver[NUM_ROWS];
  logic               [DEADLINE_W-1:0] now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now <= CYCLE_START;
    end else begin
      now <= now + 1'b1;
    end
  end

  // Version selects by a 2-bit index, written out so that index 3 reads version 0 and not past
  // the end of the arrays
  function automatic tbt_lane_pair_t version_value(input tbt_lane_pair_t [NUM_VERSIONS-1:0] value,
                                                   input logic [1:0] index);
    case (index)
      2'd1: return value[1];
      2'd2: return value[2];
      default: return value[0];
    endcase
  endfunction

  function automatic tbt_emask_t version_mask(input tbt_emask_t [NUM_VERSIONS-1:0] mask,
                                              input logic [1:0] index);
    case (index)
      2'd1: return mask[1];
      2'd2: return mask[2];
      default: return mask[0];
    endcase
  endfunction

  function automatic logic version_bit(input logic [NUM_VERSIONS-1:0] bits,
                                       input logic [1:0] index);
    case (index)
      2'd1: return bits[1];
      2'd2: return bits[2];
      default: return bits[0];
    endcase
  endfunction

  function automatic logic [1:0] version_source(input logic [NUM_VERSIONS-1:0][1:0] source,
                                                input logic [1:0] index);
    case (index)
      2'd1: return source[1];
      2'd2: return source[2];
      default: return source[0];
    endcase
  endfunction

  // Newest version left after the bad mask, so that its value need not wait for the collapse
  function automatic logic [1:0] newest_kept(
      input logic [1:0] count, input tbt_emask_t [NUM_VERSIONS-1:1] mask, input tbt_emask_t bad);
    logic [1:0] kept;
    kept = count;
    if ((count != 2'd0) && ((mask[1] & bad) != '0)) begin
      kept = 2'd0;
    end else if ((count == 2'd2) && ((mask[2] & bad) != '0)) begin
      kept = 2'd1;
    end
    return kept;
  endfunction

  // Verdict on the versions of one pair: drop every version that holds a bad id, clear the good
  // ids, promote the newest version whose mask is empty, and keep the newer of two equal masks.
  // source[k] names the version whose value ends up at index k.
  typedef struct packed {
    tbt_lane_versions_t           versions;
    logic [NUM_VERSIONS-1:0][1:0] source;
  } settled_t;

  function automatic settled_t collapse(input tbt_lane_versions_t versions,
                                        input tbt_verdict_t verdict);
    logic [NUM_VERSIONS-1:0][1:0] source;
    tbt_lane_versions_t next;
    logic [1:0] kept;
    tbt_emask_t older;
    tbt_emask_t newer;
    next = versions;
    source = {2'd2, 2'd1, 2'd0};
    kept = newest_kept(versions.count, versions.mask[NUM_VERSIONS-1:1], verdict.bad);
    older = versions.mask[1] & ~verdict.good;
    newer = versions.mask[2] & ~verdict.good;
    next.count = kept;
    next.mask[1] = older;
    next.mask[2] = newer;
    if (kept == 2'd1) begin
      if (older == '0) begin
        next.value[0] = versions.value[1];
        source[0] = 2'd1;
        next.count = 2'd0;
      end
    end else if (kept == 2'd2) begin
      if (newer == '0) begin
        next.value[0] = versions.value[2];
        source[0] = 2'd2;
        next.count = 2'd0;
      end else if (older == '0) begin
        next.value[0] = versions.value[1];
        next.value[1] = versions.value[2];
        next.mask[1] = newer;
        source[0] = 2'd1;
        source[1] = 2'd2;
        next.count = 2'd1;
      end else if (older == newer) begin
        next.value[1] = versions.value[2];
        source[1] = 2'd2;
        next.count = 2'd1;
      end
    end
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      if (k > int'(next.count)) begin
        next.mask[k] = '0;
      end
    end
    next.mask[0] = '0;
    return '{versions: next, source: source};
  endfunction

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

  // Cooldown compare of the next decision's row, on the deadlines as they stand one cycle
  // before it. The versions can move in that cycle, so each result follows its version to its new
  // index. A deadline written in that cycle always comes with the armed flag cleared, so the
  // older value it is compared against can never let an entry through.
  logic [NUM_VERSIONS-1:0]      ahead_s11;
  logic [NUM_VERSIONS-1:0]      ahead_s12;
  logic [NUM_VERSIONS-1:0][1:0] source_s11;

  always_comb begin
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      logic [DEADLINE_W-1:0] deadline;
      deadline = '0;
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (ctx_row_s11 == ROW_W'(r)) begin
          deadline = pair_ver[r].value[k].deadline;
        end
      end
      ahead_s11[k] = !deadline_reached(now + 1'b1, deadline);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      ahead_s12[k] <= version_bit(ahead_s11, source_s11[k]);
    end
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
  tbt_pair_state_e          view_state;
  logic                     view_short;
  logic                     view_armed;
  logic                     view_halt;
  logic                     view_in_flight;
  logic                     view_active;
  logic                     view_ahead;
  logic                     live_now;
  logic                     valid_now;
  tbt_emask_t               dep_now;
  tbt_emask_t               view_mask;
  logic               [1:0] view_index;
  logic                     inhibit;
  logic                     halted;
  logic                     can_act;
  logic                     cooling;
  logic                     enter_short;
  logic                     enter_long;
  logic                     leave;
  logic                     act;
  logic                     shadow;
  logic                     rearm;
  tbt_action_e              action;
  tbt_order_side_e          side_a;
  tbt_order_side_e          side_b;

  // Versions of the decision's row, read once for the view and for the update
  tbt_lane_versions_t       decide_read;

  always_comb begin
    decide_read = '0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ctx_s12.row == ROW_W'(r)) begin
        decide_read = pair_ver[r];
      end
    end
  end

  // The newest version that this cycle's bad mask leaves. The decision needs no deadline, only
  // whether one is running.
  always_comb begin
    view_index =
        newest_kept(decide_read.count, decide_read.mask[NUM_VERSIONS-1:1], arb_all_verdict.bad);
    view_mask = version_mask(decide_read.mask, view_index) & ~arb_all_verdict.good;
    view_state = version_value(decide_read.value, view_index).state;
    view_short = version_value(decide_read.value, view_index).short_side;
    view_armed = version_value(decide_read.value, view_index).armed;
    view_halt = version_value(decide_read.value, view_index).halt;
    view_in_flight = version_value(decide_read.value, view_index).in_flight;
    view_active = version_value(decide_read.value, view_index).deadline_active;
    view_ahead = version_bit(ahead_s12, view_index);
  end

  // The decision depends on the message's mask and on the version it read. A mask can name a
  // third frame only after a leg moved to another channel with frames open, and a decision that
  // would need a third version then does nothing.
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

  tbt_lane_update_t decision_update;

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

  // Actions waiting for their risk result in cycle 23
  typedef struct packed {
    logic             valid;
    tbt_emask_t       dep;
    logic [ROW_W-1:0] row;
  } track_t;

  track_t track_s13;
  track_t track_s14;
  track_t track_s15;
  track_t track_next_s13;
  track_t track_next_s14;
  track_t track_next_s15;

  function automatic track_t track_verdict(input track_t track, input tbt_verdict_t verdict);
    track_t next;
    next = track;
    if ((track.dep & verdict.bad) != '0) begin
      next.valid = 1'b0;
    end
    next.dep = track.dep & ~verdict.good;
    return next;
  endfunction

  assign track_next_s13 = '{valid: act && !shadow, dep: dep_now, row: ctx_s12.row};
  assign track_next_s14 = track_verdict(track_s13, arb_all_verdict);
  assign track_next_s15 = track_verdict(track_s14, arb_all_verdict);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_s13 <= '0;
      track_s14 <= '0;
      track_s15 <= '0;
    end else begin
      track_s13 <= track_next_s13;
      track_s14 <= track_next_s14;
      track_s15 <= track_next_s15;
    end
  end

  // A result of an action that lost its decision to a bad verdict is ignored. The result names
  // the action's mask, and the action is held by the versions whose masks contain it.
  logic             track_valid_now;
  tbt_lane_update_t risk_update;

  assign track_valid_now = track_s15.valid && ((track_s15.dep & arb_all_verdict.bad) == '0);

  always_comb begin
    risk_update     = '0;
    risk_update.row = track_s15.row;
    risk_update.dep = risk_lane_result.dep & ~arb_all_verdict.good;
    if (risk_lane_result.valid && track_valid_now && (risk_lane_result.row == track_s15.row)
        && ((risk_lane_result.dep & arb_all_verdict.bad) == '0)) begin
      risk_update.op.kind = risk_lane_result.pass ? OP_RISK_PASS : OP_RISK_FAIL;
    end
  end

  // Host command, written to every version one cycle after it arrives
  tbt_pair_cmd_t                     host_cmd_q;
  logic             [DEADLINE_W-1:0] host_cooldown_end_q;
  logic             [DEADLINE_W-1:0] host_timeout_end_q;
  logic                              host_timeout_set_q;
  tbt_lane_update_t                  host_update;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_cmd_q <= '0;
    end else begin
      host_cmd_q <= host_fsm_cmd;
    end
  end

  always_ff @(posedge clk) begin
    host_cooldown_end_q <= now + 1'b1 + host_fsm_cooldown;
    host_timeout_end_q  <= now + 1'b1 + host_fsm_timeout;
    host_timeout_set_q  <= host_fsm_timeout != '0;
  end

  always_comb begin
    host_update = '0;
    host_update.row = host_cmd_q.row;
    host_update.op.state = host_cmd_q.force_state;
    host_update.op.cooldown_end = host_cooldown_end_q;
    host_update.op.deadline = host_timeout_end_q;
    host_update.op.deadline_active = host_timeout_set_q
        && ((host_cmd_q.force_state == PAIR_ENTRY_PENDING)
            || (host_cmd_q.force_state == PAIR_EXIT_PENDING));
    if (host_cmd_q.valid) begin
      case (host_cmd_q.cmd)
        HCMD_CONFIRM_FILL: host_update.op.kind = OP_CONFIRM;
        HCMD_REJECT:       host_update.op.kind = OP_REJECT;
        HCMD_CLEAR_HALT:   host_update.op.kind = OP_CLEAR_HALT;
        HCMD_FORCE_STATE:  host_update.op.kind = OP_FORCE;
        default:           host_update.op.kind = OP_NONE;
      endcase
    end
  end

  // Halt from the order builder
  tbt_lane_update_t halt_update;

  always_comb begin
    halt_update     = '0;
    halt_update.row = ROW_W'(ord_lane_halt_pair >> LANE_W);
    if (ord_lane_halt_valid && (ord_lane_halt_pair[LANE_W-1:0] == LANE_W'(LANE))) begin
      halt_update.op.kind = OP_HALT;
    end
  end

  // Timeout scan, one row every cycle. It raises pending timeouts and clears every deadline
  // that has passed, so that no deadline is left to look ahead again after the counter wraps.
  // The event follows the newest version that this cycle's bad mask leaves.
  logic               [      SCAN_W-1:0] scan_row;
  logic                                  timeout_event;
  tbt_lane_versions_t                    scan_ver;
  logic               [             1:0] scan_view_index;
  logic               [NUM_VERSIONS-1:0] scan_expired;
  logic               [NUM_VERSIONS-1:0] scan_halts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_row <= '0;
    end else begin
      scan_row <= (32'(scan_row) == NUM_ROWS - 1) ? '0 : scan_row + 1'b1;
    end
  end

  always_comb begin
    scan_ver = '0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (32'(scan_row) == r) begin
        scan_ver = pair_ver[r];
      end
    end
    scan_view_index =
        newest_kept(scan_ver.count, scan_ver.mask[NUM_VERSIONS-1:1], arb_all_verdict.bad);
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      scan_expired[k] = (k <= int'(scan_ver.count)) && scan_ver.value[k].deadline_active
          && deadline_reached(now, scan_ver.value[k].deadline);
      scan_halts[k] = scan_expired[k] && !scan_ver.value[k].halt
          && ((scan_ver.value[k].state == PAIR_ENTRY_PENDING)
              || (scan_ver.value[k].state == PAIR_EXIT_PENDING));
    end
  end

  assign timeout_event = version_bit(scan_halts, scan_view_index);

  // Updates of the cycle. Each source reads its row once and settles it with the scan and the
  // verdict, as every row below does. The sources then apply in order of priority, and a source
  // whose row an earlier source also hits starts from that source's result instead of its read.
  function automatic tbt_lane_versions_t scan_versions(
      input tbt_lane_versions_t versions, input logic hit, input logic [NUM_VERSIONS-1:0] expired,
      input logic [NUM_VERSIONS-1:0] halts);
    tbt_lane_versions_t next;
    next = versions;
    if (hit) begin
      for (int k = 0; k < NUM_VERSIONS; k++) begin
        if (expired[k]) begin
          next.value[k].deadline_active = 1'b0;
        end
        if (halts[k]) begin
          next.value[k].halt = 1'b1;
        end
      end
    end
    return next;
  endfunction

  localparam int unsigned UPD_DECIDE = 0;
  localparam int unsigned UPD_RISK = 1;
  localparam int unsigned UPD_HOST = 2;
  localparam int unsigned UPD_HALT = 3;

  tbt_lane_update_t   [NUM_UPDATES-1:0] updates;
  logic               [NUM_UPDATES-1:0] update_hit;
  tbt_lane_versions_t [NUM_UPDATES-1:0] update_read;
  tbt_lane_versions_t [NUM_UPDATES-1:0] update_settled;
  tbt_lane_versions_t [NUM_UPDATES-1:0] update_start;
  tbt_lane_versions_t [NUM_UPDATES-1:0] update_result;
  logic               [            1:0] decide_newest;
  logic                                 decide_adds;

  assign updates[UPD_DECIDE] = decision_update;
  assign updates[UPD_RISK]   = risk_update;
  assign updates[UPD_HOST]   = host_update;
  assign updates[UPD_HALT]   = halt_update;

  always_comb begin
    for (int u = 0; u < NUM_UPDATES; u++) begin
      update_hit[u] = updates[u].op.kind != OP_NONE;
    end
  end

  // Row reads of the risk result, the host command and the halt
  always_comb begin
    update_read = '0;
    update_read[UPD_DECIDE] = decide_read;
    for (int u = UPD_RISK; u < NUM_UPDATES; u++) begin
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (updates[u].row == ROW_W'(r)) begin
          update_read[u] = pair_ver[r];
        end
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NUM_UPDATES; u++) begin
      update_settled[u] = collapse(
        scan_versions(
          update_read[u], 32'(scan_row) == 32'(updates[u].row), scan_expired, scan_halts
        ),
        arb_all_verdict
      ).versions;
    end
  end

  // Decision: overwrite the newest version when the masks match, otherwise add one. A mask holds
  // two ids at most, so a third version is never needed.
  always_comb begin
    tbt_lane_pair_t written;
    update_start[UPD_DECIDE] = update_settled[UPD_DECIDE];
    update_result[UPD_DECIDE] = update_start[UPD_DECIDE];
    decide_newest = update_start[UPD_DECIDE].count;
    decide_adds = 1'b0;
    written = apply_update(version_value(update_start[UPD_DECIDE].value, decide_newest),
                           decision_update.op);
    if (decision_update.dep == version_mask(update_start[UPD_DECIDE].mask, decide_newest)) begin
      for (int k = 0; k < NUM_VERSIONS; k++) begin
        if (k == int'(decide_newest)) begin
          update_result[UPD_DECIDE].value[k] = written;
        end
      end
    end else if (decide_newest != 2'd2) begin
      for (int k = 1; k < NUM_VERSIONS; k++) begin
        if (k == int'(decide_newest) + 1) begin
          update_result[UPD_DECIDE].value[k] = written;
          update_result[UPD_DECIDE].mask[k]  = decision_update.dep;
        end
      end
      update_result[UPD_DECIDE].count = decide_newest + 1'b1;
      decide_adds = 1'b1;
    end

    // Risk result: every version that holds the action
    update_start[UPD_RISK] = update_settled[UPD_RISK];
    if (update_hit[UPD_DECIDE] && (updates[UPD_DECIDE].row == updates[UPD_RISK].row)) begin
      update_start[UPD_RISK] = update_result[UPD_DECIDE];
    end
    update_result[UPD_RISK] = update_start[UPD_RISK];
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      if ((k <= int'(update_start[UPD_RISK].count)) && update_start[UPD_RISK].value[k].in_flight
          && ((risk_update.dep & ~update_start[UPD_RISK].mask[k]) == '0)) begin
        update_result[UPD_RISK].value[k] =
            apply_update(update_start[UPD_RISK].value[k], risk_update.op);
      end
    end

    // Host command and halt: every version
    for (int u = UPD_HOST; u < NUM_UPDATES; u++) begin
      update_start[u] = update_settled[u];
      for (int earlier = 0; earlier < u; earlier++) begin
        if (update_hit[earlier] && (updates[earlier].row == updates[u].row)) begin
          update_start[u] = update_result[earlier];
        end
      end
      update_result[u] = update_start[u];
      for (int k = 0; k < NUM_VERSIONS; k++) begin
        if (k <= int'(update_start[u].count)) begin
          update_result[u].value[k] = apply_update(update_start[u].value[k], updates[u].op);
        end
      end
    end
  end

  // Every row settles on its own, and takes the result of the last source that hits it
  logic [NUM_VERSIONS-1:0][1:0] row_source[NUM_ROWS];

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    settled_t           settled;
    tbt_lane_versions_t ver_next;

    assign settled = collapse(
        scan_versions(pair_ver[r], 32'(scan_row) == r, scan_expired, scan_halts), arb_all_verdict
    );
    assign row_source[r] = settled.source;

    always_comb begin
      ver_next = settled.versions;
      for (int u = 0; u < NUM_UPDATES; u++) begin
        if (update_hit[u] && (updates[u].row == ROW_W'(r))) begin
          ver_next = update_result[u];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pair_ver[r] <= '0;
      end else begin
        pair_ver[r] <= ver_next;
      end
    end
  end

  // Version moves of the next decision's row, for its cooldown compare
  always_comb begin
    source_s11 = {2'd2, 2'd1, 2'd0};
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ctx_row_s11 == ROW_W'(r)) begin
        source_s11 = row_source[r];
      end
    end
    if (update_hit[UPD_DECIDE] && decide_adds && (decision_update.row == ctx_row_s11)
        && (32'(ctx_row_s11) < NUM_ROWS)) begin
      for (int k = 1; k < NUM_VERSIONS; k++) begin
        if (k == int'(decide_newest) + 1) begin
          source_s11[k] = version_source(source_s11, decide_newest);
        end
      end
    end
  end

  // Host status, committed version
  logic [SCAN_W-1:0] status_row;

  assign status_row = SCAN_W'(host_fsm_status_row);

  always_comb begin
    fsm_host_status      = '0;
    fsm_host_status_flag = 1'b0;
    if (32'(host_fsm_status_row) < NUM_ROWS) begin
      fsm_host_status = {
        pair_ver[status_row].value[0].deadline_active,
        pair_ver[status_row].value[0].halt,
        pair_ver[status_row].value[0].in_flight,
        pair_ver[status_row].value[0].armed,
        pair_ver[status_row].value[0].short_side,
        pair_ver[status_row].value[0].halt ? PAIR_HALTED : pair_ver[status_row].value[0].state
      };
      fsm_host_status_flag = pair_ver[status_row].count != 2'd0;
    end
  end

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

  always_comb begin
    fsm_timeout_evt       = '0;
    fsm_timeout_evt.unit  = UNIT_LANE;
    fsm_timeout_evt.code  = EVT_PENDING_TIMEOUT;
    fsm_timeout_evt.id    = 16'({ROW_W'(scan_row), LANE_W'(LANE)});
    fsm_timeout_evt.aux   = {29'd0, version_value(scan_ver.value, scan_view_index).state};
    fsm_timeout_evt.data0 = 64'(version_value(scan_ver.value, scan_view_index).deadline);
    fsm_timeout_evt.data1 = 64'(now);
    fsm_timeout_evt_valid = timeout_event;
  end

endmodule
