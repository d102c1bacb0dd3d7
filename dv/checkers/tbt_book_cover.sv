// Book parity events, by table: flag bit 0 price row, 1 band and limits, 2 channel, session and
// slots, 3 size row, and bits 3 and 1 together the size path's band copy
module tbt_book_cover
  import tbt_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input tbt_event_t evt,
    input logic       evt_valid,
    input logic       evt_ready
);

  logic [3:0] parity_flags;
  assign parity_flags = (evt_valid && evt_ready && evt.code == EVT_PARITY) ? evt.flags : '0;

  parity_book_price_row :
  cover property (@(posedge clk) disable iff (!rst_n) parity_flags[0]);

  parity_book_instrument_limits :
  cover property (@(posedge clk) disable iff (!rst_n) parity_flags[1]);

  parity_book_instrument_slots :
  cover property (@(posedge clk) disable iff (!rst_n) parity_flags[2]);

  parity_book_size_row :
  cover property (@(posedge clk) disable iff (!rst_n) parity_flags == 4'b1000);

  parity_book_band_copy :
  cover property (@(posedge clk) disable iff (!rst_n) parity_flags == 4'b1010);

endmodule

bind tbt_book tbt_book_cover u_book_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .evt      (evt),
    .evt_valid(evt_valid),
    .evt_ready(evt_ready)
);
