// Bound checker of the replay buffer
module tbt_replay_buf_chk #(
    parameter int unsigned NUM_PAGES = 64,
    parameter int unsigned SLOT_W = 4,
    parameter int unsigned PAGE_W = 6
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ram_en,
    input logic                 ram_we,
    input logic                 wr_line_write,
    input logic                 rd_issue,
    input logic                 rd_active_q,
    input logic [   SLOT_W-1:0] rd_slot_q,
    input logic [   PAGE_W-1:0] rd_page,
    input logic [NUM_PAGES-1:0] page_used_q,
    input logic [   SLOT_W-1:0] page_owner_q    [NUM_PAGES],
    input logic [          1:0] rd_fifo_count_q,
    input logic                 rd_pending_q,
    input logic                 buf_arb_rd_valid,
    input logic                 arb_buf_rd_ready,
    input logic                 arb_buf_rd_start,
    input logic                 arb_buf_rd_abort,
    input logic                 buf_arb_rd_sof,
    input logic                 buf_arb_rd_eof
);

  // One access a cycle, the writer first
  write_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_line_write |-> (ram_en && ram_we && !rd_issue));

  // A replay reads only pages its own frame holds
  read_owned_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_issue |-> (page_used_q[rd_page] && (page_owner_q[rd_page] == rd_slot_q)));

  // Line FIFO never overfills
  fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (2'(rd_pending_q) + rd_fifo_count_q) <= 2'd2);

  // A replay beat is offered until taken
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_arb_rd_valid && !arb_buf_rd_ready && !arb_buf_rd_abort && !arb_buf_rd_start)
      |=> buf_arb_rd_valid);

  // A replay shows its first part once, first, and nothing after its last part has been taken
  logic part_taken_q;
  logic last_taken_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_taken_q <= 1'b0;
      last_taken_q <= 1'b0;
    end else if (arb_buf_rd_start) begin
      part_taken_q <= 1'b0;
      last_taken_q <= 1'b0;
    end else if (buf_arb_rd_valid && arb_buf_rd_ready) begin
      part_taken_q <= 1'b1;
      last_taken_q <= last_taken_q || buf_arb_rd_eof;
    end
  end

  sof_first_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_arb_rd_valid && !arb_buf_rd_start) |-> (buf_arb_rd_sof == !part_taken_q));

  nothing_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buf_arb_rd_valid && !arb_buf_rd_start) |-> !last_taken_q);

endmodule

bind tbt_replay_buf tbt_replay_buf_chk #(
    .NUM_PAGES(NUM_PAGES),
    .SLOT_W   (SLOT_W),
    .PAGE_W   (PAGE_W)
) u_replay_buf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ram_en          (ram_en),
    .ram_we          (ram_we),
    .wr_line_write   (wr_line_write),
    .rd_issue        (rd_issue),
    .rd_active_q     (rd_active_q),
    .rd_slot_q       (rd_slot_q),
    .rd_page         (slot_pages_q[rd_slot_q][rd_line_q[5:3]]),
    .page_used_q     (page_used_q),
    .page_owner_q    (page_owner_q),
    .rd_fifo_count_q (rd_fifo_count_q),
    .rd_pending_q    (rd_pending_q),
    .buf_arb_rd_valid(buf_arb_rd_valid),
    .arb_buf_rd_ready(arb_buf_rd_ready),
    .arb_buf_rd_start(arb_buf_rd_start),
    .arb_buf_rd_abort(arb_buf_rd_abort),
    .buf_arb_rd_sof  (buf_arb_rd_sof),
    .buf_arb_rd_eof  (buf_arb_rd_eof)
);
