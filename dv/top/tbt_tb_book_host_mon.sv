// Book host port and slot commit sequence, logged for the post-check in the testbench's cycles
`timescale 1ps / 1ps
module tbt_tb_book_host_mon
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_LANES = tbt_pkg::NUM_LANES
) (
    input logic                           clk,
    input logic                           rst_n,
    input tbt_host_req_t                  host_req,
    input tbt_host_rsp_t                  host_rsp,
    input tbt_book_lane_t [NUM_LANES-1:0] book_lane_msg,
    input tbt_remap_t     [NUM_LANES-1:0] book_lane_remap,
    input logic                           risk_book_slot_done
);

  int   cycle;
  int   file;
  logic waiting;

  initial cycle = 0;

  // Request first shown (S), answer (A), lane mark (M), gate answer (D) and refresh record (F)
  always @(posedge clk) begin
    cycle <= cycle + 1;
    file = tbt_tb_probe_pkg::book_host_file;
    if (rst_n && file != 0) begin
      if (host_req.valid && !waiting) begin
        $fwrite(file, "%0d S %0d %04x\n", cycle, host_req.write, host_req.addr);
      end
      if (host_req.valid && host_rsp.ready) begin
        $fwrite(file, "%0d A %0d %04x\n", cycle, host_rsp.error, host_req.addr);
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (book_lane_remap[lane].valid) $fwrite(file, "%0d M %0d\n", cycle, lane);
        if (book_lane_msg[lane].valid && book_lane_msg[lane].refresh) begin
          $fwrite(file, "%0d F %0d\n", cycle, lane);
        end
      end
      if (risk_book_slot_done) $fwrite(file, "%0d D\n", cycle);
    end
    waiting <= rst_n && host_req.valid && !host_rsp.ready;
  end

endmodule

bind tbt_book tbt_tb_book_host_mon #(
    .NUM_LANES(NUM_LANES)
) u_tb_book_host (
    .clk                (clk),
    .rst_n              (rst_n),
    .host_req           (host_req),
    .host_rsp           (host_rsp),
    .book_lane_msg      (book_lane_msg),
    .book_lane_remap    (book_lane_remap),
    .risk_book_slot_done(risk_book_slot_done)
);
