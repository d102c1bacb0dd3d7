// Bound checks of the message extractor
module tbt_msg_extract_chk
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input tbt_host_req_t                host_req,
    input tbt_host_rsp_t                host_rsp,
    input tbt_mrg_beat_t                arb_ext_beat,
    input logic                         ext_arb_ready,
    input tbt_msg_token_t               ext_book_token,
    input tbt_size_token_t              ext_book_size,
    input logic                         book_ext_hold,
    input logic            [STAMP_W-1:0] time_all_cycle,
    input tbt_event_t                   evt,
    input logic                         evt_valid,
    input logic                         evt_ready
);

  // The merged stream holds a refused buffer beat
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_ext_beat[CTX_BUF].valid && !ext_arb_ready) |=> (arb_ext_beat[CTX_BUF].valid && $stable(
      arb_ext_beat[CTX_BUF]
  )));

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_part
    // Payload lanes of a part are contiguous, as the arbiter sends them
    a_keep_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n) arb_ext_beat[c].valid |-> ($countones(
        arb_ext_beat[c].keep ^ {arb_ext_beat[c].keep[MRG_BYTES-2:0], 1'b0}
    ) <= 2));

    // A live part carries lanes 0 to 7 only
    if (c != CTX_BUF) begin : g_live
      a_live_lanes :
      assert property (@(posedge clk) disable iff (!rst_n)
        arb_ext_beat[c].valid |-> (arb_ext_beat[c].keep[MRG_BYTES-1:LIVE_LANES] == '0));
    end
  end

  // Only line A's token is ever early
  a_early_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ext_book_token.valid && ext_book_token.early) |-> (ext_book_token.ctx == CTX_W'(CTX_LIVE_A)));

  // Tokens of one context leave in the order they were decided. The stamps wrap, so a context
  // idle for half their range is compared afresh.
  localparam int unsigned IDLE_LIMIT = 2 ** (STAMP_W - 2);

  logic [NUM_CTX-1:0][STAMP_W-1:0] last_stamp_q;
  logic [NUM_CTX-1:0][STAMP_W-1:0] idle_q;
  logic [NUM_CTX-1:0] seen_q;
  logic [STAMP_W-1:0] stamp_step;

  assign stamp_step = ext_book_token.stamp - last_stamp_q[ext_book_token.ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_stamp_q <= '0;
      idle_q <= '0;
      seen_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ext_book_token.valid && (ext_book_token.ctx == CTX_W'(ctx))) begin
          last_stamp_q[ctx] <= ext_book_token.stamp;
          idle_q[ctx] <= '0;
          seen_q[ctx] <= 1'b1;
        end else if (idle_q[ctx] == STAMP_W'(IDLE_LIMIT)) begin
          seen_q[ctx] <= 1'b0;
        end else begin
          idle_q[ctx] <= idle_q[ctx] + STAMP_W'(1);
        end
      end
    end
  end

  a_context_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ext_book_token.valid && seen_q[ext_book_token.ctx]) |-> !stamp_step[STAMP_W-1]);

  // After a cycle that shows a token under the hold, only a live token is shown: line A's
  // early token, or a token on time in cycle 6
  localparam int unsigned LIVE_AGE = LAT_RX_MAC + LAT_LINE_ARB + 3;

  a_hold_live_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((book_ext_hold && ext_book_token.valid) ##1 ext_book_token.valid) |-> (ext_book_token.early
        || ((ext_book_token.ctx != CTX_W'(CTX_BUF))
            && (ext_book_token.stamp == time_all_cycle - STAMP_W'(LIVE_AGE)))));

  a_size_names_a_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ext_book_size.valid) |-> (ext_book_size.bid_valid || ext_book_size.ask_valid));

  // Events hold until taken
  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (evt_valid && !evt_ready) |=> (evt_valid && $stable(
      evt
  )));

  // Host answers once a request
  a_host_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |=> !host_rsp.ready);

  a_host_answers :
  assert property (@(posedge clk) disable iff (!rst_n) (host_req.valid && !host_rsp.ready) |=> host_rsp.ready);

endmodule

// Merge: one token a cycle, early only beside line B's live token, no queue overflow
module tbt_msg_extract_merge_chk
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 early,
    input tbt_msg_token_t                       token_q,
    input tbt_msg_token_t [NUM_CTX-1:0][1:0]    price,
    input logic           [NUM_CTX-1:0][1:0]    qualify,
    input logic           [CTX_BUF-1:0]         live,
    input logic                                 hold,
    input logic                                 early_next,
    input logic           [NUM_CTX-1:0]         head_pick,
    input logic           [2:0]                 waiting_new,
    input logic           [NUM_CTX-1:0][$clog2(WAIT_QUEUE_DEPTH+1)-1:0] count,
    input tbt_msg_token_t                       next_token,
    input logic           [NUM_CTX-1:0]         pop,
    input logic           [NUM_CTX-1:0]         overflow
);

  // The merge register is free whenever line A's early token is shown
  a_one_token :
  assert property (@(posedge clk) disable iff (!rst_n) early |-> !token_q.valid);

  // Early only when both live contexts decided a qualifying token
  a_early_both :
  assert property (@(posedge clk) disable iff (!rst_n)
    early |-> (price[CTX_LIVE_A][0].valid && qualify[CTX_LIVE_A][0]
               && price[CTX_LIVE_B][0].valid && qualify[CTX_LIVE_B][0]));

  // Line B's token follows through the register, unless its own verdict dropped it
  a_early_then_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    early |=> (!token_q.valid || (token_q.ctx == CTX_W'(CTX_LIVE_B))));

  // A token shown under the hold lets only a live token into the register, and no queue
  // gives up its head
  logic shown;

  assign shown = token_q.valid || early;

  a_hold_register :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hold && shown) |-> ((pop == '0) && (!next_token.valid || (live != '0))));

  // The host's cycle, under the hold with no token, keeps nothing from the waiting tokens
  a_host_cycle_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hold && !shown && (live == '0) && !early_next && ((head_pick != '0) || (waiting_new != '0)))
        |-> next_token.valid);

  // Cycles that holds take from waiting tokens, counted over each stretch in which tokens wait
  // without a break. The queues are sized for two of them.
  localparam int unsigned HOLD_LOST_LIMIT = 2;

  logic held_back;
  logic [7:0] lost_q;
  logic [7:0] lost;

  assign held_back = hold && shown && (live == '0) && !early_next
      && ((head_pick != '0) || (waiting_new != '0));
  assign lost = ((count == '0) ? 8'd0 : lost_q) + 8'(held_back);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_q <= '0;
    end else if (lost != 8'hFF) begin
      lost_q <= lost;
    end
  end

  a_hold_budget :
  assert property (@(posedge clk) disable iff (!rst_n) lost <= 8'(HOLD_LOST_LIMIT));

  a_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) overflow == '0);

endmodule

// Size skid never overflows
module tbt_msg_extract_size_chk (
    input logic clk,
    input logic rst_n,
    input logic overflow
);

  a_skid_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow);

endmodule

bind tbt_msg_extract tbt_msg_extract_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_req      (host_req),
    .host_rsp      (host_rsp),
    .arb_ext_beat  (arb_ext_beat),
    .ext_arb_ready (ext_arb_ready),
    .ext_book_token(ext_book_token),
    .ext_book_size (ext_book_size),
    .book_ext_hold (book_ext_hold),
    .time_all_cycle(time_all_cycle),
    .evt           (evt),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready)
);

bind tbt_msg_extract_merge tbt_msg_extract_merge_chk u_merge_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .early      (early),
    .token_q    (token_q),
    .price      (price),
    .qualify    (qualify),
    .live       (live),
    .hold       (hold),
    .early_next (early_next),
    .head_pick  (head_pick),
    .waiting_new(waiting_new),
    .count      (count),
    .next_token (next_token),
    .pop        (pop),
    .overflow   (overflow)
);

bind tbt_msg_extract_size tbt_msg_extract_size_chk u_size_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .overflow(overflow)
);

// Every template's size token waits for its price token's deciding byte
module tbt_msg_extract_regs_chk
  import tbt_msg_extract_pkg::*;
#(
    parameter int unsigned NUM_TEMPLATES = 16
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input tbt_template_derived_t [NUM_TEMPLATES-1:0] template_derived
);

  for (genvar t = 0; t < NUM_TEMPLATES; t++) begin : g_template
    a_size_after_price :
    assert property (@(posedge clk) disable iff (!rst_n)
      template_derived[t].size_end >= template_derived[t].decide_end);
  end

endmodule

bind tbt_msg_extract_regs tbt_msg_extract_regs_chk #(
    .NUM_TEMPLATES(NUM_TEMPLATES)
) u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .template_derived(template_derived)
);
