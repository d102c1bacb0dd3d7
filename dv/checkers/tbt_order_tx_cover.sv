// Order builder: standing orders, aborts by cause and parity by table
module tbt_order_tx_cover
  import tbt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input tbt_event_t evt,
    input logic       evt_valid,
    input logic       evt_ready,
    input logic [7:0] standing_free
);

  logic abort_taken;
  logic parity_taken;

  assign abort_taken = evt_valid && evt_ready && evt.code == EVT_ORDER_ABORT;
  assign parity_taken = evt_valid && evt_ready && evt.code == EVT_PARITY;

  // Fewer than two entries free, so cut-through orders with a dep wait
  standing_table_near_full :
  cover property (@(posedge clk) disable iff (!rst_n) standing_free < 8'd2);

  unverified_send :
  cover property (@(posedge clk) disable iff (!rst_n) evt_valid && evt_ready
      && evt.code == EVT_UNVERIFIED_SEND);

  // The time of day is zero for an order that never left
  abort_verdict_on_wire :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken && evt.flags == 4'd1
      && evt.data0 != '0);

  abort_verdict_at_start :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken && evt.flags == 4'd1
      && evt.data0 == '0);

  abort_body_parity :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken && evt.flags == 4'd2);

  abort_header_parity :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken && evt.flags == 4'd3);

  abort_no_header :
  cover property (@(posedge clk) disable iff (!rst_n) abort_taken && evt.flags == 4'd4);

  parity_order_body :
  cover property (@(posedge clk) disable iff (!rst_n) parity_taken && evt.flags == 4'd2);

  parity_order_header :
  cover property (@(posedge clk) disable iff (!rst_n) parity_taken && evt.flags == 4'd3);

  parity_order_host_store :
  cover property (@(posedge clk) disable iff (!rst_n) parity_taken && evt.flags == 4'd5);

endmodule

bind tbt_order_tx tbt_order_tx_cover u_order_tx_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .evt          (evt),
    .evt_valid    (evt_valid),
    .evt_ready    (evt_ready),
    .standing_free(8'(u_events.free_count))
);
