// One pair lane: the leg mirrors, the double-buffered parameters, the exact r and z, the
// risk pre-checks and the trigger state machines of the pairs p with p mod 4 = LANE.
// A message reads its pair row in cycle 8, merges its own leg into the mirror and writes it
// back in cycle 9, and reaches the decision in cycle 20, so its action is on lane_risk_action in
// cycle 21 whatever it carries. Every record in flight holds a dependency mask over the epoch pool
// and applies the verdict masks in every cycle. A refresh record from the book takes the same
// path, rewrites one leg of the mirror and makes no decision.
module tbt_pair_lane
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned                  LANE        = 0,
    parameter int unsigned                  NUM_ROWS    = NUM_PAIRS / NUM_LANES,
    parameter logic        [DEADLINE_W-1:0] CYCLE_START = '0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  tbt_host_req_t                            host_req,
    output tbt_host_rsp_t                            host_rsp,
    output tbt_event_t                               evt,
    output logic                                     evt_valid,
    input  logic                                     evt_ready,
    output logic                                     evt_drop,
    input  tbt_book_lane_t                           book_lane_msg,
    input  tbt_limit_upd_t                           book_lane_limit,
    input  tbt_remap_t                               book_lane_remap,
    input  tbt_verdict_t                             arb_all_verdict,
    input  tbt_chan_status_t [     NUM_CHANNELS-1:0] arb_all_chan_status,
    input  tbt_risk_result_t                         risk_lane_result,
    input  tbt_pos_pair_t                            risk_lane_pos,
    input  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    input  logic                                     ord_lane_halt_valid,
    input  logic             [           PAIR_W-1:0] ord_lane_halt_pair,
    output tbt_lane_action_t                         lane_risk_action,
    output tbt_pos_read_t                            lane_risk_pos_rd,
    output logic                                     lane_time_parity
);

  localparam int unsigned ROW_ADDR_W = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1;
  localparam int unsigned PARAM_ADDR_W = (NUM_ROWS > 1) ? $clog2(2 * NUM_ROWS) : 1;
  localparam int unsigned PARAM_ENTRY_W = $bits(tbt_lane_param_entry_t);
  localparam int unsigned MIRROR_W = $bits(tbt_lane_mirror_t);
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned DROP_COUNT_W = 5;

  // Per-row flops, and per leg the mirror's committed pointer, flag and open writer
  logic [    NUM_ROWS-1:0][1:0]              mirror_committed;
  logic [    NUM_ROWS-1:0][1:0]              mirror_flag;
  logic [    NUM_ROWS-1:0][1:0][EPOCH_W-1:0] mirror_writer;
  logic [    NUM_ROWS-1:0]                   mirror_written;
  logic [    NUM_ROWS-1:0]                   active_bank;
  logic [    NUM_ROWS-1:0][1:0]              bank_valid;

  // Lane entry, cycle 8
  logic                                      msg_take;
  logic [  ROW_ADDR_W-1:0]                   msg_row;
  logic [PARAM_ADDR_W-1:0]                   msg_param_addr;

  // A refresh is taken even when its epoch has turned bad, since it still owes the committed top
  logic                                      msg_bad;

  assign msg_row = ROW_ADDR_W'(book_lane_msg.slot.row);
  assign msg_bad = book_lane_msg.open && arb_all_verdict.bad[book_lane_msg.epoch];
  assign msg_take = book_lane_msg.valid && book_lane_msg.slot.valid
      && (32'(book_lane_msg.slot.row) < NUM_ROWS) && (!msg_bad || book_lane_msg.refresh);
  // Row flags of the message, selected by compare so that no index passes the last row
  logic msg_active_bank;
  logic msg_bank_valid;
  logic msg_written;

  always_comb begin
    msg_active_bank = 1'b0;
    msg_bank_valid  = 1'b0;
    msg_written     = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (msg_row == ROW_ADDR_W'(r)) begin
        msg_active_bank = active_bank[r];
        msg_bank_valid  = bank_valid[r][active_bank[r]];
        msg_written     = mirror_written[r];
      end
    end
  end

  assign msg_param_addr = PARAM_ADDR_W'({msg_row, msg_active_bank});

  tbt_lane_msg_t                msg_s1;
  logic          [HPRICE_W-1:0] mid_s1;
  logic          [HPRICE_W-1:0] committed_mid_s1;
  logic                         early_s1;
  logic                         replay_s1;
  logic          [ STAMP_W-1:0] stamp_s1;
  logic                         refresh_s1;
  logic                         speculative_s1;
  logic                         bad_s1;
  logic          [NUM_ROWS-1:0] row_hit_s1;
  logic                         valid_s1;
  logic                         open_s1;
  logic                         bank_valid_s1;
  logic                         written_s1;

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
      early_s1 <= book_lane_msg.early;
      replay_s1 <= book_lane_msg.replay;
      stamp_s1 <= book_lane_msg.stamp;
      refresh_s1 <= book_lane_msg.refresh;
      speculative_s1 <= book_lane_msg.speculative;
      bad_s1 <= msg_bad;
      for (int r = 0; r < NUM_ROWS; r++) begin
        row_hit_s1[r] <= msg_row == ROW_ADDR_W'(r);
      end
      open_s1 <= book_lane_msg.open && !arb_all_verdict.good[book_lane_msg.epoch]
          && !arb_all_verdict.bad[book_lane_msg.epoch];
      bank_valid_s1 <= msg_bank_valid;
      written_s1 <= msg_written;
    end
  end

  // Host window signals
  tbt_pair_cmd_t                            host_cmd;
  logic                  [       ROW_W-1:0] host_row;
  logic                                     host_mirror_reset;
  logic                  [  DEADLINE_W-1:0] host_cooldown;
  logic                  [  DEADLINE_W-1:0] host_timeout;
  logic                  [             7:0] status_slot;
  logic                  [     COUNT_W-1:0] parity_errors;
  logic                  [DROP_COUNT_W-1:0] event_drops;
  logic                                     status_flag;
  logic                  [             1:0] host_limit_valid;

  // RAMs
  logic                  [    NUM_PERR-1:0] parity_inject;
  logic                                     host_param_read;
  logic                                     host_param_write;
  logic                  [PARAM_ADDR_W-1:0] host_param_addr;
  tbt_lane_param_entry_t                    host_param_entry;
  tbt_lane_param_entry_t                    param_read_s1;
  tbt_lane_mirror_t                         mirror_read_s1;
  logic                                     mirror_write;
  logic                  [  ROW_ADDR_W-1:0] mirror_write_row;
  tbt_lane_mirror_t                         mirror_write_data;

  tbt_ram_1r1w #(
      .DEPTH(2 * NUM_ROWS),
      .WIDTH(PARAM_ENTRY_W)
  ) u_param_ram (
      .clk  (clk),
      .we   (host_param_write),
      .waddr(host_param_addr),
      .wdata(host_param_entry),
      .re   (msg_take || host_param_read),
      .raddr(msg_take ? msg_param_addr : host_param_addr),
      .rdata(param_read_s1)
  );

  tbt_ram_1r1w #(
      .DEPTH(NUM_ROWS),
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

  // Mirror merge, cycle 9
  logic                                   squash_s1;
  logic                [1:0]              committed_now_s1;
  logic                [1:0]              flag_now_s1;
  logic                [1:0][EPOCH_W-1:0] writer_s1;
  tbt_emask_t                             dep_s1;
  tbt_lane_leg_t       [1:0]              merged_s1;
  tbt_lane_committed_t [1:0]              committed_top_s1;
  logic                [1:0]              leg_parity_error_s1;

  // Pointers and flags of the row with this cycle's verdict applied. The flops already hold the
  // write of the message one cycle ahead, so only its word comes by forwarding.
  always_comb begin
    committed_now_s1 = '0;
    flag_now_s1      = '0;
    writer_s1        = '0;
    for (int r = 0; r < NUM_ROWS; r++) begin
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
      .NUM_ROWS(NUM_ROWS)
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
      .host_mirror_inject (parity_inject[PERR_MIRROR]),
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

  // Parameters and limits of the message, cycle 9
  logic                  param_error_s1;
  logic            [1:0] limit_error_s1;
  tbt_limits_t     [1:0] limits_s1;
  logic            [1:0] limits_ok_s1;
  logic                  limit_write;
  tbt_lane_param_t       param_s1;

  assign param_s1 = param_read_s1.param;
  assign param_error_s1 = bank_valid_s1 && parity_of(512'(param_read_s1));

  tbt_pair_lane_limits #(
      .NUM_ROWS(NUM_ROWS)
  ) u_limits (
      .clk              (clk),
      .rst_n            (rst_n),
      .msg_take         (msg_take),
      .msg_slot_row     (book_lane_msg.slot.row),
      .book_lane_limit  (book_lane_limit),
      .host_limit_inject(parity_inject[PERR_LIMIT]),
      .host_row         (ROW_ADDR_W'(host_row)),
      .limit_write      (limit_write),
      .host_limit_valid (host_limit_valid),
      .limits_s1        (limits_s1),
      .limit_error_s1   (limit_error_s1),
      .limits_ok_s1     (limits_ok_s1)
  );
  // Operands and context, registered into cycle 10
  logic                [    HPRICE_W-1:0]            price_a_s2;
  logic                [    HPRICE_W-1:0]            price_b_s2;
  logic signed         [        NB_W-1:0]            neg_beta_s2;
  logic signed         [       NMU_W-1:0]            neg_mu_s2;
  logic                [     RECIP_W-1:0]            recip_s2;
  logic                [    THRESH_W-1:0]            entry_s2;
  logic                [    THRESH_W-1:0]            exit_s2;
  logic                [    THRESH_W-1:0]            hysteresis_s2;
  logic                [             1:0][QTY_W-1:0] qty_s2;
  logic                [AGGRESSION_W-1:0]            aggression_s2;
  tbt_lane_leg_t       [             1:0]            legs_s2;
  tbt_lane_committed_t [             1:0]            committed_top_s2;
  tbt_limits_t         [             1:0]            limits_s2;
  logic                [             1:0]            limits_ok_s2;
  tbt_price_sel_e      [             1:0]            select_s2;
  tbt_lane_ctx_t                                     ctx_next_s2;

  always_comb begin
    ctx_next_s2 = '0;
    ctx_next_s2.valid = valid_s1 && !squash_s1 && !refresh_s1;
    ctx_next_s2.early = early_s1;
    ctx_next_s2.replay = replay_s1;
    ctx_next_s2.dep = dep_s1;
    ctx_next_s2.epoch = msg_s1.epoch;
    ctx_next_s2.channel = msg_s1.channel;
    ctx_next_s2.stamp = stamp_s1;
    ctx_next_s2.row = msg_s1.slot.row;
    ctx_next_s2.z_valid      = merged_s1[LEG_A].valid && merged_s1[LEG_B].valid && bank_valid_s1
        && !param_error_s1;
    ctx_next_s2.inhibit = merged_s1[LEG_A].inhibit || merged_s1[LEG_B].inhibit;
    ctx_next_s2.channel_a = merged_s1[LEG_A].channel;
    ctx_next_s2.channel_b = merged_s1[LEG_B].channel;
    ctx_next_s2.instrument_a = merged_s1[LEG_A].instrument;
    ctx_next_s2.instrument_b = merged_s1[LEG_B].instrument;
    ctx_next_s2.session_a = merged_s1[LEG_A].session;
    ctx_next_s2.session_b = merged_s1[LEG_B].session;
    ctx_next_s2.mode = bank_valid_s1 ? param_s1.mode : MODE_OFF;
    ctx_next_s2.qty_a = param_s1.qty_a;
    ctx_next_s2.qty_b = param_s1.qty_b;
    ctx_next_s2.parity_error[PERR_MIRROR] = |leg_parity_error_s1;
    ctx_next_s2.parity_error[PERR_PARAM] = param_error_s1;
    ctx_next_s2.parity_error[PERR_LIMIT] = |limit_error_s1;
  end

  always_ff @(posedge clk) begin
    price_a_s2 <= leg_price(
        merged_s1[LEG_A].bid, merged_s1[LEG_A].ask, merged_s1[LEG_A].mid, param_s1.select_a
    );
    price_b_s2 <= leg_price(
        merged_s1[LEG_B].bid, merged_s1[LEG_B].ask, merged_s1[LEG_B].mid, param_s1.select_b
    );
    neg_beta_s2 <= -NB_W'(param_s1.beta);
    neg_mu_s2 <= -NMU_W'(param_s1.mu);
    recip_s2 <= param_s1.recip;
    entry_s2 <= param_s1.entry;
    exit_s2 <= param_s1.exit_level;
    hysteresis_s2 <= param_s1.hysteresis;
    qty_s2 <= {param_s1.qty_b, param_s1.qty_a};
    aggression_s2 <= param_s1.aggression;
    select_s2 <= {param_s1.select_b, param_s1.select_a};
    legs_s2 <= merged_s1;
    committed_top_s2 <= committed_top_s1;
    limits_s2 <= limits_s1;
    limits_ok_s2 <= limits_ok_s1;
  end

  // Absent legs by their selected sides. The zero tests run on the registered legs in cycle 10, to
  // keep them out of the merge cycle.
  logic [1:0] present_s2;

  always_comb begin
    for (int leg = 0; leg < 2; leg++) begin
      present_s2[leg] = leg_present(legs_s2[leg].bid, legs_s2[leg].ask, select_s2[leg]);
    end
  end

  // Context pipeline, cycles 10 to 20. A message whose mask meets a bad id loses its decision, and
  // good ids leave the mask.
  tbt_lane_ctx_t ctx_pipe[2:12];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 2; k <= 12; k++) begin
        ctx_pipe[k] <= '0;
      end
    end else begin
      ctx_pipe[2] <= ctx_next_s2;
      ctx_pipe[3] <= ctx_verdict(ctx_pipe[2], arb_all_verdict);
      ctx_pipe[3].z_valid <= ctx_pipe[2].z_valid && (present_s2 == 2'b11);
      for (int k = 4; k <= 12; k++) begin
        ctx_pipe[k] <= ctx_verdict(ctx_pipe[k-1], arb_all_verdict);
      end
    end
  end

  assign lane_risk_pos_rd = '{valid: ctx_pipe[10].valid, row: ctx_pipe[10].row};

  // Leg remap marks
  tbt_lane_refresh_t                refresh_c7;
  logic                             remap_s12;
  tbt_emask_t        [NUM_ROWS-1:0] fsm_remap_mask;
  logic              [         2:0] host_remap_status;

  assign refresh_c7 = '{
          valid: msg_take && book_lane_msg.refresh,
          row: book_lane_msg.slot.row,
          leg: book_lane_msg.slot.leg
      };

  tbt_pair_lane_remap #(
      .NUM_ROWS(NUM_ROWS)
  ) u_remap (
      .clk                 (clk),
      .rst_n               (rst_n),
      .book_lane_remap     (book_lane_remap),
      .lane_remap_refresh  (refresh_c7),
      .ctx_row_s11         (ctx_pipe[11].row),
      .arb_all_verdict     (arb_all_verdict),
      .fsm_remap_mask      (fsm_remap_mask),
      .mirror_flag         (mirror_flag),
      .mirror_writer       (mirror_writer),
      .host_remap_row      (host_row),
      .remap_fsm_marked_s12(remap_s12),
      .remap_host_status   (host_remap_status)
  );

  // Cooldown and timeout ride beside the context up to cycle 19
  localparam int unsigned DEADLINE_DELAY = 10;

  logic [DEADLINE_W-1:0] cooldown_delay[DEADLINE_DELAY];
  logic [DEADLINE_W-1:0] timeout_delay [DEADLINE_DELAY];

  always_ff @(posedge clk) begin
    cooldown_delay[0] <= param_s1.cooldown;
    timeout_delay[0]  <= param_s1.timeout;
    for (int k = 1; k < DEADLINE_DELAY; k++) begin
      cooldown_delay[k] <= cooldown_delay[k-1];
      timeout_delay[k]  <= timeout_delay[k-1];
    end
  end

  // Math and pre-checks
  tbt_lane_compare_t                                    compare_s12;
  logic               [ZREP_W-1:0]                      z_report_s12;
  logic                                                 z_saturated_s12;
  tbt_lane_precheck_t [       1:0][1:0]                 order_s12;
  logic signed        [       1:0][1:0][HEADROOM_W-1:0] headroom_s12;

  tbt_pair_lane_math u_math (
      .clk                     (clk),
      .operand_price_a_s2      (price_a_s2),
      .operand_price_b_s2      (price_b_s2),
      .operand_neg_beta_s2     (neg_beta_s2),
      .operand_neg_mu_s2       (neg_mu_s2),
      .operand_recip_s2        (recip_s2),
      .operand_entry_s2        (entry_s2),
      .operand_exit_s2         (exit_s2),
      .operand_hysteresis_s2   (hysteresis_s2),
      .math_fsm_compare_s12    (compare_s12),
      .math_fsm_z_report_s12   (z_report_s12),
      .math_fsm_z_saturated_s12(z_saturated_s12)
  );

  tbt_pair_lane_check u_check (
      .clk                   (clk),
      .row_leg_s2            (legs_s2),
      .row_committed_s2      (committed_top_s2),
      .row_limits_s2         (limits_s2),
      .row_limits_ok_s2      (limits_ok_s2),
      .row_qty_s2            (qty_s2),
      .row_aggression_s2     (aggression_s2),
      .ctx_instrument_a_s11  (ctx_pipe[11].instrument_a),
      .ctx_instrument_b_s11  (ctx_pipe[11].instrument_b),
      .risk_lane_pos         (risk_lane_pos),
      .ord_all_queue         (ord_all_queue),
      .check_fsm_order_s12   (order_s12),
      .check_fsm_headroom_s12(headroom_s12)
  );

  logic                host_mirror_written;
  logic [NUM_PERR-1:0] ram_write;

  assign ram_write[PERR_MIRROR] = mirror_write;
  assign ram_write[PERR_PARAM]  = host_param_write;
  assign ram_write[PERR_LIMIT]  = limit_write;

  always_comb begin
    host_mirror_written = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ROW_ADDR_W'(host_row) == ROW_ADDR_W'(r)) begin
        host_mirror_written = mirror_written[r];
      end
    end
  end

  // Mirror written flags
  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row_flags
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

  // Host window
  tbt_pair_lane_host #(
      .LANE    (LANE),
      .NUM_ROWS(NUM_ROWS)
  ) u_host (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_req                (host_req),
      .host_rsp                (host_rsp),
      .msg_take                (msg_take),
      .param_read_s1           (param_read_s1),
      .fsm_host_status         (status_slot),
      .fsm_host_status_flag    (status_flag),
      .lane_host_limit_valid   (host_limit_valid),
      .lane_host_mirror_written(host_mirror_written),
      .lane_host_parity_errors (parity_errors),
      .lane_host_event_drops   (event_drops),
      .lane_host_remap_status  (host_remap_status),
      .lane_host_ram_write     (ram_write),
      .host_lane_param_read    (host_param_read),
      .host_lane_param_write   (host_param_write),
      .host_lane_param_addr    (host_param_addr),
      .host_lane_param_entry   (host_param_entry),
      .host_lane_active_bank   (active_bank),
      .host_lane_bank_valid    (bank_valid),
      .host_lane_cmd           (host_cmd),
      .host_lane_cooldown      (host_cooldown),
      .host_lane_timeout       (host_timeout),
      .host_lane_row           (host_row),
      .host_lane_mirror_reset  (host_mirror_reset),
      .host_lane_parity_inject (parity_inject)
  );

  // The risk pass clears the action flag one cycle before the action's orders show in the queue.
  // From then on the queue holds the pair back until its last order is sent or dropped, so the
  // deciding message's pair is looked up in every queue entry.
  logic pair_queued_s12;

  always_comb begin
    pair_queued_s12 = 1'b0;
    for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
      if (ord_all_queue[entry].valid
          && (ord_all_queue[entry].pair == {ctx_pipe[12].row, LANE_W'(LANE)})) begin
        pair_queued_s12 = 1'b1;
      end
    end
  end

  // Trigger state machines
  tbt_event_t fsm_evt;
  logic       fsm_evt_valid;
  tbt_event_t timeout_evt;
  logic       timeout_evt_valid;

  tbt_pair_lane_fsm #(
      .LANE       (LANE),
      .NUM_ROWS   (NUM_ROWS),
      .CYCLE_START(CYCLE_START)
  ) u_fsm (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ctx_cooldown_s11        (cooldown_delay[DEADLINE_DELAY-1]),
      .ctx_timeout_s11         (timeout_delay[DEADLINE_DELAY-1]),
      .ctx_row_s11             (ctx_pipe[11].row),
      .ctx_s12                 (ctx_pipe[12]),
      .lane_fsm_remap_s12      (remap_s12),
      .math_fsm_compare_s12    (compare_s12),
      .math_fsm_z_report_s12   (z_report_s12),
      .math_fsm_z_saturated_s12(z_saturated_s12),
      .check_fsm_order_s12     (order_s12),
      .check_fsm_headroom_s12  (headroom_s12),
      .arb_all_verdict         (arb_all_verdict),
      .arb_all_chan_status     (arb_all_chan_status),
      .risk_lane_result        (risk_lane_result),
      .queue_fsm_busy_s12      (pair_queued_s12),
      .ord_lane_halt_valid     (ord_lane_halt_valid),
      .ord_lane_halt_pair      (ord_lane_halt_pair),
      .host_fsm_cmd            (host_cmd),
      .host_fsm_cooldown       (host_cooldown),
      .host_fsm_timeout        (host_timeout),
      .host_fsm_status_row     (host_row),
      .fsm_host_status         (status_slot),
      .fsm_host_status_flag    (status_flag),
      .fsm_remap_mask          (fsm_remap_mask),
      .lane_risk_action        (lane_risk_action),
      .fsm_evt_valid           (fsm_evt_valid),
      .fsm_evt                 (fsm_evt),
      .fsm_timeout_evt_valid   (timeout_evt_valid),
      .fsm_timeout_evt         (timeout_evt)
  );

  // Event queue
  tbt_pair_lane_evt u_evt (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fsm_evt_valid        (fsm_evt_valid),
      .fsm_evt              (fsm_evt),
      .fsm_timeout_evt_valid(timeout_evt_valid),
      .fsm_timeout_evt      (timeout_evt),
      .evt                  (evt),
      .evt_valid            (evt_valid),
      .evt_ready            (evt_ready),
      .evt_drop             (evt_drop)
  );

  // Counters, and a pulse to the statistics for every message that met a parity error
  logic parity_found;

  assign parity_found = ctx_pipe[2].valid && (ctx_pipe[2].parity_error != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_errors    <= '0;
      event_drops      <= '0;
      lane_time_parity <= 1'b0;
    end else begin
      lane_time_parity <= parity_found;
      if (parity_found && (parity_errors != '1)) begin
        parity_errors <= parity_errors + 1'b1;
      end
      if (evt_drop && (event_drops != '1)) begin
        event_drops <= event_drops + 1'b1;
      end
    end
  end

endmodule
