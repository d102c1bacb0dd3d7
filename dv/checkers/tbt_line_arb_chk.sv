// Bound checker of the line arbiter
module tbt_line_arb_chk
  import tbt_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input tbt_rx_beat_t                  mac_arb_beat_a_c2,
    input tbt_rx_beat_t                  mac_arb_beat_b_c2,
    input tbt_rx_verdict_t               mac_arb_verdict_a,
    input tbt_rx_verdict_t               mac_arb_verdict_b,
    input logic                          ext_arb_ready,
    input tbt_mrg_beat_t                 arb_ext_beat_c3,
    input tbt_verdict_t                  arb_all_verdict,
    input logic            [        1:0] owner_q,
    input logic                          own_line_q,
    input logic            [        2:0] skid_count_q     [2],
    input logic                          epoch_open_q,
    input logic                          epoch_live_q,
    input logic                          epoch_line_q,
    input logic            [EPOCH_W-1:0] epoch_q,
    input logic                          live_bad_q
);

  localparam logic [1:0] OWNER_LIVE = 2'd1;

  tbt_rx_beat_t own_beat;
  tbt_rx_verdict_t own_verdict;
  assign own_beat = own_line_q ? mac_arb_beat_b_c2 : mac_arb_beat_a_c2;
  assign own_verdict = epoch_line_q ? mac_arb_verdict_b : mac_arb_verdict_a;

  // The extractor never holds back a live frame
  live_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_ext_beat_c3.valid && !arb_ext_beat_c3.replay) |-> ext_arb_ready);

  // Budget: a live word leaves in the next cycle once the skid holds at most one word
  live_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((owner_q == OWNER_LIVE) && own_beat.valid && !own_beat.sof
       && (skid_count_q[own_line_q] <= 3'd1))
      |=> (arb_ext_beat_c3.valid
           && ((arb_ext_beat_c3.data[63:0] == $past(
      own_beat.data
  )) || (arb_ext_beat_c3.data[127:64] == $past(
      own_beat.data
  )))));

  // The live frame's verdict is broadcast in the cycle it arrives (F+1)
  live_verdict_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      (epoch_open_q && epoch_live_q && own_verdict.valid)
      |-> (arb_all_verdict.valid && (arb_all_verdict.good == own_verdict.good)
           && (arb_all_verdict.epoch == epoch_q)));

  // One epoch at a time, each closed once
  verdict_closes_open_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_all_verdict.valid |-> (epoch_open_q && (arb_all_verdict.epoch == epoch_q)));

  epoch_opens_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      (epoch_open_q && !arb_all_verdict.valid) |=> (epoch_q == $past(
      epoch_q
  )));

  merged_beat_in_open_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_ext_beat_c3.valid && arb_ext_beat_c3.sof) |-> (arb_ext_beat_c3.epoch == epoch_q));

  // Nothing of a bad live frame enters the extractor after its verdict
  squash_after_bad :
  assert property (@(posedge clk) disable iff (!rst_n)
      (live_bad_q && arb_ext_beat_c3.valid && !arb_ext_beat_c3.replay && !arb_ext_beat_c3.sof)
      |-> (arb_ext_beat_c3.keep == '0));

  // Stream handshake: a beat holds until taken
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_ext_beat_c3.valid && !ext_arb_ready) |=> (arb_ext_beat_c3 == $past(
      arb_ext_beat_c3
  )));

endmodule

bind tbt_line_arb tbt_line_arb_chk u_line_arb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .mac_arb_beat_a_c2(mac_arb_beat_a_c2),
    .mac_arb_beat_b_c2(mac_arb_beat_b_c2),
    .mac_arb_verdict_a(mac_arb_verdict_a),
    .mac_arb_verdict_b(mac_arb_verdict_b),
    .ext_arb_ready    (ext_arb_ready),
    .arb_ext_beat_c3  (arb_ext_beat_c3),
    .arb_all_verdict  (arb_all_verdict),
    .owner_q          (owner_q),
    .own_line_q       (own_line_q),
    .skid_count_q     (skid_count_q),
    .epoch_open_q     (epoch_open_q),
    .epoch_live_q     (epoch_live_q),
    .epoch_line_q     (epoch_line_q),
    .epoch_q          (epoch_q),
    .live_bad_q       (live_bad_q)
);
