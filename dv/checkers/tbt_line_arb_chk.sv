// Bound checker of the line arbiter
module tbt_line_arb_chk
  import tbt_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input tbt_rx_beat_t                  mac_arb_beat_a_c2,
    input tbt_rx_beat_t                  mac_arb_beat_b_c2,
    input logic                          ext_arb_ready,
    input tbt_mrg_beat_t                 arb_ext_beat_c3,
    input tbt_verdict_t                  arb_all_verdict,
    input tbt_emask_t                    id_held,
    input logic            [NUM_CTX-1:0] ctx_carries,
    input logic                  [1:0] live_landed,
    input logic          [CHANNEL_W-1:0] ctx_channel     [NUM_CTX]
);

  tbt_mrg_part_t live_a;
  tbt_mrg_part_t live_b;
  tbt_mrg_part_t buffered;
  tbt_emask_t shown;
  assign live_a = arb_ext_beat_c3[CTX_LIVE_A];
  assign live_b = arb_ext_beat_c3[CTX_LIVE_B];
  assign buffered = arb_ext_beat_c3[CTX_BUF];
  assign shown = arb_all_verdict.good | arb_all_verdict.bad;

  // Ids held and broadcast in the cycle before
  tbt_emask_t held_before;
  tbt_emask_t shown_before;
  logic buffer_waited;
  always_ff @(posedge clk) begin
    held_before   <= id_held;
    shown_before  <= shown;
    buffer_waited <= buffered.valid && !ext_arb_ready;
  end

  // A live part is the word its line showed one cycle earlier, in lanes 0 to 7
  live_a_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_a.valid |-> ($past(mac_arb_beat_a_c2.valid) && !live_a.replay
                        && (live_a.offset == $past(mac_arb_beat_a_c2.offset))
                        && (live_a.data[63:0] == $past(mac_arb_beat_a_c2.data))
                        && (live_a.keep[15:8] == '0)
                        && ((live_a.keep & ~{8'h00, $past(mac_arb_beat_a_c2.keep)}) == '0)));

  live_b_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      live_b.valid |-> ($past(mac_arb_beat_b_c2.valid) && !live_b.replay
                        && (live_b.offset == $past(mac_arb_beat_b_c2.offset))
                        && (live_b.data[63:0] == $past(mac_arb_beat_b_c2.data))
                        && (live_b.keep[15:8] == '0)
                        && ((live_b.keep & ~{8'h00, $past(mac_arb_beat_b_c2.keep)}) == '0)));

  // Byte budget of the buffer part, against the live parts that carry bytes
  logic live_a_bytes;
  logic live_b_bytes;
  assign live_a_bytes = live_a.valid && (live_a.keep != '0);
  assign live_b_bytes = live_b.valid && (live_b.keep != '0);

  buffer_budget :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffered.valid |-> (((live_a_bytes || live_b_bytes) ? (buffered.keep[15:8] == '0) : 1'b1)
                          && ((live_a_bytes && live_b_bytes) ? (buffered.keep == '0) : 1'b1)));

  // A buffer part waits for the extractor with its first word unchanged
  buffer_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (buffered.valid && !ext_arb_ready)
      |=> (buffered.valid && (buffered.offset == $past(buffered.offset))
           && (buffered.sof == $past(buffered.sof)) && (buffered.data[63:0] == $past(
      buffered.data[63:0]
  ))));

  // Verdict masks never share a bit and name only ids in use
  masks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_all_verdict.good & arb_all_verdict.bad) == '0);

  masks_name_held_ids :
  assert property (@(posedge clk) disable iff (!rst_n) (shown & ~id_held) == '0);

  // One id per context at most, so one id of the pool is always free
  three_ids_open :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(id_held) <= NUM_CTX);

  // An open part names a held id. A first part takes an id that was free, or broadcast, in the
  // cycle before, and a later part never carries open past its verdict.
  for (genvar x = 0; x < NUM_CTX; x++) begin : g_ctx
    open_part_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        (arb_ext_beat_c3[x].valid && arb_ext_beat_c3[x].open)
        |-> id_held[arb_ext_beat_c3[x].epoch]);

    no_early_reuse :
    assert property (@(posedge clk) disable iff (!rst_n)
        (arb_ext_beat_c3[x].valid && arb_ext_beat_c3[x].open && arb_ext_beat_c3[x].sof
         && $past(rst_n) && !((x == CTX_BUF) && buffer_waited))
        |-> (!held_before[arb_ext_beat_c3[x].epoch] || shown_before[arb_ext_beat_c3[x].epoch]));

    open_cleared_after_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
        (arb_ext_beat_c3[x].valid && arb_ext_beat_c3[x].open && !arb_ext_beat_c3[x].sof)
        |-> !shown_before[arb_ext_beat_c3[x].epoch]);

    // Each channel is carried by one context at a time
    for (genvar y = x + 1; y < NUM_CTX; y++) begin : g_other
      one_context_per_channel :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(ctx_carries[x] && ctx_carries[y] && (ctx_channel[x] == ctx_channel[y])));
    end
  end

  // Two open parts of one cycle that carry bytes belong to different channels, once their
  // sequence fields landed. A withdrawn frame's first blanked part still shows its id open.
  logic live_a_open;
  logic live_b_open;
  assign live_a_open = live_a_bytes && live_a.open && live_landed[0];
  assign live_b_open = live_b_bytes && live_b.open && live_landed[1];

  open_parts_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(live_a_open && live_b_open && (live_a.channel == live_b.channel))
      && !(live_a_open && buffered.valid && buffered.open && (live_a.channel == buffered.channel))
      && !(live_b_open && buffered.valid && buffered.open && (live_b.channel == buffered.channel)));

endmodule

bind tbt_line_arb tbt_line_arb_chk u_line_arb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .mac_arb_beat_a_c2(mac_arb_beat_a_c2),
    .mac_arb_beat_b_c2(mac_arb_beat_b_c2),
    .ext_arb_ready    (ext_arb_ready),
    .arb_ext_beat_c3  (arb_ext_beat_c3),
    .arb_all_verdict  (arb_all_verdict),
    .id_held          (id_held),
    .ctx_carries      ({buf_busy, (live_in_frame | live_has_id) & ~live_blanked & line_landed}),
    .live_landed      (line_landed),
    .ctx_channel      (ctx_channel)
);
