// Transmit MAC: turns the frame words into XGMII words, runs the CRC-32 over the
// data lanes and appends the FCS and the terminate. An abort replaces the word
// with four bytes of the unfinished CRC, /E/ and /T/, so the receiver drops the
// frame on two counts. The output register resets to error words.
module tbt_order_mac
  import tbt_pkg::*;
  import tbt_order_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  tbt_tx_word_t                    build_mac_word,
    input  logic                            build_mac_abort,
    output logic                            mac_build_fcs_done,
    output logic                            mac_build_start_loaded,
    output logic         [XGMII_DATA_W-1:0] ord_txd,
    output logic         [XGMII_CTRL_W-1:0] ord_txc
);

  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;

  logic [31:0] crc_q;
  logic [31:0] fcs_q;
  logic [ 2:0] pending_q;
  logic        in_frame_q;

  logic [ 7:0] keep;
  logic [31:0] crc_next;
  logic [31:0] fcs_now;
  logic [63:0] txd_next;
  logic [ 7:0] txc_next;
  logic [31:0] crc_d;
  logic [31:0] fcs_d;
  logic [ 2:0] pending_d;
  logic        in_frame_d;

  always_comb begin
    for (int lane = 0; lane < 8; lane++) begin
      keep[lane] = lane < 32'(build_mac_word.bytes);
    end
  end

  // The CRC is linear, so the data's share comes with the word and only the state's share
  // is formed here, one network per word length
  always_comb begin
    crc_next = crc_q ^ build_mac_word.data_crc;
    for (int length = 1; length <= 8; length++) begin
      if (32'(build_mac_word.bytes) == length) begin
        crc_next = crc32_bytes(crc_q, 64'd0, 8'((1 << length) - 1)) ^ build_mac_word.data_crc;
      end
    end
  end
  assign fcs_now = ~crc_next;

  assign mac_build_fcs_done = !build_mac_abort
      && (((build_mac_word.kind == WORD_DATA) && build_mac_word.last && in_frame_q
           && (build_mac_word.bytes <= 4'd4))
          || ((build_mac_word.kind == WORD_TAIL) && in_frame_q && (pending_q != '0)));
  assign mac_build_start_loaded = !build_mac_abort && (build_mac_word.kind == WORD_START)
      && !build_mac_word.error;

  // Next word on the port
  always_comb begin
    txd_next = {8{XGMII_IDLE}};
    txc_next = 8'hFF;
    crc_d = crc_q;
    fcs_d = fcs_q;
    pending_d = pending_q;
    in_frame_d = in_frame_q;
    if (build_mac_abort) begin
      in_frame_d = 1'b0;
      pending_d  = '0;
      if (in_frame_q) begin
        txd_next = {XGMII_IDLE, XGMII_IDLE, XGMII_TERM, XGMII_ERROR, crc_q};
        txc_next = 8'hF0;
      end
    end else begin
      case (build_mac_word.kind)
        WORD_START: begin
          if (!build_mac_word.error) begin
            txd_next = {ETH_SFD, {6{ETH_PREAMBLE}}, XGMII_START};
            txc_next = 8'h01;
            crc_d = CRC_INIT;
            in_frame_d = 1'b1;
          end
        end
        WORD_DATA: begin
          if (in_frame_q) begin
            crc_d = crc_next;
            for (int lane = 0; lane < 8; lane++) begin
              if (keep[lane]) begin
                txd_next[8*lane+:8] = build_mac_word.data[8*lane+:8];
                txc_next[lane] = 1'b0;
              end
            end
            if (build_mac_word.last) begin
              fcs_d = fcs_now;
              pending_d = (build_mac_word.bytes > 4'd4) ? 3'(build_mac_word.bytes - 4'd4) : '0;
              for (int lane = 0; lane < 8; lane++) begin
                logic [3:0] position;
                position = 4'(lane) - build_mac_word.bytes;
                if (!keep[lane] && (position < 4'd4)) begin
                  txd_next[8*lane+:8] = fcs_now[8*position[1:0]+:8];
                  txc_next[lane] = 1'b0;
                end else if (!keep[lane] && (position == 4'd4)) begin
                  txd_next[8*lane+:8] = XGMII_TERM;
                end
              end
              in_frame_d = build_mac_word.bytes >= 4'd4;
            end
          end
        end
        WORD_TAIL: begin
          if (in_frame_q) begin
            for (int lane = 0; lane < 8; lane++) begin
              logic [1:0] position;
              position = 2'(lane) - 2'(pending_q);
              if (lane < 32'(pending_q)) begin
                txd_next[8*lane+:8] = fcs_q[8*position+:8];
                txc_next[lane] = 1'b0;
              end else if (lane == 32'(pending_q)) begin
                txd_next[8*lane+:8] = XGMII_TERM;
              end
            end
            in_frame_d = 1'b0;
            pending_d  = '0;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_txd <= {8{XGMII_ERROR}};
      ord_txc <= 8'hFF;
      crc_q <= CRC_INIT;
      fcs_q <= '0;
      pending_q <= '0;
      in_frame_q <= 1'b0;
    end else begin
      ord_txd <= txd_next;
      ord_txc <= txc_next;
      crc_q <= crc_d;
      fcs_q <= fcs_d;
      pending_q <= pending_d;
      in_frame_q <= in_frame_d;
    end
  end

endmodule
