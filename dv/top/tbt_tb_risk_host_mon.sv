// Requests on the risk gate's register window, logged in the cycle the window takes each one, and
// the cycles in which the gate queues an EVT_PARITY
`timescale 1ps / 1ps
module tbt_tb_risk_host_mon
  import tbt_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input tbt_host_req_t  host_req,
    input tbt_host_rsp_t  host_rsp,
    input tbt_risk_stat_t risk_time_stat
);

  // Counts edges from zero as the testbench's cycle does, so both logs share one time base
  int   cycle;
  logic waiting;

  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && host_req.valid && !waiting && tbt_tb_probe_pkg::risk_host_file != 0) begin
      $fwrite(tbt_tb_probe_pkg::risk_host_file, "%0d %0d %04x %08x\n", cycle, host_req.write,
              host_req.addr, host_req.wdata);
    end
    if (rst_n && risk_time_stat.parity && tbt_tb_probe_pkg::risk_parity_file != 0) begin
      $fwrite(tbt_tb_probe_pkg::risk_parity_file, "%0d\n", cycle);
    end
    waiting <= rst_n && host_req.valid && !host_rsp.ready;
  end

endmodule

bind tbt_risk tbt_tb_risk_host_mon u_tb_risk_host (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_req      (host_req),
    .host_rsp      (host_rsp),
    .risk_time_stat(risk_time_stat)
);
