// Extractor: its own event queue full, and the book's hold against each kind of token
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

module tbt_msg_extract_merge_cover
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 hold,
    input logic                 kept,
    input logic [CTX_BUF-1:0]   live,
    input logic                 early,
    input logic                 early_next,
    input logic [NUM_CTX-1:0]   head_pick
);

  hold_keeps_live_context_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) kept && (live == '0) && !early_next
      && (head_pick[CTX_BUF-1:0] != '0));

  hold_keeps_buffer_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) kept && (live == '0) && !early_next
      && head_pick[CTX_BUF]);

  hold_passes_live :
  cover property (@(posedge clk) disable iff (!rst_n) kept && (live != '0));

  hold_passes_early :
  cover property (@(posedge clk) disable iff (!rst_n) kept ##1 early);

  // The host's cycle leaves the next one to a waiting token
  host_cycle_passes_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) hold && !kept && !early && (live == '0)
      && !early_next && (head_pick != '0));

endmodule

bind tbt_msg_extract_merge tbt_msg_extract_merge_cover u_merge_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .hold      (hold),
    .kept      (kept),
    .live      (live),
    .early     (early),
    .early_next(early_next),
    .head_pick (head_pick)
);
