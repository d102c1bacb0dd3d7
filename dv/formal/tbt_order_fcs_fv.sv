// Order builder alone: the FCS of every order frame is the inverted CRC of the data the MAC
// folded in, and every folded word is the one on the port
module tbt_order_fcs_fv
  import tbt_pkg::*;
  import tbt_order_pkg::*;
#(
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

  // The frame harness brings the input rules, the port monitor and the builder invariants
  tbt_order_tx_fv #(
      .PROOF            (4),
      .CHECK_FCS        (1'b0),
      .NUM_INSTRUMENTS_P(NUM_INSTRUMENTS_P),
      .NUM_SESSIONS_P   (NUM_SESSIONS_P),
      .NUM_LANES_P      (NUM_LANES_P)
  ) u_frame (
      .clk            (clk),
      .host_req       (host_req),
      .evt_ready      (evt_ready),
      .time_all_tod   (time_all_tod),
      .time_all_cycle (time_all_cycle),
      .risk_ord_push  (risk_ord_push),
      .risk_ord_kill  (risk_ord_kill),
      .arb_all_verdict(arb_all_verdict),
      .frame_open     (frame_open),
      .frame_id       (frame_id)
  );

  logic rst_n;
  logic [63:0] txd;
  logic [7:0] txc;
  logic [7:0] term_lanes;
  logic [7:0] error_lanes;
  logic in_frame;
  logic frame_start;
  tbt_tx_word_t build_word;
  tbt_tx_word_t mac_word;
  logic [31:0] build_share;
  logic [31:0] crc;
  logic [31:0] crc_next;
  logic [31:0] fcs_held;
  logic [2:0] pending;
  logic mac_open;
  logic mac_abort;

  assign rst_n = u_frame.rst_n;
  assign txd = u_frame.ord_txd;
  assign txc = u_frame.ord_txc;
  assign term_lanes = u_frame.term_lanes;
  assign error_lanes = u_frame.error_lanes;
  assign in_frame = u_frame.in_frame_q;
  assign frame_start = u_frame.start_word && !u_frame.in_frame_q;
  assign build_word = u_frame.u_dut.u_build.word;
  assign build_share = u_frame.u_dut.u_build.word_crc;
  assign mac_word = u_frame.u_dut.u_build.build_mac_word;
  assign mac_abort = u_frame.u_dut.u_build.build_mac_abort;
  assign crc = u_frame.u_dut.u_mac.crc_q;
  assign crc_next = u_frame.u_dut.u_mac.crc_next;
  assign fcs_held = u_frame.u_dut.u_mac.fcs_q;
  assign pending = u_frame.u_dut.u_mac.pending_q;
  assign mac_open = u_frame.u_dut.u_mac.in_frame_q;

  // Words one cycle back: the builder's word and its CRC share, and the word the MAC took with
  // the CRC before and after it
  tbt_tx_word_t build_word_q;
  logic [31:0] build_share_q;
  tbt_tx_word_t fed_word_q;
  logic fed_q;
  logic [31:0] crc_before_q;
  logic [31:0] crc_step_q;

  always_ff @(posedge clk) begin
    build_word_q <= build_word;
    build_share_q <= build_share;
    fed_word_q <= mac_word;
    fed_q <= rst_n && mac_open && !mac_abort && mac_word.kind == WORD_DATA;
    crc_before_q <= crc;
    crc_step_q <= crc_next;
  end

  // The MAC's input register holds the builder's word of the cycle before, with its share
  always_comb begin
    if (rst_n) begin
      word_from_builder :
      assert (mac_word.kind != WORD_DATA
              || (mac_word.data == build_word_q.data && mac_word.bytes == build_word_q.bytes
                  && mac_word.data_crc == build_share_q));
    end
  end

  // Lanes of the port word: data the MAC folded in, then FCS bytes, then the first control lane
  logic [ 3:0] fed_bytes;
  logic [ 3:0] control_lane;
  logic [ 2:0] fcs_count_q;
  logic [ 3:0] fcs_in_word;
  logic [31:0] fcs;

  assign fed_bytes = fed_q ? fed_word_q.bytes : 4'd0;
  assign fcs = ~crc;

  always_comb begin
    control_lane = 4'd8;
    for (int lane = 7; lane >= 0; lane--) begin
      if (txc[lane]) control_lane = 4'(lane);
    end
  end

  assign fcs_in_word = (control_lane > fed_bytes) ? control_lane - fed_bytes : 4'd0;

  always_ff @(posedge clk) begin
    if (!rst_n || frame_start) begin
      fcs_count_q <= '0;
    end else if (in_frame) begin
      fcs_count_q <= fcs_count_q + 3'(fcs_in_word);
    end
  end

  // CRC register: set at the /S/ word, and in the frame changed by exactly the folded words
  always_comb begin
    if (rst_n) begin
      if (frame_start) start_crc : assert (crc == 32'hFFFF_FFFF);
      if (in_frame) begin
        crc_update : assert (crc == (fed_q ? crc_step_q : crc_before_q));
        fed_shape :
        assert (!fed_q || (fed_bytes >= 4'd1 && fed_bytes <= 4'd8 && fcs_count_q == '0));
        control_end :
        assert (control_lane == 4'd8 || term_lanes[control_lane[2:0]] || error_lanes[control_lane[2:0]]);
      end
    end
  end

  // Port lanes of a frame word without /E/
  for (genvar lane = 0; lane < 8; lane++) begin : g_lane
    int fcs_index;

    assign fcs_index = int'(fcs_count_q) + lane - int'(fed_bytes);

    always_comb begin
      if (rst_n && in_frame && error_lanes == '0) begin
        if (lane < int'(fed_bytes)) begin
          data_lane : assert (!txc[lane] && txd[8*lane+:8] == fed_word_q.data[8*lane+:8]);
        end else if (lane < int'(control_lane)) begin
          fcs_lane : assert (fcs_index < 4 && txd[8*lane+:8] == 8'(fcs >> (8 * fcs_index)));
        end
      end
    end
  end

  always_comb begin
    if (rst_n && in_frame && error_lanes == '0 && term_lanes != '0) begin
      fcs_complete : assert (int'(fcs_count_q) + int'(fcs_in_word) == 4);
    end
  end

  // Invariants the induction needs
  always_comb begin
    if (rst_n) begin
      fcs_held_inverse : assert (pending == '0 || fcs_held == ~crc);
      fcs_before_tail : assert (!in_frame || !mac_open || fcs_count_q == '0);
    end
  end

endmodule
