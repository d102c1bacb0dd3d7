// Extractor: its own event queue full, so an event is dropped
module tbt_msg_extract_cover (
    input logic clk,
    input logic rst_n,
    input logic evt_drop
);

  unit_event_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) evt_drop);

endmodule

bind tbt_msg_extract tbt_msg_extract_cover u_msg_extract_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .evt_drop(evt_drop)
);
