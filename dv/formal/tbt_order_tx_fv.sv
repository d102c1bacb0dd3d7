// Order builder alone: every frame ends with a good FCS or an abort word (PROOF 4), and the
// queue and snd_nxt after a bad frame are as before it (PROOF 2)
module tbt_order_tx_fv
  import tbt_pkg::*;
  import tbt_order_pkg::*;
#(
    parameter int unsigned PROOF             = 4,
    parameter bit          CHECK_FCS         = 1'b1,
    parameter int unsigned NUM_INSTRUMENTS_P = 4,
    parameter int unsigned NUM_SESSIONS_P    = 2,
    parameter int unsigned NUM_LANES_P       = 4
) (
    input logic                                 clk,
    input tbt_host_req_t                        host_req,
    input logic                                 evt_ready,
    input logic             [       TIME_W-1:0] time_all_tod,
    input logic             [      STAMP_W-1:0] time_all_cycle,
    input tbt_order_entry_t [2*NUM_LANES_P-1:0] risk_ord_push,
    input logic                                 risk_ord_kill,
    input tbt_verdict_t                         arb_all_verdict,
    input logic                                 frame_open,
    input logic             [      EPOCH_W-1:0] frame_id
);

  // Last word index of an order frame (the /T/ word)
  localparam int unsigned FRAME_WORDS = 16;

  logic rst_n;
  logic started_q;

  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  tbt_unit_drop_t evt_drop;
  logic s_axis_host_tready;
  logic [XGMII_DATA_W-1:0] ord_txd;
  logic [XGMII_CTRL_W-1:0] ord_txc;
  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue;
  tbt_order_done_t ord_risk_done;
  logic [QUEUE_IDX_W:0] ord_risk_free;
  logic ord_lane_halt_valid;
  logic [PAIR_W-1:0] ord_lane_halt_pair;
  logic ord_time_sample_valid;
  logic [STAMP_W-1:0] ord_time_sample_cycles;
  tbt_order_stat_t ord_time_stat;

  tbt_order_tx #(
      .NUM_INSTRUMENTS_P(NUM_INSTRUMENTS_P),
      .NUM_SESSIONS_P   (NUM_SESSIONS_P),
      .NUM_LANES_P      (NUM_LANES_P)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_req              (host_req),
      .host_rsp              (host_rsp),
      .evt                   (evt),
      .evt_valid             (evt_valid),
      .evt_ready             (evt_ready),
      .evt_drop              (evt_drop),
      .time_all_tod          (time_all_tod),
      .time_all_cycle        (time_all_cycle),
      .risk_ord_push         (risk_ord_push),
      .risk_ord_kill         (risk_ord_kill),
      .arb_all_verdict       (arb_all_verdict),
      .s_axis_host_tdata     ('0),
      .s_axis_host_tkeep     ('0),
      .s_axis_host_tlast     (1'b0),
      .s_axis_host_tuser     ('0),
      .s_axis_host_tvalid    (1'b0),
      .s_axis_host_tready    (s_axis_host_tready),
      .ord_txd               (ord_txd),
      .ord_txc               (ord_txc),
      .ord_all_queue         (ord_all_queue),
      .ord_risk_done         (ord_risk_done),
      .ord_risk_free         (ord_risk_free),
      .ord_lane_halt_valid   (ord_lane_halt_valid),
      .ord_lane_halt_pair    (ord_lane_halt_pair),
      .ord_time_sample_valid (ord_time_sample_valid),
      .ord_time_sample_cycles(ord_time_sample_cycles),
      .ord_time_stat         (ord_time_stat)
  );

  // Reset in the first cycle only
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Input rules
  logic [QUEUE_IDX_W:0] pushes;
  logic host_wait_q;
  tbt_host_req_t host_req_q;

  always_comb begin
    pushes = '0;
    for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
      pushes = pushes + (QUEUE_IDX_W + 1)'(risk_ord_push[p].valid);
    end
  end

  always_ff @(posedge clk) begin
    host_wait_q <= rst_n && host_req.valid && !host_rsp.ready;
    host_req_q  <= host_req;
  end

  always_comb begin
    if (rst_n) begin
      assume ((arb_all_verdict.good & arb_all_verdict.bad) == '0);
      assume (pushes <= ord_risk_free);
      assume (!risk_ord_kill || pushes == '0);
      if (host_wait_q) begin
        assume (host_req == host_req_q);
      end
      for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
        assume (!risk_ord_push[p].valid || risk_ord_push[p].session < NUM_SESSIONS_P);
        assume (!risk_ord_push[p].valid || risk_ord_push[p].instrument < NUM_INSTRUMENTS_P);
      end
    end
  end

  // Frame monitor. The FCS is checked against the transmit MAC's running CRC, one port word at a
  // time. The CRC must hold the initial value at the /S/, and after each data word it must equal
  // the CRC before the word advanced over the word's data bytes on the port. A /T/ in lanes 0 to 3
  // shows that the word before it ended with FCS bytes, so each step is checked one word late.
  //
  // A step is split into the state's share and the data's share as the MAC splits it, which
  // equals the byte-serial CRC because the CRC is linear. We take that identity as given. The
  // state's share is formed from the MAC's own CRC register, because the solvers could not prove
  // two copies of the CRC network equal by induction.
  logic start_word;
  logic [7:0] term_lanes;
  logic [7:0] error_lanes;
  logic in_frame_q;
  logic error_seen_q;
  logic [4:0] words_q;
  logic data_prev_q;
  logic [63:0] port_prev_q;
  logic [31:0] mac_crc_prev_q;
  logic [8:0][31:0] share_q;
  logic [8:0][31:0] share_prev_q;
  logic [31:0] crc_after;
  logic [31:0] crc_expected;
  logic last_seen;
  logic [31:0] fcs_port;
  logic fcs_good;

  always_comb begin
    for (int b = 0; b < 8; b++) begin
      term_lanes[b]  = ord_txc[b] && (ord_txd[8*b+:8] == XGMII_TERM);
      error_lanes[b] = ord_txc[b] && (ord_txd[8*b+:8] == XGMII_ERROR);
    end
  end

  assign start_word = (ord_txc == 8'h01) && (ord_txd[7:0] == XGMII_START);

  // Last step and FCS at the /T/ in lane k
  always_comb begin
    crc_after = '0;
    crc_expected = '0;
    last_seen = 1'b0;
    fcs_port = '0;
    for (int k = 0; k < 8; k++) begin
      if (term_lanes[k] && (term_lanes & 8'((1 << k) - 1)) == '0) begin
        if (k >= 4) begin
          crc_after = u_dut.u_mac.crc_q;
          crc_expected = share_q[k-4] ^ crc32_bytes(32'd0, ord_txd, 8'((1 << (k - 4)) - 1));
          last_seen = 1'b1;
          fcs_port = ord_txd[8*(k-4)+:32];
        end else begin
          crc_after = mac_crc_prev_q;
          crc_expected = share_prev_q[k+4] ^
              crc32_bytes(32'd0, port_prev_q, 8'((1 << (k + 4)) - 1));
          last_seen = data_prev_q;
          fcs_port = 32'({ord_txd, port_prev_q} >> (64 + 8 * k - 32));
        end
      end
    end
    fcs_good = last_seen && fcs_port == ~crc_after;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_frame_q <= 1'b0;
      error_seen_q <= 1'b0;
      words_q <= '0;
    end else if (start_word && !in_frame_q) begin
      in_frame_q <= 1'b1;
      error_seen_q <= 1'b0;
      words_q <= '0;
    end else if (in_frame_q) begin
      in_frame_q <= term_lanes == '0;
      error_seen_q <= error_seen_q || (error_lanes != '0);
      words_q <= (words_q == '1) ? words_q : words_q + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    data_prev_q <= rst_n && in_frame_q && ord_txc == '0;
    port_prev_q <= ord_txd;
    mac_crc_prev_q <= u_dut.u_mac.crc_q;
    for (int m = 0; m <= 8; m++) begin
      share_q[m] <= crc32_bytes(u_dut.u_mac.crc_q, 64'd0, 8'((1 << m) - 1));
    end
    share_prev_q <= share_q;
  end

  // Invariants the induction needs: no host frame is ever listed, so the builder only sends
  // orders, and the MAC holds a frame only while the builder sends one
  always_comb begin
    if (rst_n) begin
      no_host_frame : assert (u_dut.u_store.desc_count_q == '0 && !u_dut.u_store.pending_q.valid);
      order_context : assert (!u_dut.u_build.busy_q || u_dut.u_build.ctx_order_q);
      order_length :
      assert (!u_dut.u_build.busy_q || (u_dut.u_build.last_q == ORDER_LAST_WORD
                                        && u_dut.u_build.last_bytes_q == ORDER_LAST_BYTES
                                        && u_dut.u_build.word_q <= ORDER_LAST_WORD + 2));
      start_held :
      assert (u_dut.u_build.build_mac_word.kind != WORD_START
              || (u_dut.u_build.busy_q && u_dut.u_build.live_q && u_dut.u_build.word_q == 1));
      mac_with_builder :
      assert (!u_dut.u_mac.in_frame_q
              || (u_dut.u_build.busy_q && u_dut.u_build.live_q && u_dut.u_build.word_q >= 2
                  && u_dut.u_build.word_q <= ORDER_LAST_WORD + 2));
    end
  end

  // The port monitor follows the MAC: open while the MAC held a frame a cycle ago. The last data
  // word holds 6 data bytes and the first two FCS bytes, and the tail word the other two.
  logic mac_open_q;
  logic [31:0] mac_crc;
  logic [31:0] mac_fcs;

  always_ff @(posedge clk) mac_open_q <= rst_n && u_dut.u_mac.in_frame_q;

  assign mac_crc = u_dut.u_mac.crc_q;
  assign mac_fcs = u_dut.u_mac.fcs_q;

  always_comb begin
    if (rst_n && PROOF == 4) begin
      monitor_open : assert (in_frame_q == mac_open_q);
      mac_pending : assert (u_dut.u_mac.pending_q == '0 || u_dut.u_mac.pending_q == 3'd2);
      if (CHECK_FCS) mac_fcs_held : assert (u_dut.u_mac.pending_q == '0 || mac_fcs == ~mac_crc);
      mac_tail :
      assert (u_dut.u_mac.pending_q == '0
              || (u_dut.u_build.build_mac_word.kind == WORD_TAIL
                  && u_dut.u_build.word_q == ORDER_LAST_WORD + 2));
      mac_in_data :
      assert (!u_dut.u_mac.in_frame_q || u_dut.u_mac.pending_q != '0
              || u_dut.u_build.build_mac_word.kind == WORD_DATA);
      if (u_dut.u_build.build_mac_word.kind == WORD_DATA) begin
        word_shape :
        assert (u_dut.u_build.build_mac_word.last
                ? u_dut.u_build.build_mac_word.bytes == 4'(ORDER_LAST_BYTES)
                : u_dut.u_build.build_mac_word.bytes == 4'd8);
        word_index :
        assert (u_dut.u_build.busy_q
                && u_dut.u_build.build_mac_word.last == (u_dut.u_build.word_q == ORDER_LAST_WORD + 1)
                && u_dut.u_build.word_q >= 2 && u_dut.u_build.word_q <= ORDER_LAST_WORD + 1);
        if (CHECK_FCS)
          word_crc :
          assert (u_dut.u_build.build_mac_word.data_crc == crc32_bytes(
              32'd0,
              u_dut.u_build.build_mac_word.data,
              u_dut.u_build.build_mac_word.last ? 8'h3F : 8'hFF
          ));
      end
      if (in_frame_q && u_dut.u_mac.in_frame_q) begin
        if (CHECK_FCS)
          fcs_low :
          assert (u_dut.u_mac.pending_q == '0
                  || (ord_txd[63:48] == mac_fcs[15:0] && ord_txc == '0));
        words_data : assert (ord_txc != '0 || words_q + 5'd3 == 5'(u_dut.u_build.word_q));
      end
      if (CHECK_FCS && in_frame_q && !u_dut.u_mac.in_frame_q && error_lanes == '0) begin
        fcs_tail : assert (mac_fcs == ~mac_crc && port_prev_q[63:48] == mac_fcs[15:0]);
        tail_word : assert (term_lanes == 8'h04 && ord_txd[15:0] == mac_fcs[31:16]);
      end
    end
  end

  // The CRC steps and the FCS. A frame with an /E/ is exempt, because the receiver drops it.
  always_comb begin
    if (rst_n && PROOF == 4 && CHECK_FCS) begin
      if (start_word && !in_frame_q) crc_start : assert (mac_crc == 32'hFFFF_FFFF);
      if (in_frame_q && data_prev_q && !error_seen_q && error_lanes == '0
          && term_lanes[3:0] == '0) begin
        crc_step :
        assert (mac_crc_prev_q == (share_prev_q[8] ^ crc32_bytes(32'd0, port_prev_q, 8'hFF)));
      end
      if (in_frame_q && last_seen && !error_seen_q && error_lanes == '0) begin
        crc_last : assert (crc_after == crc_expected);
      end
    end
  end

  always_comb begin
    if (rst_n && in_frame_q && PROOF == 4) begin
      frame_words : assert (words_q < 5'(FRAME_WORDS));
      frame_word_shape : assert (ord_txc == '0 || term_lanes != '0 || error_lanes != '0);
      if (term_lanes != '0) begin
        if (CHECK_FCS) frame_end_good : assert (fcs_good || error_seen_q || error_lanes != '0);
      end
    end
  end

  // An order frame ends without an /E/, so its FCS is checked
  always_comb begin
    if (rst_n && PROOF == 4 && CHECK_FCS) begin
      fcs_checked : cover (in_frame_q && term_lanes != '0 && !error_seen_q && error_lanes == '0);
    end
  end

  // Bad frame: the window opens at a cycle the solver picks, with the queue empty, and closes at
  // the first bad verdict on the frame's id (V). Everything pushed in the window depends on the
  // frame, no good verdict for it comes, and the host is idle from the open to V+2.
  typedef enum logic [1:0] {
    ROLL_IDLE,
    ROLL_OPEN,
    ROLL_CHECK,
    ROLL_DONE
  } roll_e;

  roll_e roll_q;
  logic [1:0] check_age_q;
  logic [EPOCH_W-1:0] id_q;
  logic [NUM_SESSIONS_P-1:0][31:0] snd_nxt_before_q;
  logic standing_q;
  logic standing;
  logic [NUM_SESSIONS_P-1:0][31:0] snd_nxt;
  logic opening;
  logic in_window;
  logic [EPOCH_W-1:0] id;
  logic bad_seen;

  assign snd_nxt = u_dut.u_host.snd_nxt_q;
  assign opening = roll_q == ROLL_IDLE && frame_open;
  assign in_window = opening || roll_q == ROLL_OPEN;
  assign id = opening ? frame_id : id_q;
  assign bad_seen = arb_all_verdict.bad[id];

  // An order whose FCS has left commits snd_nxt in the cycle that ord_risk_done shows it
  assign standing = standing_q || (ord_risk_done.valid && !ord_risk_done.aborted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      roll_q <= ROLL_IDLE;
      check_age_q <= '0;
      id_q <= '0;
      snd_nxt_before_q <= '0;
      standing_q <= 1'b0;
    end else begin
      if (opening) begin
        id_q <= frame_id;
        snd_nxt_before_q <= snd_nxt;
      end
      if (in_window || roll_q == ROLL_CHECK) begin
        standing_q <= (standing_q && !opening) || (ord_risk_done.valid && !ord_risk_done.aborted);
      end
      case (roll_q)
        ROLL_IDLE: begin
          roll_q <= frame_open ? (bad_seen ? ROLL_CHECK : ROLL_OPEN) : ROLL_IDLE;
          check_age_q <= '0;
        end
        ROLL_OPEN: begin
          roll_q <= bad_seen ? ROLL_CHECK : ROLL_OPEN;
          check_age_q <= '0;
        end
        ROLL_CHECK: begin
          check_age_q <= check_age_q + 2'd1;
          if (check_age_q == 2'd1) begin
            roll_q <= ROLL_DONE;
          end
        end
        default:   ;
      endcase
    end
  end

  generate
    if (PROOF == 2) begin : g_rollback
      function automatic logic queue_holds_other(
          input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue, input logic [EPOCH_W-1:0] frame);
        logic found;
        found = 1'b0;
        for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
          found |= queue[i].valid && !queue[i].dep[frame];
        end
        return found;
      endfunction

      // At 2 pairs only lanes 0 and 1 act, so only their four push slots are used
      always_comb begin
        if (rst_n) begin
          for (int p = 4; p < 2 * NUM_LANES_P; p++) begin
            assume (!risk_ord_push[p].valid);
          end
          if (opening) begin
            assume (ord_risk_free == (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH));
          end
          if (in_window) begin
            assume (!arb_all_verdict.good[id]);
            for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
              assume (!risk_ord_push[p].valid || risk_ord_push[p].dep[id]);
            end
          end
          if (in_window || roll_q == ROLL_CHECK) begin
            assume (!host_req.valid);
          end
          if (roll_q == ROLL_CHECK) begin
            for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
              assume (!risk_ord_push[p].valid);
            end
          end
        end
      end

      // Builder and queue invariants the induction needs
      logic [QUEUE_IDX_W:0] started_count;

      always_comb begin
        started_count = '0;
        for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
          started_count += (QUEUE_IDX_W + 1)'(ord_all_queue[i].valid && ord_all_queue[i].started);
        end
      end

      always_comb begin
        if (rst_n) begin
          check_age :
          assert (roll_q == ROLL_DONE
                  || (roll_q == ROLL_CHECK ? check_age_q <= 2'd1 : check_age_q == '0));
          one_started : assert (started_count <= 1);
          started_owned :
          assert (started_count == '0 || ord_risk_done.valid
                  || (u_dut.u_build.live_q && u_dut.u_build.ctx_order_q));
          builder_started :
          assert (!(u_dut.u_build.live_q && u_dut.u_build.ctx_order_q) || started_count != '0);
          done_started : assert (!ord_risk_done.valid || started_count != '0);
          order_live : assert (u_dut.u_build.busy_q || !u_dut.u_build.live_q);
          word_from_one : assert (!u_dut.u_build.busy_q || u_dut.u_build.word_q >= 1);
          live_first :
          assert (!(u_dut.u_build.live_q && u_dut.u_build.word_q == 1)
                  || u_dut.u_build.build_mac_word.kind == WORD_START);
          live_on_port :
          assert (!(u_dut.u_build.live_q && u_dut.u_build.word_q >= 2) || u_dut.u_mac.in_frame_q);
          mac_pending : assert (u_dut.u_mac.pending_q == '0 || u_dut.u_mac.pending_q == 3'd2);
          mac_tail :
          assert (u_dut.u_mac.pending_q == '0
                  || (u_dut.u_build.build_mac_word.kind == WORD_TAIL
                      && u_dut.u_build.word_q == ORDER_LAST_WORD + 2));
          mac_in_data :
          assert (!u_dut.u_mac.in_frame_q || u_dut.u_mac.pending_q != '0
                  || u_dut.u_build.build_mac_word.kind == WORD_DATA);
        end
      end

      // In the window only the frame's orders are queued or sent
      always_comb begin
        if (rst_n && roll_q == ROLL_OPEN) begin
          window_queue : assert (!queue_holds_other(ord_all_queue, id_q));
          window_builder :
          assert (!(u_dut.u_build.live_q && u_dut.u_build.ctx_order_q)
                  || u_dut.u_build.ctx_dep_q[id_q]);
          window_snd_nxt : assert (standing || snd_nxt == snd_nxt_before_q);
        end
      end

      // Two cycles after the bad verdict the queue is empty again and snd_nxt is as before,
      // unless an order had already left the port
      always_comb begin
        if (rst_n && roll_q == ROLL_CHECK && check_age_q == 2'd1) begin
          after_queue : assert (ord_risk_free == (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH));
          after_listed : assert (ord_all_queue[0].valid == 1'b0);
          after_snd_nxt : assert (standing || snd_nxt == snd_nxt_before_q);
        end
      end

      // The bad verdict meets a started order of the frame on its way, with its other leg listed,
      // and the check two cycles later is reached
      logic in_flight_hit;
      logic in_flight_hit_q;

      assign in_flight_hit = roll_q == ROLL_OPEN && bad_seen && started_count != '0
          && u_dut.u_build.live_q && u_dut.u_build.ctx_order_q
          && ord_risk_free <= (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH - 2);

      always_ff @(posedge clk) begin
        in_flight_hit_q <= rst_n && (in_flight_hit_q || in_flight_hit);
      end

      always_comb begin
        if (rst_n) begin
          rollback_in_flight :
          cover (roll_q == ROLL_CHECK && check_age_q == 2'd1 && in_flight_hit_q);
        end
      end
    end
  endgenerate

endmodule
