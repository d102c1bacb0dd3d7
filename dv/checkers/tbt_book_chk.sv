// Bound checks of tbt_book: budget, lane fan-out, flags at verdicts, remaps, handshakes
module tbt_book_chk
  import tbt_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter  int unsigned NUM_LANES       = tbt_pkg::NUM_LANES,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input tbt_host_req_t                        host_req,
    input tbt_host_rsp_t                        host_rsp,
    input tbt_event_t                           evt,
    input logic                                 evt_valid,
    input logic                                 evt_ready,
    input tbt_msg_token_t                       ext_book_token,
    input tbt_verdict_t                         arb_all_verdict,
    input tbt_book_lane_t [      NUM_LANES-1:0] book_lane_msg,
    input tbt_limit_upd_t [      NUM_LANES-1:0] book_lane_limit,
    input tbt_remap_t     [      NUM_LANES-1:0] book_lane_remap,
    input tbt_slot_upd_t                        book_risk_slot_upd,
    input logic                                 risk_book_slot_done,
    input logic           [NUM_INSTRUMENTS-1:0] row_valid,
    input logic           [NUM_INSTRUMENTS-1:0] row_flag,
    input logic                                 s2_write,
    input logic                                 s2_closed_before,
    input logic                                 s2_closing_now,
    input logic                                 book_we,
    input logic                                 host_book_re,
    input logic                                 host_book_clear,
    input logic                                 host_inst_we
);

  // Budget: a lane message shows the token read exactly LAT_BOOK cycles before
  message_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_lane_msg[0].valid && !book_lane_msg[0].refresh |-> $past(
      ext_book_token.valid, LAT_BOOK
  ) && book_lane_msg[0].instrument == $past(
      ext_book_token.instrument, LAT_BOOK
  ) && book_lane_msg[0].epoch == $past(
      ext_book_token.epoch, LAT_BOOK
  ));

  // Every lane gets the same message, and a refresh only takes a cycle the
  // token stream left free
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    lanes_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
        (book_lane_msg[lane].valid && !book_lane_msg[lane].refresh)
        == (book_lane_msg[0].valid && !book_lane_msg[0].refresh)
        && (!book_lane_msg[lane].valid || (book_lane_msg[lane].top == book_lane_msg[0].top
                                           && book_lane_msg[lane].committed == book_lane_msg[0].committed)));

    refresh_in_free_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        book_lane_msg[lane].valid && book_lane_msg[lane].refresh |-> !$past(
        ext_book_token.valid, LAT_BOOK
    ) && book_lane_msg[lane].slot.valid && !book_lane_msg[lane].size_only);
  end

  // A flag lives only on a written row, and a verdict clears every flag but
  // the one an open write sets in the same cycle
  flag_on_valid_row :
  assert property (@(posedge clk) disable iff (!rst_n) (row_flag & ~row_valid) == '0);

  verdict_clears_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_all_verdict.valid && !(s2_write && !s2_closed_before && !s2_closing_now) |=> row_flag == '0);

  // The RAM takes each row write one cycle after its flags, and host row
  // accesses never meet a write in flight
  row_write_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) book_we == $past(s2_write));

  host_row_access_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_book_re || host_book_clear |-> !book_we && !s2_write);

  // Limit updates only follow a commit or the gate's answer to a slot copy
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_limit
    limit_after_commit :
    assert property (@(posedge clk) disable iff (!rst_n) book_lane_limit[lane].valid |-> $past(
        host_inst_we || risk_book_slot_done
    ));
  end

  // One slot copy open at a time, and the gate answers only an open one
  logic slot_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_open <= 1'b0;
    end else if (book_risk_slot_upd.valid) begin
      slot_open <= 1'b1;
    end else if (risk_book_slot_done) begin
      slot_open <= 1'b0;
    end
  end

  slot_update_held :
  assert property (@(posedge clk) disable iff (!rst_n) book_risk_slot_upd.valid |-> !slot_open);

  slot_done_answers :
  assert property (@(posedge clk) disable iff (!rst_n) risk_book_slot_done |-> slot_open);

  // Marks come only while a slot commit is on its way to the table
  logic [NUM_LANES-1:0] remap_valid;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      remap_valid[lane] = book_lane_remap[lane].valid;
    end
  end

  remap_before_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      remap_valid != '0 |-> !slot_open && !book_risk_slot_upd.valid);

  // Host answers only a held request
  host_answer_held :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |-> host_req.valid);

  // An event stays until it is taken
  event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {evt_valid, host_rsp.ready, book_lane_msg[0].valid, row_flag}
  ));

endmodule

bind tbt_book tbt_book_chk #(
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
    .NUM_LANES      (NUM_LANES)
) u_tbt_book_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .host_req           (host_req),
    .host_rsp           (host_rsp),
    .evt                (evt),
    .evt_valid          (evt_valid),
    .evt_ready          (evt_ready),
    .ext_book_token     (ext_book_token),
    .arb_all_verdict    (arb_all_verdict),
    .book_lane_msg      (book_lane_msg),
    .book_lane_limit    (book_lane_limit),
    .book_lane_remap    (book_lane_remap),
    .book_risk_slot_upd (book_risk_slot_upd),
    .risk_book_slot_done(risk_book_slot_done),
    .row_valid          (row_valid),
    .row_flag           (row_flag),
    .s2_write           (s2_write),
    .s2_closed_before   (s2_closed_before),
    .s2_closing_now     (s2_closing_now),
    .book_we            (book_we),
    .host_book_re       (host_book_re),
    .host_book_clear    (host_book_clear),
    .host_inst_we       (host_inst_we)
);
