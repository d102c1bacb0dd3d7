// Bound checker of the line arbiter
module tbt_line_arb_chk
  import tbt_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input tbt_rx_beat_t                     mac_arb_beat_a_c2,
    input tbt_rx_beat_t                     mac_arb_beat_b_c2,
    input logic                             ext_arb_ready,
    input tbt_mrg_beat_t                    arb_ext_beat_c3,
    input tbt_verdict_t                     arb_all_verdict,
    input tbt_emask_t                       id_held,
    input logic          [     NUM_CTX-1:0] ctx_carries,
    input logic          [             1:0] live_landed,
    input logic          [   CHANNEL_W-1:0] ctx_channel        [NUM_CTX],
    input tbt_rx_seq_t                      mac_arb_seq_a,
    input tbt_rx_seq_t                      mac_arb_seq_b,
    input logic          [       SEQ_W-1:0] buf_seq,
    input logic          [NUM_CHANNELS-1:0] host_expected_write,
    input logic          [       SEQ_W-1:0] host_expected_value,
    input logic                             move_taken,
    input logic          [   CHANNEL_W-1:0] move_channel,
    input logic          [       SEQ_W-1:0] move_to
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
  assert property (@(posedge clk) disable iff (!rst_n) live_a.valid |-> ($past(
      mac_arb_beat_a_c2.valid
  ) && !live_a.replay && (live_a.offset == $past(
      mac_arb_beat_a_c2.offset
  )) && (live_a.data[63:0] == $past(
      mac_arb_beat_a_c2.data
  )) && (live_a.keep[15:8] == '0) && ((live_a.keep & ~{8'h00, $past(
      mac_arb_beat_a_c2.keep
  )}) == '0)));

  live_b_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) live_b.valid |-> ($past(
      mac_arb_beat_b_c2.valid
  ) && !live_b.replay && (live_b.offset == $past(
      mac_arb_beat_b_c2.offset
  )) && (live_b.data[63:0] == $past(
      mac_arb_beat_b_c2.data
  )) && (live_b.keep[15:8] == '0) && ((live_b.keep & ~{8'h00, $past(
      mac_arb_beat_b_c2.keep
  )}) == '0)));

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
      |=> (buffered.valid && (buffered.offset == $past(
      buffered.offset
  )) && (buffered.sof == $past(
      buffered.sof
  )) && (buffered.data[63:0] == $past(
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
         && $past(
        rst_n
    ) && !((x == CTX_BUF) && buffer_waited)) |->
        (!held_before[arb_ext_beat_c3[x].epoch] || shown_before[arb_ext_beat_c3[x].epoch]));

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

  // Delivery order. A frame is delivered when its last part has been taken and its id broadcast
  // good, or its last part of a replay known good has been taken. A live frame carries the number
  // last landed on its line and a replay the number of its descriptor. We keep our own expected
  // number per channel, moved by deliveries, resolved gaps and host writes.
  logic [SEQ_W-1:0] line_seq_q[2];
  logic [SEQ_W-1:0] line_seq  [2];
  assign line_seq[0] = mac_arb_seq_a.valid ? mac_arb_seq_a.seq : line_seq_q[0];
  assign line_seq[1] = mac_arb_seq_b.valid ? mac_arb_seq_b.seq : line_seq_q[1];

  logic [NUM_CTX-1:0] part_taken;
  logic [NUM_CTX-1:0] frame_start;
  logic [NUM_CTX-1:0] open_q;
  logic [NUM_CTX-1:0] judged_q;
  logic [NUM_CTX-1:0] good_q;
  logic [NUM_CTX-1:0] ended_q;
  logic [EPOCH_W-1:0] epoch_q[NUM_CTX];
  logic [CHANNEL_W-1:0] channel_q[NUM_CTX];
  logic [SEQ_W-1:0] buf_seq_q;
  logic [NUM_CTX-1:0] open_now;
  logic [NUM_CTX-1:0] judged_now;
  logic [NUM_CTX-1:0] good_now;
  logic [NUM_CTX-1:0] ended_now;
  logic [EPOCH_W-1:0] epoch_now[NUM_CTX];
  logic [CHANNEL_W-1:0] channel_now[NUM_CTX];
  logic [SEQ_W-1:0] seq_now[NUM_CTX];
  logic [NUM_CTX-1:0] delivered;

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      part_taken[x] = arb_ext_beat_c3[x].valid && ((x != CTX_BUF) || ext_arb_ready);
      frame_start[x] = part_taken[x] && arb_ext_beat_c3[x].sof;
      open_now[x] = frame_start[x] ? arb_ext_beat_c3[x].open : open_q[x];
      judged_now[x] = frame_start[x] ? !arb_ext_beat_c3[x].open : judged_q[x];
      good_now[x] = frame_start[x] ? !arb_ext_beat_c3[x].open : good_q[x];
      ended_now[x] = frame_start[x] ? 1'b0 : ended_q[x];
      epoch_now[x] = frame_start[x] ? arb_ext_beat_c3[x].epoch : epoch_q[x];
      channel_now[x] = frame_start[x] ? arb_ext_beat_c3[x].channel : channel_q[x];
      if (open_now[x] && !judged_now[x] && shown[epoch_now[x]]) begin
        judged_now[x] = 1'b1;
        good_now[x]   = arb_all_verdict.good[epoch_now[x]];
      end
      if (part_taken[x] && arb_ext_beat_c3[x].eof) ended_now[x] = 1'b1;
      delivered[x] = ended_now[x] && judged_now[x] && good_now[x]
          && (frame_start[x] || !(ended_q[x] && judged_q[x]));
    end
    seq_now[CTX_LIVE_A] = line_seq[0];
    seq_now[CTX_LIVE_B] = line_seq[1];
    seq_now[CTX_BUF] = frame_start[CTX_BUF] ? buf_seq : buf_seq_q;
  end

  logic [SEQ_W-1:0] expected_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] resync_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_seq_q <= '{default: '0};
      open_q <= '0;
      judged_q <= '0;
      good_q <= '0;
      ended_q <= '0;
      epoch_q <= '{default: '0};
      channel_q <= '{default: '0};
      buf_seq_q <= '0;
      expected_q <= '{default: '0};
      resync_q <= '0;
    end else begin
      line_seq_q <= line_seq;
      open_q <= open_now;
      judged_q <= judged_now;
      good_q <= good_now;
      ended_q <= ended_now;
      epoch_q <= epoch_now;
      channel_q <= channel_now;
      buf_seq_q <= seq_now[CTX_BUF];
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int x = 0; x < NUM_CTX; x++) begin
          if (delivered[x] && (channel_now[x] == CHANNEL_W'(c))) begin
            resync_q[c] <= 1'b0;
            if (seq_now[x] == expected_q[c]) expected_q[c] <= expected_q[c] + 1'b1;
          end
        end
        if (move_taken && (move_channel == CHANNEL_W'(c))) expected_q[c] <= move_to;
        if (host_expected_write[c]) begin
          expected_q[c] <= host_expected_value;
          resync_q[c]   <= 1'b1;
        end
      end
    end
  end

  // A frame in flight across a host write may still close with its own number
  for (genvar x = 0; x < NUM_CTX; x++) begin : g_delivery
    delivered_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        (delivered[x] && !resync_q[channel_now[x]]) |-> (seq_now[x] == expected_q[channel_now[x]]));

    for (genvar y = x + 1; y < NUM_CTX; y++) begin : g_other
      one_delivery_per_channel :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(delivered[x] && delivered[y] && (channel_now[x] == channel_now[y])));
    end
  end

endmodule

bind tbt_line_arb tbt_line_arb_chk u_line_arb_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .mac_arb_beat_a_c2  (mac_arb_beat_a_c2),
    .mac_arb_beat_b_c2  (mac_arb_beat_b_c2),
    .ext_arb_ready      (ext_arb_ready),
    .arb_ext_beat_c3    (arb_ext_beat_c3),
    .arb_all_verdict    (arb_all_verdict),
    .id_held            (id_held),
    .ctx_carries        ({buf_busy, (live_in_frame | live_has_id) & ~live_blanked & line_landed}),
    .live_landed        (line_landed),
    .ctx_channel        (ctx_channel),
    .mac_arb_seq_a      (mac_arb_seq_a),
    .mac_arb_seq_b      (mac_arb_seq_b),
    .buf_seq            (desc_q[buf_line][buf_slot].seq),
    .host_expected_write(host_expected_write),
    .host_expected_value(host_expected_value),
    .move_taken         (move_taken),
    .move_channel       (move_channel),
    .move_to            (move_to)
);
