// Bound checks of the message extractor
module tbt_msg_extract_chk
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input tbt_host_req_t                                host_req,
    input tbt_host_rsp_t                                host_rsp,
    input tbt_mrg_beat_t                                arb_ext_beat,
    input logic                                         ext_arb_ready,
    input tbt_msg_token_t                               ext_book_token,
    input logic                                         accept,
    input logic                                         queue_pop,
    input logic           [$clog2(TOKEN_QUEUE_DEPTH):0] queue_count_q,
    input tbt_event_t                                   evt,
    input logic                                         evt_valid,
    input logic                                         evt_ready
);

  // Token queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count_q <= ($clog2(
      TOKEN_QUEUE_DEPTH
  ) + 1)'(TOKEN_QUEUE_DEPTH));

  // Budget: a token comes from a beat taken two cycles before, or from the queue
  a_token_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ext_book_token.valid |-> ($past(
      accept, LAT_EXTRACT
  ) || $past(
      queue_pop
  )));

  // The merged stream holds a refused beat
  a_beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arb_ext_beat.valid && !ext_arb_ready) |=> (arb_ext_beat.valid && $stable(
      arb_ext_beat
  )));

  // Payload lanes of a beat are contiguous, as the arbiter sends them
  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) arb_ext_beat.valid |-> ($countones(
      arb_ext_beat.keep ^ {arb_ext_beat.keep[MRG_BYTES-2:0], 1'b0}
  ) <= 2));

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

bind tbt_msg_extract tbt_msg_extract_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_req      (host_req),
    .host_rsp      (host_rsp),
    .arb_ext_beat  (arb_ext_beat),
    .ext_arb_ready (ext_arb_ready),
    .ext_book_token(ext_book_token),
    .accept        (accept),
    .queue_pop     (queue_pop),
    .queue_count_q (queue_count_q),
    .evt           (evt),
    .evt_valid     (evt_valid),
    .evt_ready     (evt_ready)
);
