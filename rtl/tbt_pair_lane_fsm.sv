// Trigger state machines of the lane's pairs. Every pair keeps its trigger state as a committed
// version and up to two speculative versions, each with the mask of open epochs it depends on. In
// one cycle the timeout scan, the verdict, the decision, the risk result, a host command and an
// order halt can all touch the state, and we apply them in that order, each on the result of the
// one before. Only the scan and the verdict work on every row. The other sources each read their
// row once and compute one update, and the cooldown compare is taken one cycle ahead of the decision.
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
    output tbt_emask_t         [    NUM_ROWS-1:0]                      fsm_remap_mask,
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

  // Newest version of the decision's row
  tbt_pair_state_e          view_state;
  logic                     view_short;
  logic                     view_armed;
  logic                     view_halt;
  logic                     view_in_flight;
  logic                     view_active;
  logic                     view_ahead;
  tbt_emask_t               view_mask;
  logic               [1:0] view_index;

  // Versions of the decision's row, read once for the view and for the update
  tbt_lane_versions_t       decide_read;

  always_comb begin
    decide_read = '0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ctx_s12.row == ROW_W'(r)) begin
        decide_read = without_deadlines(pair_ver[r]);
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

  // Decision
  tbt_lane_update_t decision_update;
  logic             decide_order;

  tbt_pair_lane_decide #(
      .LANE(LANE)
  ) u_decide (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .now                     (now),
      .ctx_cooldown_s11        (ctx_cooldown_s11),
      .ctx_timeout_s11         (ctx_timeout_s11),
      .ctx_s12                 (ctx_s12),
      .lane_fsm_remap_s12      (lane_fsm_remap_s12),
      .math_fsm_compare_s12    (math_fsm_compare_s12),
      .math_fsm_z_report_s12   (math_fsm_z_report_s12),
      .math_fsm_z_saturated_s12(math_fsm_z_saturated_s12),
      .check_fsm_order_s12     (check_fsm_order_s12),
      .check_fsm_headroom_s12  (check_fsm_headroom_s12),
      .arb_all_verdict         (arb_all_verdict),
      .arb_all_chan_status     (arb_all_chan_status),
      .queue_fsm_busy_s12      (queue_fsm_busy_s12),
      .view_state              (view_state),
      .view_short              (view_short),
      .view_armed              (view_armed),
      .view_halt               (view_halt),
      .view_in_flight          (view_in_flight),
      .view_active             (view_active),
      .view_ahead              (view_ahead),
      .view_mask               (view_mask),
      .view_index              (view_index),
      .decision_update         (decision_update),
      .decide_fsm_order        (decide_order),
      .lane_risk_action        (lane_risk_action),
      .fsm_evt_valid           (fsm_evt_valid),
      .fsm_evt                 (fsm_evt)
  );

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

  assign track_next_s13 = '{valid: decide_order, dep: decision_update.dep, row: ctx_s12.row};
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

  // Updates of the cycle. The decision, the risk result and the host command each read their row
  // once, settle it with the scan and the verdict as every row below does, and apply in order of
  // priority. A source whose row an earlier source also hits starts from that result instead.
  // The halt only sets flags, so every row takes it on its own.
  localparam int unsigned UPD_DECIDE = 0;
  localparam int unsigned UPD_RISK = 1;
  localparam int unsigned UPD_HOST = 2;
  localparam int unsigned UPD_HALT = 3;

  tbt_lane_update_t   [NUM_UPDATES-1:0] updates;
  logic               [NUM_UPDATES-1:0] update_hit;
  tbt_lane_versions_t [     UPD_HOST:0] update_read;
  tbt_lane_versions_t [     UPD_HOST:0] update_settled;
  tbt_lane_chain_t    [     UPD_HOST:0] update_start;
  tbt_lane_chain_t    [     UPD_HOST:0] update_result;
  logic               [            1:0] decide_newest;
  logic                                 decide_adds;
  logic               [ DEADLINE_W-1:0] decide_deadline;
  logic               [ DEADLINE_W-1:0] host_deadline;

  assign updates[UPD_DECIDE] = decision_update;
  assign updates[UPD_RISK] = risk_update;
  assign updates[UPD_HOST] = host_update;
  assign updates[UPD_HALT] = halt_update;

  assign decide_deadline = written_deadline(
      decision_update.op.kind, decision_update.op.cooldown_end, decision_update.op.deadline
  );
  assign host_deadline = written_deadline(
      host_update.op.kind, host_update.op.cooldown_end, host_update.op.deadline
  );

  always_comb begin
    for (int u = 0; u < NUM_UPDATES; u++) begin
      update_hit[u] = updates[u].op.kind != OP_NONE;
    end
  end

  // Row reads of the risk result and the host command
  always_comb begin
    update_read = '0;
    update_read[UPD_DECIDE] = decide_read;
    for (int u = UPD_RISK; u <= UPD_HOST; u++) begin
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (updates[u].row == ROW_W'(r)) begin
          update_read[u] = without_deadlines(pair_ver[r]);
        end
      end
    end
  end

  always_comb begin
    for (int u = 0; u <= UPD_HOST; u++) begin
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
    tbt_lane_pair_t newest;
    tbt_lane_pair_t written;
    logic           writes;
    update_start[UPD_DECIDE] = '{
        versions: update_settled[UPD_DECIDE],
        deadline_from: {NUM_VERSIONS{DEADLINE_KEEP}}
    };
    update_result[UPD_DECIDE] = update_start[UPD_DECIDE];
    decide_newest = update_start[UPD_DECIDE].versions.count;
    decide_adds = 1'b0;
    newest = version_value(update_start[UPD_DECIDE].versions.value, decide_newest);
    written = apply_update(newest, decision_update.op);
    writes = writes_deadline(newest.state, decision_update.op.kind, decision_update.op.state);
    if (decision_update.dep == version_mask(
            update_start[UPD_DECIDE].versions.mask, decide_newest
        )) begin
      for (int k = 0; k < NUM_VERSIONS; k++) begin
        if (k == int'(decide_newest)) begin
          update_result[UPD_DECIDE].versions.value[k] = written;
          if (writes) begin
            update_result[UPD_DECIDE].deadline_from[k] = DEADLINE_DECIDE;
          end
        end
      end
    end else if (decide_newest != 2'd2) begin
      for (int k = 1; k < NUM_VERSIONS; k++) begin
        if (k == int'(decide_newest) + 1) begin
          update_result[UPD_DECIDE].versions.value[k] = written;
          update_result[UPD_DECIDE].versions.mask[k]  = decision_update.dep;
          update_result[UPD_DECIDE].deadline_from[k]  = writes ? DEADLINE_DECIDE : DEADLINE_COPY;
        end
      end
      update_result[UPD_DECIDE].versions.count = decide_newest + 1'b1;
      decide_adds = 1'b1;
    end

    // Risk result: every version that holds the action
    update_start[UPD_RISK] = '{
        versions: update_settled[UPD_RISK],
        deadline_from: {NUM_VERSIONS{DEADLINE_KEEP}}
    };
    if (update_hit[UPD_DECIDE] && (updates[UPD_DECIDE].row == updates[UPD_RISK].row)) begin
      update_start[UPD_RISK] = update_result[UPD_DECIDE];
    end
    update_result[UPD_RISK] = update_start[UPD_RISK];
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      if ((k <= int'(update_start[UPD_RISK].versions.count))
          && update_start[UPD_RISK].versions.value[k].in_flight
          && ((risk_update.dep & ~update_start[UPD_RISK].versions.mask[k]) == '0)) begin
        update_result[UPD_RISK].versions.value[k] =
            apply_update(update_start[UPD_RISK].versions.value[k], risk_update.op);
      end
    end

    // Host command: every version
    update_start[UPD_HOST] = '{
        versions: update_settled[UPD_HOST],
        deadline_from: {NUM_VERSIONS{DEADLINE_KEEP}}
    };
    for (int earlier = 0; earlier < UPD_HOST; earlier++) begin
      if (update_hit[earlier] && (updates[earlier].row == updates[UPD_HOST].row)) begin
        update_start[UPD_HOST] = update_result[earlier];
      end
    end
    update_result[UPD_HOST] = update_start[UPD_HOST];
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      if (k <= int'(update_start[UPD_HOST].versions.count)) begin
        update_result[UPD_HOST].versions.value[k] =
            apply_update(update_start[UPD_HOST].versions.value[k], host_update.op);
        if (writes_deadline(
                update_start[UPD_HOST].versions.value[k].state,
                host_update.op.kind,
                host_update.op.state
            )) begin
          update_result[UPD_HOST].deadline_from[k] = DEADLINE_HOST;
        end
      end
    end
  end

  // Every row settles on its own and takes the result of the last source that hits it. The
  // versions only move under the decision, so the masks come from its result alone.
  logic [NUM_VERSIONS-1:0][1:0] row_source[NUM_ROWS];

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    tbt_lane_settled_t  settled;
    tbt_lane_versions_t ver_next;

    assign settled = collapse(
        scan_versions(pair_ver[r], 32'(scan_row) == r, scan_expired, scan_halts), arb_all_verdict
    );
    assign row_source[r] = settled.source;

    always_comb begin
      tbt_lane_chain_t last;
      logic            hit;
      last = '0;
      hit  = 1'b0;
      for (int u = 0; u <= UPD_HOST; u++) begin
        if (update_hit[u] && (updates[u].row == ROW_W'(r))) begin
          last = update_result[u];
          hit  = 1'b1;
        end
      end

      ver_next = settled.versions;
      if (update_hit[UPD_DECIDE] && (updates[UPD_DECIDE].row == ROW_W'(r))) begin
        ver_next.mask  = update_result[UPD_DECIDE].versions.mask;
        ver_next.count = update_result[UPD_DECIDE].versions.count;
      end
      if (hit) begin
        for (int k = 0; k < NUM_VERSIONS; k++) begin
          ver_next.value[k] = last.versions.value[k];
          case (last.deadline_from[k])
            DEADLINE_COPY:
            ver_next.value[k].deadline = settled.versions.value[(k>0)?k-1 : 0].deadline;
            DEADLINE_DECIDE: ver_next.value[k].deadline = decide_deadline;
            DEADLINE_HOST: ver_next.value[k].deadline = host_deadline;
            default: ver_next.value[k].deadline = settled.versions.value[k].deadline;
          endcase
        end
      end

      // Halt: every version
      if (update_hit[UPD_HALT] && (updates[UPD_HALT].row == ROW_W'(r))) begin
        for (int k = 0; k < NUM_VERSIONS; k++) begin
          if (k <= int'(ver_next.count)) begin
            ver_next.value[k].halt = 1'b1;
          end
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

  // Every open frame that a pair's trigger state depends on, which is the newest version's mask
  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      fsm_remap_mask[r] = '0;
      for (int k = 1; k < NUM_VERSIONS; k++) begin
        if (pair_ver[r].count >= 2'(k)) begin
          fsm_remap_mask[r] |= pair_ver[r].mask[k];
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
