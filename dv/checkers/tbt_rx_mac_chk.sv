// Bound checks of the receive MAC
module tbt_rx_mac_chk
  import tbt_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic            [XGMII_DATA_W-1:0] feed_rxd,
    input logic                               s1_valid,
    input logic                               start_ok,
    input logic                               verdict_word,
    input tbt_host_req_t                      host_req,
    input tbt_host_rsp_t                      host_rsp,
    input tbt_rx_beat_t                       mac_arb_beat,
    input tbt_rx_seq_t                        mac_arb_seq,
    input tbt_rx_verdict_t                    mac_arb_verdict,
    input logic                               mac_arb_frame_start
);

  // Frame tracking on the beat stream
  logic open_q;
  logic [OFFSET_W-1:0] next_offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      next_offset_q <= '0;
    end else if (mac_arb_beat.valid) begin
      open_q <= !mac_arb_beat.eof;
      next_offset_q <= mac_arb_beat.offset + OFFSET_W'(XGMII_DATA_W / 8);
    end
  end

  // Budget: a beat is the port word of two cycles before
  a_beat_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mac_arb_beat.valid |-> ($past(
      s1_valid
  ) && (mac_arb_beat.data == $past(
      feed_rxd, LAT_RX_MAC
  ))));

  // Verdict one register after the verdict word
  a_verdict_after_word :
  assert property (@(posedge clk) disable iff (!rst_n) mac_arb_verdict.valid |-> $past(
      verdict_word
  ));

  a_verdict_good :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_arb_verdict.valid |-> (mac_arb_verdict.good == (mac_arb_verdict.reason == '0)));

  // One verdict a frame
  logic judged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judged_q <= 1'b0;
    end else if (start_ok) begin
      judged_q <= 1'b0;
    end else if (mac_arb_verdict.valid) begin
      judged_q <= 1'b1;
    end
  end

  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) mac_arb_verdict.valid |-> !judged_q);

  // Beat framing
  a_sof_opens :
  assert property (@(posedge clk) disable iff (!rst_n) mac_arb_beat.valid |-> (mac_arb_beat.sof == !open_q));

  a_offset_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mac_arb_beat.valid && !mac_arb_beat.sof) |-> (mac_arb_beat.offset == next_offset_q));

  a_keep_in_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !mac_arb_beat.valid |-> (mac_arb_beat.keep == '0));

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) mac_arb_beat.valid |-> $onehot0(
      mac_arb_beat.keep ^ {mac_arb_beat.keep[6:0], 1'b0}
  ) || ($countones(
      mac_arb_beat.keep ^ {mac_arb_beat.keep[6:0], 1'b0}
  ) == 2));

  a_seq_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_arb_seq.valid |-> (mac_arb_beat.valid && (mac_arb_seq.channel == mac_arb_beat.channel)));

  a_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_arb_frame_start == (mac_arb_beat.valid && mac_arb_beat.sof));

  // Host answers once a request
  a_host_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) host_rsp.ready |=> !host_rsp.ready);

  a_host_answers :
  assert property (@(posedge clk) disable iff (!rst_n) (host_req.valid && !host_rsp.ready) |=> host_rsp.ready);

endmodule

// Predicted frame end of the port stage
module tbt_rx_mac_port_chk
  import tbt_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           in_frame_q,
    input logic signed [            15:0] frame_index_q,
    input logic                           frame_end,
    input logic                           verdict_word,
    input logic                           pred_valid_q,
    input logic        [            16:0] pred_len_q,
    input logic                           pred_here_q,
    input logic        [XGMII_CTRL_W-1:0] pred_tail_q,
    input logic                           pred_fire,
    input logic                           past_pred_q
);

  // A verdict from the prediction is formed in the word holding the predicted last FCS byte
  a_verdict_at_predicted_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    pred_fire |-> ((17'(frame_index_q) < pred_len_q) && (pred_len_q <= 17'(frame_index_q) + 17'd8)));

  a_verdict_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    pred_fire |-> pred_tail_q[3'(pred_len_q - 17'(frame_index_q) - 17'd1)]);

  // Any other verdict word ends a frame cut short
  a_verdict_cut_short :
  assert property (@(posedge clk) disable iff (!rst_n)
    (verdict_word && !pred_fire) |-> (frame_end && !past_pred_q));

  // The prediction is armed before its word reaches the port
  a_prediction_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pred_valid_q && in_frame_q && !pred_here_q && !past_pred_q) |->
        (pred_len_q > 17'(frame_index_q) + 17'd8));

  a_prediction_tail :
  assert property (@(posedge clk) disable iff (!rst_n) pred_here_q |-> $onehot(pred_tail_q));

endmodule

bind tbt_rx_mac tbt_rx_mac_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .feed_rxd           (feed_rxd),
    .s1_valid           (s1_valid),
    .start_ok           (start_ok),
    .verdict_word       (verdict_word),
    .host_req           (host_req),
    .host_rsp           (host_rsp),
    .mac_arb_beat       (mac_arb_beat),
    .mac_arb_seq        (mac_arb_seq),
    .mac_arb_verdict    (mac_arb_verdict),
    .mac_arb_frame_start(mac_arb_frame_start)
);

bind tbt_rx_mac_port tbt_rx_mac_port_chk u_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_frame_q   (in_frame_q),
    .frame_index_q(frame_index_q),
    .frame_end    (frame_end),
    .verdict_word (verdict_word),
    .pred_valid_q (pred_valid_q),
    .pred_len_q   (pred_len_q),
    .pred_here_q  (pred_here_q),
    .pred_tail_q  (pred_tail_q),
    .pred_fire    (pred_fire),
    .past_pred_q  (past_pred_q)
);
