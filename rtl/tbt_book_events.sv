// Event output of the book. The price path and the size path each queue
// their own events, and evt_drop gives the number that found their queue full
// in a cycle. The error pulses to the statistics unit go through small
// backlogs, because both paths can raise one in the same cycle.
module tbt_book_events
  import tbt_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  tbt_event_t     s2_event,
    input  logic           s2_event_valid,
    input  tbt_event_t     s2_size_event,
    input  logic           s2_size_event_valid,
    output tbt_event_t     evt,
    output logic           evt_valid,
    input  logic           evt_ready,
    output tbt_unit_drop_t evt_drop,
    output logic           count_band,
    output logic           count_crossed,
    output logic           count_parity,
    output tbt_book_stat_t book_time_stat
);

  localparam int unsigned BACKLOG_W = 8;

  // Queues
  logic             price_push_ready;
  logic             price_evt_valid;
  logic             price_evt_ready;
  tbt_event_t       price_evt;
  logic       [2:0] event_count;
  logic             size_push_ready;
  logic             size_evt_valid;
  logic             size_evt_ready;
  tbt_event_t       size_evt;
  logic       [1:0] size_event_count;

  tbt_fifo #(
      .DEPTH(4),
      .WIDTH($bits(tbt_event_t))
  ) u_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_event_valid),
      .push_ready(price_push_ready),
      .push_data (s2_event),
      .pop_valid (price_evt_valid),
      .pop_ready (price_evt_ready),
      .pop_data  (price_evt),
      .count     (event_count)
  );

  tbt_fifo #(
      .DEPTH(2),
      .WIDTH($bits(tbt_event_t))
  ) u_size_event_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(s2_size_event_valid),
      .push_ready(size_push_ready),
      .push_data (s2_size_event),
      .pop_valid (size_evt_valid),
      .pop_ready (size_evt_ready),
      .pop_data  (size_evt),
      .count     (size_event_count)
  );

  // The price queue goes first, but a size event once shown stays until it
  // is taken
  logic size_shown;
  logic show_size;

  assign show_size = size_shown || !price_evt_valid;
  assign evt_valid = price_evt_valid || size_evt_valid;
  assign evt = show_size ? size_evt : price_evt;
  assign price_evt_ready = evt_ready && !show_size;
  assign size_evt_ready = evt_ready && show_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      size_shown <= 1'b0;
    end else begin
      size_shown <= show_size && size_evt_valid && !evt_ready;
    end
  end

  // Error counts to the statistics unit. Both paths can count in one cycle,
  // so the second pulse waits in a backlog that drains one a cycle.

  function automatic logic [BACKLOG_W-1:0] backlog_next(input logic [BACKLOG_W-1:0] backlog,
                                                        input logic first, input logic second);
    logic [BACKLOG_W:0] total;
    total = {1'b0, backlog} + (BACKLOG_W + 1)'(first) + (BACKLOG_W + 1)'(second);
    if (total != '0) begin
      total = total - 1'b1;
    end
    return (total > (BACKLOG_W + 1)'({BACKLOG_W{1'b1}})) ? {BACKLOG_W{1'b1}} : total[BACKLOG_W-1:0];
  endfunction

  logic                           price_parity;
  logic                           size_parity;
  logic                           price_foreign;
  logic                           size_foreign;
  logic                           price_drop;
  logic                           size_drop;
  logic           [BACKLOG_W-1:0] parity_backlog;
  logic           [BACKLOG_W-1:0] foreign_backlog;
  tbt_book_stat_t                 stat_next;

  assign price_parity = s2_event_valid && s2_event.code == EVT_PARITY;
  assign size_parity = s2_size_event_valid && s2_size_event.code == EVT_PARITY;
  assign price_foreign = s2_event_valid && s2_event.code == EVT_CHANNEL_MISMATCH;
  assign size_foreign = s2_size_event_valid && s2_size_event.code == EVT_CHANNEL_MISMATCH;
  assign price_drop = s2_event_valid && !price_push_ready;
  assign size_drop = s2_size_event_valid && !size_push_ready;

  assign stat_next.band = s2_event_valid && s2_event.code == EVT_BAND;
  assign stat_next.crossed = s2_event_valid && s2_event.code == EVT_CROSSED;
  assign stat_next.parity = price_parity || size_parity || (parity_backlog != '0);
  assign stat_next.foreign = price_foreign || size_foreign || (foreign_backlog != '0);

  assign count_band    = stat_next.band;
  assign count_crossed = stat_next.crossed;
  assign count_parity  = stat_next.parity;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_backlog  <= '0;
      foreign_backlog <= '0;
      evt_drop        <= '0;
      book_time_stat  <= '0;
    end else begin
      parity_backlog  <= backlog_next(parity_backlog, price_parity, size_parity);
      foreign_backlog <= backlog_next(foreign_backlog, price_foreign, size_foreign);
      evt_drop        <= tbt_unit_drop_t'(price_drop) + tbt_unit_drop_t'(size_drop);
      book_time_stat  <= stat_next;
    end
  end

endmodule
