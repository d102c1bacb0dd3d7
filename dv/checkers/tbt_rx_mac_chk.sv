// Bound checks of the receive MAC
module tbt_rx_mac_chk
  import tbt_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic            [XGMII_DATA_W-1:0] feed_rxd,
    input logic                               frame_word,
    input logic                               frame_end,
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
      frame_word, LAT_RX_MAC
  ) && (mac_arb_beat.data == $past(
      feed_rxd, LAT_RX_MAC
  ))));

  // Verdict one register after the terminate word
  a_verdict_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) mac_arb_verdict.valid |-> $past(frame_end));

  a_verdict_good :
  assert property (@(posedge clk) disable iff (!rst_n)
    mac_arb_verdict.valid |-> (mac_arb_verdict.good == (mac_arb_verdict.reason == '0)));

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

bind tbt_rx_mac tbt_rx_mac_chk u_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .feed_rxd           (feed_rxd),
    .frame_word         (frame_word),
    .frame_end          (frame_end),
    .host_req           (host_req),
    .host_rsp           (host_rsp),
    .mac_arb_beat       (mac_arb_beat),
    .mac_arb_seq        (mac_arb_seq),
    .mac_arb_verdict    (mac_arb_verdict),
    .mac_arb_frame_start(mac_arb_frame_start)
);
