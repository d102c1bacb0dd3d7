// Counting rules of the error counters in tbt_time_stats_err
module tbt_time_stats_err_chk #(
    parameter int unsigned COUNT_W = 32,
    parameter int unsigned NUM_ERR_COUNTERS = 30
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     host_err_snapshot,
    input logic                                     host_err_clear,
    input logic [NUM_ERR_COUNTERS-1:0][COUNT_W-1:0] count_q,
    input logic [NUM_ERR_COUNTERS-1:0][COUNT_W-1:0] err_host_snapshot
);

  for (genvar i = 0; i < NUM_ERR_COUNTERS; i++) begin : g_counter
    // A counter only grows between clears, and a saturated one stays saturated
    a_grows :
    assert property (@(posedge clk) disable iff (!rst_n) !host_err_clear |=> (count_q[i] >= $past(
        count_q[i]
    )));

    a_saturated :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!host_err_clear && (count_q[i] == '1)) |=> (count_q[i] == '1));

    // The snapshot changes only when the host asks for one, and then takes the counter whole
    a_snapshot_held :
    assert property (@(posedge clk) disable iff (!rst_n) !host_err_snapshot |=> $stable(
        err_host_snapshot[i]
    ));

    a_snapshot_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        host_err_snapshot |=> (err_host_snapshot[i] == $past(
        count_q[i]
    )));
  end

endmodule

bind tbt_time_stats_err tbt_time_stats_err_chk #(
    .COUNT_W         (COUNT_W),
    .NUM_ERR_COUNTERS(NUM_ERR_COUNTERS)
) u_time_stats_err_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .host_err_snapshot(host_err_snapshot),
    .host_err_clear   (host_err_clear),
    .count_q          (count_q),
    .err_host_snapshot(err_host_snapshot)
);
