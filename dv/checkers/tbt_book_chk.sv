// Bound checks of tbt_book and of its two row arrays: budget, lane fan-out,
// epochs of messages, host cycles, flags at verdicts, remaps, handshakes
module tbt_book_chk
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned NUM_LANES       = tbt_pkg::NUM_LANES
) (
    input logic                            clk,
    input logic                            rst_n,
    input tbt_host_req_t                   host_req,
    input tbt_host_rsp_t                   host_rsp,
    input tbt_event_t                      evt,
    input logic                            evt_valid,
    input logic                            evt_ready,
    input tbt_msg_token_t                  ext_book_token,
    input tbt_size_token_t                 ext_book_size,
    input logic                            book_ext_hold,
    input tbt_verdict_t                    arb_all_verdict,
    input tbt_book_lane_t  [NUM_LANES-1:0] book_lane_msg,
    input tbt_limit_upd_t  [NUM_LANES-1:0] book_lane_limit,
    input tbt_remap_t      [NUM_LANES-1:0] book_lane_remap,
    input tbt_slot_upd_t                   book_risk_slot_upd,
    input logic                            risk_book_slot_done,
    input tbt_book_stat_t                  book_time_stat,
    input logic                            host_inst_re,
    input logic                            host_refresh,
    input logic                            host_book_re,
    input logic                            host_book_clear,
    input logic                            host_inst_we,
    input logic                            price_busy,
    input logic                            size_busy
);

  // The verdict masks never share a bit
  verdict_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_all_verdict.good & arb_all_verdict.bad) == '0);

  // Host cycles. A table read or a refresh waits under the hold when the
  // stretch's budget allows it and takes the first cycle without a token,
  // otherwise it waits with the hold clear for the stretch to end. A cycle is
  // lost when the host takes it after a cycle that showed a token under the
  // hold, or when it follows the last held cycle of an access that gave up,
  // and no stretch may lose more than two.
  localparam int unsigned HOLD_LOST_LIMIT = 2;
  localparam logic [15:0] INST_COMMIT = 16'h0030;

  // Every request is answered by s + HOST_ANSWER_CYCLES, s being its first
  // cycle on the port, and one that gives up answers with an error in
  // s + HOST_WAIT_CYCLES
  localparam int unsigned HOST_ANSWER_CYCLES = HOST_WAIT_CYCLES + 10;

  logic [15:0] request_age;
  logic        give_up_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_age <= '0;
    end else if (!host_req.valid || host_rsp.ready) begin
      request_age <= '0;
    end else if (request_age != '1) begin
      request_age <= request_age + 1'b1;
    end
  end

  assign give_up_answer = host_rsp.ready && host_rsp.error
      && request_age == 16'(HOST_WAIT_CYCLES);

  host_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req.valid && request_age >= 16'(HOST_ANSWER_CYCLES) |-> host_rsp.ready);

  logic       host_take;
  logic       kept;
  logic       bad_last;
  logic       stretch_end;
  logic       lost;
  logic [7:0] lost_q;
  logic [7:0] lost_now;

  assign host_take = host_inst_re || host_refresh;
  assign stretch_end = !ext_book_token.valid && !kept && !bad_last;
  assign lost = kept && !ext_book_token.valid;
  assign lost_now = stretch_end ? 8'd0 : lost_q + 8'(lost);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept     <= 1'b0;
      bad_last <= 1'b0;
      lost_q   <= '0;
    end else begin
      kept     <= book_ext_hold && ext_book_token.valid;
      bad_last <= arb_all_verdict.bad != '0;
      if (lost_now != 8'hFF) lost_q <= lost_now;
    end
  end

  stretch_lost_budget :
  assert property (@(posedge clk) disable iff (!rst_n) lost_now <= 8'(HOLD_LOST_LIMIT));

  // Only the host takes a kept cycle without a token, except the one after
  // an access gave up
  lost_cycle_is_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost |-> book_ext_hold && host_take || give_up_answer);

  host_first_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_ext_hold && !ext_book_token.valid |-> host_take);

  host_take_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_take |-> !ext_book_token.valid && (book_ext_hold || stretch_end));

  hold_kept_until_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_ext_hold && !host_take |=> book_ext_hold || give_up_answer);

  hold_ends_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) host_take |=> !book_ext_hold);

  hold_starts_at_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_ext_hold && !$past(book_ext_hold) |-> $past(host_req.valid || risk_book_slot_done));

  // The hold is raised with a cycle left, and for a commit's table read with
  // two, so that the commit's refresh always finds one
  hold_raised_with_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_ext_hold && !$past(book_ext_hold) |-> $past(lost_now) < 8'(HOLD_LOST_LIMIT));

  commit_read_leaves_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_ext_hold && !$past(book_ext_hold) && !$past(risk_book_slot_done)
      && $past(host_req.addr == INST_COMMIT) |-> $past(lost_now) == 8'd0);

  refresh_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n) host_refresh |-> book_ext_hold);

  // Budget: a lane message shows the token read exactly LAT_BOOK cycles before
  message_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_lane_msg[0].valid && !book_lane_msg[0].refresh |-> $past(
      ext_book_token.valid, LAT_BOOK
  ) && book_lane_msg[0].instrument == $past(
      ext_book_token.instrument, LAT_BOOK
  ) && book_lane_msg[0].epoch == $past(
      ext_book_token.epoch, LAT_BOOK
  ) && book_lane_msg[0].early == $past(
      ext_book_token.early, LAT_BOOK
  ));

  // A message carries its token's open bit after the two verdicts it met in
  // the book, and no message is left of a token whose epoch went bad
  logic [EPOCH_W-1:0] token_epoch_1;
  logic [EPOCH_W-1:0] token_epoch_2;
  logic               token_open_1;
  logic               token_open_2;
  logic               token_bad_1;
  logic               token_bad_2;

  always_ff @(posedge clk) begin
    token_epoch_1 <= ext_book_token.epoch;
    token_epoch_2 <= token_epoch_1;
    token_open_1 <= ext_book_token.open && !arb_all_verdict.good[ext_book_token.epoch];
    token_open_2 <= token_open_1 && !arb_all_verdict.good[token_epoch_1];
    token_bad_1 <= ext_book_token.open && arb_all_verdict.bad[ext_book_token.epoch];
    token_bad_2 <= token_bad_1 || (token_open_1 && arb_all_verdict.bad[token_epoch_1]);
  end

  message_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      book_lane_msg[0].valid && !book_lane_msg[0].refresh |-> !token_bad_2
      && book_lane_msg[0].open == token_open_2);

  // Every lane gets the same message, and a refresh only takes a cycle the
  // token stream left free
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    lanes_agree :
    assert property (@(posedge clk) disable iff (!rst_n)
        (book_lane_msg[lane].valid && !book_lane_msg[lane].refresh)
        == (book_lane_msg[0].valid && !book_lane_msg[0].refresh)
        && (!book_lane_msg[lane].valid || (book_lane_msg[lane].top == book_lane_msg[0].top
                                           && book_lane_msg[lane].committed == book_lane_msg[0].committed
                                           && book_lane_msg[lane].open == book_lane_msg[0].open)));

    refresh_in_free_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        book_lane_msg[lane].valid && book_lane_msg[lane].refresh |-> !$past(
        ext_book_token.valid, LAT_BOOK
    ) && book_lane_msg[lane].slot.valid && !book_lane_msg[lane].early
        && book_lane_msg[lane].open == book_lane_msg[lane].speculative);

    // Limit updates only follow a commit or the gate's answer to a slot copy
    limit_after_commit :
    assert property (@(posedge clk) disable iff (!rst_n) book_lane_limit[lane].valid |-> $past(
        host_inst_we || risk_book_slot_done
    ));
  end

  // Host row accesses never meet a read or write in flight in either array
  host_row_access_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_book_re || host_book_clear |-> !price_busy && !size_busy && !ext_book_token.valid
      && !ext_book_size.valid);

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

  event_unit :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt.unit == UNIT_BOOK);

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {evt_valid, host_rsp.ready, book_lane_msg[0].valid, book_time_stat}
  ));

endmodule

// Row flops of one array against the verdicts and the writes
module tbt_book_array_chk
  import tbt_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input tbt_verdict_t                             verdict,
    input logic         [      NUM_INSTRUMENTS-1:0] row_valid,
    input logic         [      NUM_INSTRUMENTS-1:0] row_pointer,
    input logic         [      NUM_INSTRUMENTS-1:0] row_flag,
    input logic         [NUM_INSTRUMENTS-1:0][EPOCH_W-1:0] row_epoch,
    input logic                                     s2_write,
    input logic         [               ADDR_W-1:0] s2_addr,
    input logic                                     s2_open,
    input logic         [              EPOCH_W-1:0] s2_open_epoch,
    input logic                                     s2_flag,
    input logic         [              EPOCH_W-1:0] s2_epoch,
    input logic                                     host_clear,
    input logic         [               ADDR_W-1:0] host_clear_addr,
    input logic                                     ram_we
);

  // A host clear reaches its row flops one cycle after it is taken
  logic              clear_taken;
  logic [ADDR_W-1:0] clear_taken_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_taken <= 1'b0;
    end else begin
      clear_taken <= host_clear;
    end
  end

  always_ff @(posedge clk) begin
    clear_taken_addr <= host_clear_addr;
  end

  // Rows that this cycle's verdict reaches, other than the one being written
  // or cleared
  logic [NUM_INSTRUMENTS-1:0] verdict_rows;
  logic [NUM_INSTRUMENTS-1:0] good_rows;

  always_comb begin
    for (int row = 0; row < NUM_INSTRUMENTS; row++) begin
      verdict_rows[row] = row_flag[row] && (verdict.good[row_epoch[row]] || verdict.bad[row_epoch[row]])
          && !(s2_write && s2_addr == ADDR_W'(row))
          && !(clear_taken && clear_taken_addr == ADDR_W'(row));
      good_rows[row] = verdict_rows[row] && verdict.good[row_epoch[row]];
    end
  end

  // The clear lands with no write in flight, empties the row and its flag,
  // and keeps its pointer
  logic clear_row_pointer;

  assign clear_row_pointer = row_pointer[clear_taken_addr];

  clear_empties_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_taken |-> !s2_write ##1 !row_valid[$past(clear_taken_addr)]
      && !row_flag[$past(clear_taken_addr)]
      && row_pointer[$past(clear_taken_addr)] == $past(clear_row_pointer));

  flag_on_valid_row :
  assert property (@(posedge clk) disable iff (!rst_n) (row_flag & ~row_valid) == '0);

  verdict_clears_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_rows != '0 |=> (row_flag & $past(verdict_rows)) == '0);

  good_swaps_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      good_rows != '0 |=> ((row_pointer ^ $past(row_pointer)) & $past(verdict_rows)) == $past(good_rows));

  // A write that keeps its row flagged holds an epoch with no verdict this
  // cycle, and an open write of a bad epoch never happens
  write_flag_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_write && s2_flag |-> !verdict.good[s2_epoch] && !verdict.bad[s2_epoch]);

  write_not_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_write && s2_open |-> !verdict.bad[s2_open_epoch] && (s2_flag || verdict.good[s2_open_epoch]));

  // The RAM takes each row write one cycle after its flags
  row_write_delayed :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we == $past(s2_write));

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({row_flag, row_valid, s2_write}));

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
    .ext_book_size      (ext_book_size),
    .book_ext_hold      (book_ext_hold),
    .arb_all_verdict    (arb_all_verdict),
    .book_lane_msg      (book_lane_msg),
    .book_lane_limit    (book_lane_limit),
    .book_lane_remap    (book_lane_remap),
    .book_risk_slot_upd (book_risk_slot_upd),
    .risk_book_slot_done(risk_book_slot_done),
    .book_time_stat     (book_time_stat),
    .host_inst_re       (host_inst_re),
    .host_refresh       (host_refresh),
    .host_book_re       (host_book_re),
    .host_book_clear    (host_book_clear),
    .host_inst_we       (host_inst_we),
    .price_busy         (price_busy),
    .size_busy          (size_busy)
);

bind tbt_book_array tbt_book_array_chk #(
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
) u_tbt_book_array_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .verdict        (verdict),
    .row_valid      (row_valid),
    .row_pointer    (row_pointer),
    .row_flag       (row_flag),
    .row_epoch      (row_epoch),
    .s2_write       (s2_write),
    .s2_addr        (s2_addr),
    .s2_open        (s2_open),
    .s2_open_epoch  (s2_open_epoch),
    .s2_flag        (s2_after.flagged),
    .s2_epoch       (s2_after.epoch),
    .host_clear     (host_clear),
    .host_clear_addr(host_clear_addr),
    .ram_we         (ram_we)
);

// Rollback: an open write keeps the committed copy its read saw, and a bad verdict on a flagged
// row's writer drops the flag and keeps the pointer, so the row reads as before the frame
module tbt_book_rollback_chk
  import tbt_pkg::*;
  import tbt_book_pkg::*;
#(
    parameter  int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    localparam int unsigned ADDR_W          = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input tbt_verdict_t                                    verdict,
    input logic         [NUM_INSTRUMENTS-1:0]              row_pointer,
    input logic         [NUM_INSTRUMENTS-1:0]              row_flag,
    input logic         [NUM_INSTRUMENTS-1:0][EPOCH_W-1:0] row_epoch,
    input logic                                            s1_valid,
    input logic         [    BOOK_HALF_W-1:0]              s1_committed,
    input logic                                            s2_write,
    input logic         [         ADDR_W-1:0]              s2_addr,
    input logic                                            s2_open,
    input logic         [        EPOCH_W-1:0]              s2_open_epoch,
    input logic         [    BOOK_HALF_W-1:0]              s2_committed
);

  logic [NUM_INSTRUMENTS-1:0] bad_rows;

  always_comb begin
    for (int row = 0; row < NUM_INSTRUMENTS; row++) begin
      bad_rows[row] = row_flag[row] && verdict.bad[row_epoch[row]]
          && !(s2_write && s2_addr == ADDR_W'(row));
    end
  end

  rollback_open_write_keeps_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_write && s2_open && !verdict.good[s2_open_epoch] |-> $past(s1_valid)
      && s2_committed == $past(s1_committed));

  rollback_bad_keeps_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      bad_rows != '0 |=> (row_flag & $past(bad_rows)) == '0
      && ((row_pointer ^ $past(row_pointer)) & $past(bad_rows)) == '0);

endmodule

bind tbt_book_array tbt_book_rollback_chk #(
    .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
) u_tbt_book_rollback_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .verdict      (verdict),
    .row_pointer  (row_pointer),
    .row_flag     (row_flag),
    .row_epoch    (row_epoch),
    .s1_valid     (s1_valid),
    .s1_committed (s1_base.committed),
    .s2_write     (s2_write),
    .s2_addr      (s2_addr),
    .s2_open      (s2_open),
    .s2_open_epoch(s2_open_epoch),
    .s2_committed (s2_after.committed)
);
