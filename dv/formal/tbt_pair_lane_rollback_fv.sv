// Lane mirrors and pair versions after a bad frame equal those before it
module tbt_pair_lane_rollback_fv
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned NUM_ROWS_P        = 2,
    parameter int unsigned NUM_INSTRUMENTS_P = 4
) (
    input logic                                                       clk,
    input tbt_book_lane_t                                             book_lane_msg,
    input tbt_verdict_t                                               arb_all_verdict,
    input logic                                                       host_mirror_inject,
    input logic                                                       host_mirror_reset,
    input logic               [       ROW_W-1:0]                      host_row,
    input logic               [  DEADLINE_W-1:0]                      ctx_cooldown_s11,
    input logic               [  DEADLINE_W-1:0]                      ctx_timeout_s11,
    input logic               [       ROW_W-1:0]                      ctx_row_s11,
    input tbt_lane_ctx_t                                              ctx_s12,
    input logic                                                       remap_s12,
    input tbt_lane_compare_t                                          compare_s12,
    input logic               [      ZREP_W-1:0]                      z_report_s12,
    input logic                                                       z_saturated_s12,
    input tbt_lane_precheck_t [             1:0][1:0]                 order_s12,
    input logic signed        [             1:0][1:0][HEADROOM_W-1:0] headroom_s12,
    input tbt_chan_status_t   [NUM_CHANNELS-1:0]                      arb_all_chan_status,
    input tbt_risk_result_t                                           risk_lane_result,
    input logic                                                       queue_busy_s12,
    input logic                                                       ord_lane_halt_valid,
    input logic               [      PAIR_W-1:0]                      ord_lane_halt_pair,
    input tbt_pair_cmd_t                                              host_cmd,
    input logic               [  DEADLINE_W-1:0]                      host_cooldown,
    input logic               [  DEADLINE_W-1:0]                      host_timeout,
    input logic                                                       frame_open,
    input logic               [     EPOCH_W-1:0]                      frame_epoch
);

  localparam int unsigned ROW_ADDR_W = (NUM_ROWS_P > 1) ? $clog2(NUM_ROWS_P) : 1;
  localparam int unsigned MIRROR_W = $bits(tbt_lane_mirror_t);

  logic rst_n;
  logic started_q;

  // Reset in the first cycle only
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Lane entry, cycle 8, as tbt_pair_lane takes a message
  logic msg_take;
  logic msg_bad;
  logic [ROW_ADDR_W-1:0] msg_row;
  logic [NUM_ROWS_P-1:0] mirror_written;
  logic msg_written;

  assign msg_row = ROW_ADDR_W'(book_lane_msg.slot.row);
  assign msg_bad = book_lane_msg.open && arb_all_verdict.bad[book_lane_msg.epoch];
  assign msg_take = book_lane_msg.valid && book_lane_msg.slot.valid
      && (32'(book_lane_msg.slot.row) < NUM_ROWS_P) && (!msg_bad || book_lane_msg.refresh);

  always_comb begin
    msg_written = 1'b0;
    for (int r = 0; r < NUM_ROWS_P; r++) begin
      if (msg_row == ROW_ADDR_W'(r)) begin
        msg_written = mirror_written[r];
      end
    end
  end

  tbt_lane_msg_t                  msg_s1;
  logic          [  HPRICE_W-1:0] mid_s1;
  logic          [  HPRICE_W-1:0] committed_mid_s1;
  logic                           refresh_s1;
  logic                           speculative_s1;
  logic                           bad_s1;
  logic          [NUM_ROWS_P-1:0] row_hit_s1;
  logic                           valid_s1;
  logic                           open_s1;
  logic                           written_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= msg_take;
    end
  end

  always_ff @(posedge clk) begin
    if (msg_take) begin
      msg_s1 <= '{
          epoch: book_lane_msg.epoch,
          channel: book_lane_msg.channel,
          instrument: book_lane_msg.instrument,
          session: book_lane_msg.session,
          slot: book_lane_msg.slot,
          inhibit: book_lane_msg.inhibit,
          top: book_lane_msg.top,
          committed: book_lane_msg.committed
      };
      mid_s1 <= HPRICE_W'(book_lane_msg.top.bid_price) + HPRICE_W'(book_lane_msg.top.ask_price);
      committed_mid_s1 <= HPRICE_W'(book_lane_msg.committed.bid_price)
          + HPRICE_W'(book_lane_msg.committed.ask_price);
      refresh_s1 <= book_lane_msg.refresh;
      speculative_s1 <= book_lane_msg.speculative;
      bad_s1 <= msg_bad;
      for (int r = 0; r < NUM_ROWS_P; r++) begin
        row_hit_s1[r] <= msg_row == ROW_ADDR_W'(r);
      end
      open_s1 <= book_lane_msg.open && !arb_all_verdict.good[book_lane_msg.epoch]
          && !arb_all_verdict.bad[book_lane_msg.epoch];
      written_s1 <= msg_written;
    end
  end

  // Mirror RAM and merge
  logic                [NUM_ROWS_P-1:0][        1:0]              mirror_committed;
  logic                [NUM_ROWS_P-1:0][        1:0]              mirror_flag;
  logic                [NUM_ROWS_P-1:0][        1:0][EPOCH_W-1:0] mirror_writer;
  tbt_lane_mirror_t                                               mirror_read_s1;
  logic                                                           mirror_write;
  logic                [ROW_ADDR_W-1:0]                           mirror_write_row;
  tbt_lane_mirror_t                                               mirror_write_data;
  logic                [           1:0]                           committed_now_s1;
  logic                [           1:0]                           flag_now_s1;
  logic                [           1:0][EPOCH_W-1:0]              writer_s1;
  logic                                                           squash_s1;
  tbt_emask_t                                                     dep_s1;
  tbt_lane_leg_t       [           1:0]                           merged_s1;
  logic                [           1:0]                           leg_parity_error_s1;
  tbt_lane_committed_t [           1:0]                           committed_top_s1;

  tbt_ram_1r1w #(
      .DEPTH(NUM_ROWS_P),
      .WIDTH(MIRROR_W)
  ) u_mirror_ram (
      .clk  (clk),
      .we   (mirror_write),
      .waddr(mirror_write_row),
      .wdata(mirror_write_data),
      .re   (msg_take),
      .raddr(msg_row),
      .rdata(mirror_read_s1)
  );

  always_comb begin
    committed_now_s1 = '0;
    flag_now_s1      = '0;
    writer_s1        = '0;
    for (int r = 0; r < NUM_ROWS_P; r++) begin
      if (row_hit_s1[r]) begin
        committed_now_s1 = mirror_committed[r];
        flag_now_s1      = mirror_flag[r];
        writer_s1        = mirror_writer[r];
      end
    end
    for (int leg = 0; leg < 2; leg++) begin
      if (flag_now_s1[leg] && arb_all_verdict.good[writer_s1[leg]]) begin
        committed_now_s1[leg] = !committed_now_s1[leg];
      end
      if (arb_all_verdict.good[writer_s1[leg]] || arb_all_verdict.bad[writer_s1[leg]]) begin
        flag_now_s1[leg] = 1'b0;
      end
    end
  end

  tbt_pair_lane_mirror #(
      .NUM_ROWS(NUM_ROWS_P)
  ) u_mirror (
      .clk                (clk),
      .rst_n              (rst_n),
      .valid_s1           (valid_s1),
      .msg_s1             (msg_s1),
      .mid_s1             (mid_s1),
      .committed_mid_s1   (committed_mid_s1),
      .refresh_s1         (refresh_s1),
      .speculative_s1     (speculative_s1),
      .bad_s1             (bad_s1),
      .open_s1            (open_s1),
      .written_s1         (written_s1),
      .row_hit_s1         (row_hit_s1),
      .mirror_read_s1     (mirror_read_s1),
      .committed_now_s1   (committed_now_s1),
      .flag_now_s1        (flag_now_s1),
      .writer_s1          (writer_s1),
      .arb_all_verdict    (arb_all_verdict),
      .host_mirror_inject (host_mirror_inject),
      .mirror_committed   (mirror_committed),
      .mirror_flag        (mirror_flag),
      .mirror_writer      (mirror_writer),
      .squash_s1          (squash_s1),
      .dep_s1             (dep_s1),
      .merged_s1          (merged_s1),
      .leg_parity_error_s1(leg_parity_error_s1),
      .committed_top_s1   (committed_top_s1),
      .mirror_write       (mirror_write),
      .mirror_write_row   (mirror_write_row),
      .mirror_write_data  (mirror_write_data)
  );

  for (genvar r = 0; r < NUM_ROWS_P; r++) begin : g_written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mirror_written[r] <= 1'b0;
      end else if (mirror_write && row_hit_s1[r]) begin
        mirror_written[r] <= 1'b1;
      end else if (host_mirror_reset && (ROW_ADDR_W'(host_row) == ROW_ADDR_W'(r))) begin
        mirror_written[r] <= 1'b0;
      end
    end
  end

  // Trigger state machines. The math, the pre-checks and the decision's context are free inputs.
  logic             [           7:0] fsm_host_status;
  logic                              fsm_host_status_flag;
  tbt_emask_t       [NUM_ROWS_P-1:0] fsm_remap_mask;
  tbt_lane_action_t                  lane_risk_action;
  logic                              fsm_evt_valid;
  tbt_event_t                        fsm_evt;
  logic                              fsm_timeout_evt_valid;
  tbt_event_t                        fsm_timeout_evt;

  tbt_pair_lane_fsm #(
      .LANE    (0),
      .NUM_ROWS(NUM_ROWS_P)
  ) u_fsm (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctx_cooldown_s11        (ctx_cooldown_s11),
      .ctx_timeout_s11         (ctx_timeout_s11),
      .ctx_row_s11             (ctx_row_s11),
      .ctx_s12                 (ctx_s12),
      .lane_fsm_remap_s12      (remap_s12),
      .math_fsm_compare_s12    (compare_s12),
      .math_fsm_z_report_s12   (z_report_s12),
      .math_fsm_z_saturated_s12(z_saturated_s12),
      .check_fsm_order_s12     (order_s12),
      .check_fsm_headroom_s12  (headroom_s12),
      .arb_all_verdict         (arb_all_verdict),
      .arb_all_chan_status     (arb_all_chan_status),
      .risk_lane_result        (risk_lane_result),
      .queue_fsm_busy_s12      (queue_busy_s12),
      .ord_lane_halt_valid     (ord_lane_halt_valid),
      .ord_lane_halt_pair      (ord_lane_halt_pair),
      .host_fsm_cmd            (host_cmd),
      .host_fsm_cooldown       (host_cooldown),
      .host_fsm_timeout        (host_timeout),
      .host_fsm_status_row     (host_row),
      .fsm_host_status         (fsm_host_status),
      .fsm_host_status_flag    (fsm_host_status_flag),
      .fsm_remap_mask          (fsm_remap_mask),
      .lane_risk_action        (lane_risk_action),
      .fsm_evt_valid           (fsm_evt_valid),
      .fsm_evt                 (fsm_evt),
      .fsm_timeout_evt_valid   (fsm_timeout_evt_valid),
      .fsm_timeout_evt         (fsm_timeout_evt)
  );

  // Input rules
  always_comb begin
    if (rst_n) begin
      assume ((arb_all_verdict.good & arb_all_verdict.bad) == '0);
      assume (!msg_take || (book_lane_msg.instrument < INST_W'(NUM_INSTRUMENTS_P)));
    end
  end

  // Mirror entries as a read sees them. The RAM already holds every earlier write, and a row
  // never written reads as zero.
  tbt_lane_leg_t    [NUM_ROWS_P-1:0][1:0] seen_view;
  tbt_lane_leg_t    [NUM_ROWS_P-1:0][1:0] seen_committed;
  tbt_lane_mirror_t [NUM_ROWS_P-1:0]      seen_word;

  always_comb begin
    for (int r = 0; r < NUM_ROWS_P; r++) begin
      seen_word[r] = mirror_written[r] ? tbt_lane_mirror_t'(u_mirror_ram.g_flops.mem[r]) : '0;
      for (int leg = 0; leg < 2; leg++) begin
        seen_view[r][leg] = seen_word[r][mirror_committed[r][leg]^mirror_flag[r][leg]][leg];
        seen_committed[r][leg] = seen_word[r][mirror_committed[r][leg]][leg];
      end
    end
  end

  // Trigger state versions, well formed in every cycle
  tbt_lane_versions_t pair_ver[NUM_ROWS_P];

  always_comb begin
    for (int r = 0; r < NUM_ROWS_P; r++) begin
      pair_ver[r] = u_fsm.pair_ver[r];
    end
  end

  for (genvar r = 0; r < NUM_ROWS_P; r++) begin : g_form
    always_comb begin
      if (rst_n) begin
        versions_form :
        assert (pair_ver[r].count <= 2'd2 && pair_ver[r].mask[0] == '0
                && (pair_ver[r].count < 2'd1 || pair_ver[r].mask[1] != '0)
                && (pair_ver[r].count < 2'd2
                    || (pair_ver[r].mask[2] != '0 && pair_ver[r].mask[2] != pair_ver[r].mask[1])));
      end
    end
  end

  // The last mirror write is in the RAM by the next cycle
  always_comb begin
    if (rst_n && u_mirror.mirror_valid_s2) begin
      forward_current : assert (seen_word[u_mirror.mirror_row_s2] == u_mirror.mirror_word_s2);
    end
  end

  // Bad frame window. It opens at a cycle the solver picks with no message in cycle 9 and nothing
  // in the mirror or the versions naming the frame's id (F), and closes at the first bad verdict
  // on F (V). The state is checked in V+1. In the window F gets no good verdict, F's messages
  // never go to a leg that another frame holds open, and the host resets no mirror row. Other
  // frames, the rest of the host window and the order builder go on.
  typedef enum logic [1:0] {
    ROLL_IDLE,
    ROLL_OPEN,
    ROLL_CHECK
  } roll_e;

  roll_e               roll_q;
  logic  [EPOCH_W-1:0] epoch_q;
  logic                opening;
  logic                in_window;
  logic  [EPOCH_W-1:0] epoch;
  logic                frame_named;
  logic                frame_write;

  always_comb begin
    frame_named = 1'b0;
    for (int r = 0; r < NUM_ROWS_P; r++) begin
      for (int leg = 0; leg < 2; leg++) begin
        frame_named |= mirror_flag[r][leg] && mirror_writer[r][leg] == frame_epoch;
      end
      for (int k = 1; k < NUM_VERSIONS; k++) begin
        frame_named |= k <= int'(pair_ver[r].count) && pair_ver[r].mask[k][frame_epoch];
      end
    end
  end

  assign opening = roll_q == ROLL_IDLE && frame_open && !valid_s1 && !frame_named;
  assign in_window = opening || roll_q == ROLL_OPEN;
  assign epoch = opening ? frame_epoch : epoch_q;
  assign frame_write = valid_s1 && open_s1 && msg_s1.epoch == epoch;

  always_comb begin
    if (rst_n && in_window) begin
      assume (!arb_all_verdict.good[epoch]);
      assume (!frame_write || !flag_now_s1[msg_s1.slot.leg] || writer_s1[msg_s1.slot.leg] == epoch);
      assume (!host_mirror_reset);
    end
  end

  // Recorded state: the mirror and the versions as they would be had F written nothing. Every
  // other write is applied to it. The verdict, decision and mirror rules are written out here
  // apart from the RTL's, and only the operations on one version are the package's. A decision
  // is F's when its mask holds F, and a message's write when the message is open in F. A refresh
  // record of F still writes the committed top it carries, which the rollback keeps.
  typedef struct packed {
    tbt_lane_leg_t      view;
    tbt_lane_leg_t      entry;
    logic               flag;
    logic [EPOCH_W-1:0] writer;
  } record_leg_t;

  function automatic tbt_lane_versions_t verdict_rule(input tbt_lane_versions_t versions,
                                                      input tbt_verdict_t verdict);
    tbt_lane_versions_t next;
    next = versions;
    if (next.count >= 2'd1 && (next.mask[1] & verdict.bad) != '0) begin
      next.count = 2'd0;
    end else if (next.count == 2'd2 && (next.mask[2] & verdict.bad) != '0) begin
      next.count = 2'd1;
    end
    next.mask[1] = next.mask[1] & ~verdict.good;
    next.mask[2] = next.mask[2] & ~verdict.good;
    if (next.count == 2'd2 && next.mask[2] == '0) begin
      next.value[0] = next.value[2];
      next.count = 2'd0;
    end else if (next.count >= 2'd1 && next.mask[1] == '0) begin
      next.value[0] = next.value[1];
      next.value[1] = next.value[2];
      next.mask[1] = next.mask[2];
      next.count = next.count - 2'd1;
    end else if (next.count == 2'd2 && next.mask[1] == next.mask[2]) begin
      next.value[1] = next.value[2];
      next.count = 2'd1;
    end
    next.mask[0] = '0;
    return next;
  endfunction

  function automatic tbt_lane_versions_t recorded_next(input tbt_lane_versions_t versions,
                                                       input int row);
    tbt_lane_versions_t       next;
    tbt_lane_update_t         decision;
    logic               [1:0] newest;
    decision = u_fsm.decision_update;
    next = verdict_rule(
        scan_versions(
            versions, 32'(u_fsm.scan_row) == row, u_fsm.scan_expired, u_fsm.scan_halts
        ),
        arb_all_verdict
    );
    newest = next.count;
    if (u_fsm.update_hit[0] && decision.row == ROW_W'(row) && !decision.dep[epoch]) begin
      if (decision.dep == version_mask(next.mask, newest)) begin
        for (int k = 0; k < NUM_VERSIONS; k++) begin
          if (k == int'(newest)) begin
            next.value[k] = apply_update(next.value[k], decision.op);
          end
        end
      end else if (newest != 2'd2) begin
        for (int k = 1; k < NUM_VERSIONS; k++) begin
          if (k == int'(newest) + 1) begin
            next.value[k] = apply_update(version_value(next.value, newest), decision.op);
            next.mask[k]  = decision.dep;
          end
        end
        next.count = newest + 2'd1;
      end
    end
    for (int k = 0; k < NUM_VERSIONS; k++) begin
      if (k <= int'(next.count)) begin
        if (u_fsm.update_hit[1] && u_fsm.risk_update.row == ROW_W'(row) && next.value[k].in_flight
            && (u_fsm.risk_update.dep & ~next.mask[k]) == '0) begin
          next.value[k] = apply_update(next.value[k], u_fsm.risk_update.op);
        end
        if (u_fsm.update_hit[2] && u_fsm.host_update.row == ROW_W'(row)) begin
          next.value[k] = apply_update(next.value[k], u_fsm.host_update.op);
        end
        if (u_fsm.update_hit[3] && u_fsm.halt_update.row == ROW_W'(row)) begin
          next.value[k].halt = 1'b1;
        end
      end
    end
    return next;
  endfunction

  function automatic record_leg_t record_leg_next(input record_leg_t leg_state, input logic written,
                                                  input logic reset);
    record_leg_t next;
    next = leg_state;
    if (next.flag && arb_all_verdict.good[next.writer]) begin
      next.entry = next.view;
      next.flag  = 1'b0;
    end else if (next.flag && arb_all_verdict.bad[next.writer]) begin
      next.view = next.entry;
      next.flag = 1'b0;
    end
    if (written && frame_write && u_mirror.write_open_s1) begin
      next.view  = u_mirror.u_merge.own_committed_leg;
      next.entry = u_mirror.u_merge.own_committed_leg;
    end else if (written && u_mirror.write_open_s1) begin
      next.view   = u_mirror.u_merge.own_leg;
      next.flag   = 1'b1;
      next.writer = msg_s1.epoch;
      if (refresh_s1) begin
        next.entry = u_mirror.u_merge.own_committed_leg;
      end
    end else if (written) begin
      next.view  = u_mirror.u_merge.own_leg;
      next.entry = u_mirror.u_merge.own_leg;
    end
    if (reset) begin
      next.view  = '0;
      next.entry = '0;
    end
    return next;
  endfunction

  // A writer id counts only while its flag is set
  function automatic logic same_leg(input record_leg_t seen, input record_leg_t recorded);
    return seen.view == recorded.view && seen.entry == recorded.entry
        && seen.flag == recorded.flag && (!seen.flag || seen.writer == recorded.writer);
  endfunction

  tbt_lane_versions_t                       before_ver [NUM_ROWS_P];
  record_leg_t        [NUM_ROWS_P-1:0][1:0] before_leg;
  record_leg_t        [NUM_ROWS_P-1:0][1:0] seen_leg;

  always_comb begin
    for (int r = 0; r < NUM_ROWS_P; r++) begin
      for (int leg = 0; leg < 2; leg++) begin
        seen_leg[r][leg] = '{
            view: seen_view[r][leg],
            entry: seen_committed[r][leg],
            flag: mirror_flag[r][leg],
            writer: mirror_writer[r][leg]
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      roll_q  <= ROLL_IDLE;
      epoch_q <= '0;
    end else begin
      if (opening) begin
        epoch_q <= frame_epoch;
      end
      for (int r = 0; r < NUM_ROWS_P; r++) begin
        logic row_write;
        row_write = mirror_write && row_hit_s1[r];
        before_ver[r] <= recorded_next(opening ? pair_ver[r] : before_ver[r], r);
        for (int leg = 0; leg < 2; leg++) begin
          before_leg[r][leg] <= record_leg_next(
              opening ? seen_leg[r][leg] : before_leg[r][leg],
              row_write && msg_s1.slot.leg == tbt_leg_e'(leg) && (!frame_write || refresh_s1),
              host_mirror_reset && ROW_ADDR_W'(host_row) == ROW_ADDR_W'(r) && !row_write
          );
        end
      end
      case (roll_q)
        ROLL_IDLE:
        roll_q <= opening ? (arb_all_verdict.bad[frame_epoch] ? ROLL_CHECK : ROLL_OPEN) : ROLL_IDLE;
        ROLL_OPEN: roll_q <= arb_all_verdict.bad[epoch_q] ? ROLL_CHECK : ROLL_OPEN;
        default: roll_q <= ROLL_IDLE;
      endcase
    end
  end

  // In the window the recorded versions are the oldest ones and every newer one holds F, and
  // only the legs F holds open differ from the record, in their view alone
  for (genvar r = 0; r < NUM_ROWS_P; r++) begin : g_row
    always_comb begin
      if (rst_n && roll_q == ROLL_OPEN) begin
        window_count : assert (pair_ver[r].count >= before_ver[r].count);
      end
      if (rst_n && roll_q == ROLL_CHECK) begin
        after_count : assert (pair_ver[r].count == before_ver[r].count);
      end
    end

    for (genvar k = 0; k < NUM_VERSIONS; k++) begin : g_version
      always_comb begin
        if (rst_n && roll_q == ROLL_OPEN && k <= int'(before_ver[r].count)) begin
          window_kept :
          assert (pair_ver[r].value[k] == before_ver[r].value[k]
                  && pair_ver[r].mask[k] == before_ver[r].mask[k] && !pair_ver[r].mask[k][epoch_q]);
        end
        if (rst_n && roll_q == ROLL_OPEN && k > int'(before_ver[r].count)
            && k <= int'(pair_ver[r].count)) begin
          window_frame_version : assert (pair_ver[r].mask[k][epoch_q]);
        end
        if (rst_n && roll_q == ROLL_CHECK && k <= int'(before_ver[r].count)) begin
          after_version :
          assert (pair_ver[r].value[k] == before_ver[r].value[k]
                  && pair_ver[r].mask[k] == before_ver[r].mask[k]);
        end
      end
    end

    for (genvar leg = 0; leg < 2; leg++) begin : g_leg
      logic frame_leg;

      assign frame_leg = mirror_flag[r][leg] && mirror_writer[r][leg] == epoch_q;

      always_comb begin
        if (rst_n && roll_q == ROLL_OPEN) begin
          window_frame_leg :
          assert (!frame_leg
                  || (!before_leg[r][leg].flag && before_leg[r][leg].view == before_leg[r][leg].entry
                      && seen_committed[r][leg] == before_leg[r][leg].entry));
          window_other_leg : assert (frame_leg || same_leg(seen_leg[r][leg], before_leg[r][leg]));
        end
        if (rst_n && roll_q == ROLL_CHECK) begin
          after_leg : assert (same_leg(seen_leg[r][leg], before_leg[r][leg]));
        end
      end
    end
  end

  // A merge starts from the row as it stands
  always_comb begin
    if (rst_n && (roll_q == ROLL_OPEN || roll_q == ROLL_CHECK) && valid_s1) begin
      window_merge : assert (u_mirror.word_s1 == seen_word[u_mirror.row_s1]);
    end
  end

  // The window reaches V+1 after F added a version, after F held a mirror leg open, after a host
  // command or halt reached a pair with a version of F, after another frame's decision and
  // mirror write, and after a refresh record of F
  logic added_q;
  logic held_q;
  logic commanded_q;
  logic others_q;
  logic refreshed_q;
  logic added_now;
  logic held_now;
  logic commanded_now;
  logic others_now;

  always_comb begin
    added_now = 1'b0;
    held_now = 1'b0;
    commanded_now = 1'b0;
    for (int r = 0; r < NUM_ROWS_P; r++) begin
      added_now |= pair_ver[r].count > before_ver[r].count;
      commanded_now |= pair_ver[r].count > before_ver[r].count
          && ((u_fsm.update_hit[2] && u_fsm.host_update.row == ROW_W'(r))
              || (u_fsm.update_hit[3] && u_fsm.halt_update.row == ROW_W'(r)));
      for (int leg = 0; leg < 2; leg++) begin
        held_now |= mirror_flag[r][leg] && mirror_writer[r][leg] == epoch_q;
      end
    end
    others_now = u_fsm.update_hit[0] && !u_fsm.decision_update.dep[epoch_q] && mirror_write
        && !frame_write;
  end

  always_ff @(posedge clk) begin
    added_q <= rst_n && roll_q == ROLL_OPEN && (added_q || added_now);
    held_q <= rst_n && roll_q == ROLL_OPEN && (held_q || held_now);
    commanded_q <= rst_n && roll_q == ROLL_OPEN && (commanded_q || commanded_now);
    others_q <= rst_n && roll_q == ROLL_OPEN && (others_q || others_now);
    refreshed_q <= rst_n && roll_q == ROLL_OPEN
        && (refreshed_q || (mirror_write && frame_write && refresh_s1 && u_mirror.write_open_s1));
  end

  always_comb begin
    if (rst_n) begin
      version_rolled_back : cover (roll_q == ROLL_CHECK && added_q);
      mirror_rolled_back : cover (roll_q == ROLL_CHECK && held_q);
      command_kept : cover (roll_q == ROLL_CHECK && commanded_q);
      others_kept : cover (roll_q == ROLL_CHECK && added_q && held_q && others_q);
      refresh_kept : cover (roll_q == ROLL_CHECK && refreshed_q);
    end
  end

endmodule
