// Standing orders: fewer than two entries free, so cut-through orders wait
module tbt_order_tx_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] standing_free
);

  standing_table_near_full :
  cover property (@(posedge clk) disable iff (!rst_n) standing_free < 8'd2);

endmodule

bind tbt_order_tx tbt_order_tx_cover u_order_tx_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .standing_free(8'(u_events.free_count))
);
