// Line arbiter with its replay buffers: every good frame delivered once and in sequence order
module tbt_line_arb_fv
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS_P = 4,
    parameter int unsigned USED_CHANNELS = 2,
    parameter int unsigned REPLAY_BYTES_P = 512,
    parameter int unsigned REPLAY_FRAMES_P = 2,
    localparam int unsigned NUM_LINES_FV = 2,
    localparam int unsigned TAG_W = 2
) (
    input logic                                   clk,
    input logic [NUM_LINES_FV-1:0]                word_valid,
    input logic [NUM_LINES_FV-1:0]                word_sof,
    input logic [NUM_LINES_FV-1:0]                word_eof,
    input logic [NUM_LINES_FV-1:0][CHANNEL_W-1:0] word_channel,
    input logic [NUM_LINES_FV-1:0][    TAG_W-1:0] word_tag,
    input logic [NUM_LINES_FV-1:0]                seq_valid,
    input logic [NUM_LINES_FV-1:0]                verdict_valid,
    input logic [NUM_LINES_FV-1:0]                verdict_good,
    input logic                                   ext_arb_ready
);

  localparam int unsigned TAG_LSB = 56;
  localparam int unsigned IDLE_WORDS = 2;

  logic rst_n;
  logic started_q;

  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Receive side, one frame at a time per line
  tbt_rx_beat_t beat[NUM_LINES_FV];
  tbt_rx_verdict_t verdict[NUM_LINES_FV];
  tbt_rx_seq_t seq[NUM_LINES_FV];
  logic [NUM_LINES_FV-1:0] frame_start;


  logic [NUM_LINES_FV-1:0] in_frame_q;
  logic [NUM_LINES_FV-1:0] had_frame_q;
  logic [NUM_LINES_FV-1:0] landed_q;
  logic [NUM_LINES_FV-1:0] judged_q;
  logic [NUM_LINES_FV-1:0] last_due_q;
  logic [1:0] idle_q[NUM_LINES_FV];
  logic [TAG_W-1:0] tag_q[NUM_LINES_FV];
  logic [OFFSET_W-1:0] offset_q[NUM_LINES_FV];
  logic [CHANNEL_W-1:0] channel_q[NUM_LINES_FV];
  logic [TAG_W-1:0] tag[NUM_LINES_FV];
  logic [CHANNEL_W-1:0] channel[NUM_LINES_FV];

  for (genvar l = 0; l < NUM_LINES_FV; l++) begin : g_line
    // Every word of a frame carries its tag in lane 7, which is a payload byte of every word
    assign tag[l] = word_sof[l] ? word_tag[l] : tag_q[l];
    assign channel[l] = word_sof[l] ? word_channel[l] : channel_q[l];
    assign beat[l] = '{
            valid: word_valid[l],
            data: XGMII_DATA_W'(tag[l]) << TAG_LSB,
            keep: word_sof[l] ? 8'hFC : 8'hFF,
            offset: word_sof[l] ? 16'hFFFE : offset_q[l],
            sof: word_sof[l],
            eof: word_eof[l],
            channel: channel[l]
        };
    assign verdict[l] = '{
            valid: verdict_valid[l],
            good: verdict_good[l],
            reason: verdict_good[l] ? 8'h00 : 8'h01
        };
    assign frame_start[l] = beat[l].valid && beat[l].sof;
    assign seq[l] = '{
            valid: seq_valid[l],
            channel: channel[l],
            seq: SEQ_W'(beat[l].sof ? tag[l] : tag_q[l])
        };

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_frame_q[l]  <= 1'b0;
        had_frame_q[l] <= 1'b0;
        landed_q[l]    <= 1'b0;
        judged_q[l]    <= 1'b0;
        last_due_q[l]  <= 1'b0;
        idle_q[l]      <= 2'(IDLE_WORDS);
        tag_q[l]       <= '0;
        channel_q[l]   <= '0;
        offset_q[l]    <= '0;
      end else begin
        if (beat[l].valid) offset_q[l] <= beat[l].offset + OFFSET_W'(8);
        if (frame_start[l]) begin
          had_frame_q[l] <= 1'b1;
          landed_q[l]    <= seq_valid[l];
          judged_q[l]    <= 1'b0;
          tag_q[l]       <= tag[l];
          channel_q[l]   <= beat[l].channel;
        end else begin
          landed_q[l] <= landed_q[l] || seq_valid[l];
          judged_q[l] <= judged_q[l] || verdict[l].valid;
        end
        if (beat[l].valid) in_frame_q[l] <= !beat[l].eof;
        last_due_q[l] <= verdict[l].valid && (in_frame_q[l] || frame_start[l]) && !beat[l].eof;
        if (beat[l].valid) idle_q[l] <= '0;
        else if (idle_q[l] != 2'(IDLE_WORDS)) idle_q[l] <= idle_q[l] + 2'd1;
      end
    end

    always_comb begin
      if (rst_n) begin
        // Words of a frame back to back, each with the frame's channel and tag
        assume (!beat[l].valid || (beat[l].sof != in_frame_q[l]));
        assume (!in_frame_q[l] || beat[l].valid);
        assume (word_channel[l] < CHANNEL_W'(USED_CHANNELS));
        assume (word_valid[l] || (!word_sof[l] && !word_eof[l]));

        // A new frame only after the last one's verdict and the idle words between frames
        assume (!frame_start[l] || !had_frame_q[l] || judged_q[l]);
        assume (!frame_start[l] || (idle_q[l] == 2'(IDLE_WORDS)));

        // One sequence field, on a word of the frame
        assume (!seq_valid[l] || (beat[l].valid && (beat[l].sof || !landed_q[l])));

        // One verdict, after the first word, at most one word before the last; good only once
        // the sequence field has landed
        assume (!verdict[l].valid || (had_frame_q[l] && !frame_start[l] && !judged_q[l]));
        assume (!last_due_q[l] || (beat[l].valid && beat[l].eof));
        assume (!(verdict[l].valid && verdict[l].good) || landed_q[l] || seq_valid[l]);
        assume (!seq_valid[l] || !judged_q[l] || !verdict[l].valid);
      end else begin
        assume (!word_valid[l] && !seq_valid[l] && !verdict_valid[l]);
      end
    end
  end

  // Design
  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  logic evt_drop;
  tbt_mrg_beat_t merged;
  tbt_verdict_t broadcast;
  tbt_chan_status_t chan_status[NUM_CHANNELS_P];
  tbt_arb_stat_t time_stat;

  tbt_line_arb #(
      .NUM_CHANNELS (NUM_CHANNELS_P),
      .REPLAY_BYTES (REPLAY_BYTES_P),
      .REPLAY_FRAMES(REPLAY_FRAMES_P)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_req             ('0),
      .host_rsp             (host_rsp),
      .evt                  (evt),
      .evt_valid            (evt_valid),
      .evt_ready            (1'b1),
      .evt_drop             (evt_drop),
      .mac_arb_beat_a_c2    (beat[0]),
      .mac_arb_beat_b_c2    (beat[1]),
      .mac_arb_seq_a        (seq[0]),
      .mac_arb_seq_b        (seq[1]),
      .mac_arb_verdict_a    (verdict[0]),
      .mac_arb_verdict_b    (verdict[1]),
      .mac_arb_frame_start_a(frame_start[0]),
      .mac_arb_frame_start_b(frame_start[1]),
      .ext_arb_ready        (ext_arb_ready),
      .arb_ext_beat_c3      (merged),
      .arb_all_verdict      (broadcast),
      .arb_all_chan_status  (chan_status),
      .arb_time_stat        (time_stat)
  );

  // Frame record of each context on the merged stream
  logic [NUM_CTX-1:0] taken;
  logic [NUM_CTX-1:0] open_q;
  logic [NUM_CTX-1:0] judged_ctx_q;
  logic [NUM_CTX-1:0] good_q;
  logic [NUM_CTX-1:0] ended_q;
  logic [EPOCH_W-1:0] epoch_q[NUM_CTX];
  logic [TAG_W-1:0] tag_ctx_q[NUM_CTX];
  logic [CHANNEL_W-1:0] channel_ctx_q[NUM_CTX];

  logic [NUM_CTX-1:0] open_now;
  logic [NUM_CTX-1:0] judged_now;
  logic [NUM_CTX-1:0] good_now;
  logic [NUM_CTX-1:0] ended_now;
  logic [NUM_CTX-1:0] done_before;
  logic [EPOCH_W-1:0] epoch_now[NUM_CTX];
  logic [TAG_W-1:0] tag_now[NUM_CTX];
  logic [CHANNEL_W-1:0] channel_now[NUM_CTX];
  logic [NUM_CTX-1:0] commit;

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      taken[x] = merged[x].valid && ((x != CTX_BUF) || ext_arb_ready);
      done_before[x] = ended_q[x] && judged_ctx_q[x];
      if (taken[x] && merged[x].sof) begin
        open_now[x]    = merged[x].open;
        judged_now[x]  = !merged[x].open;
        good_now[x]    = !merged[x].open;
        ended_now[x]   = 1'b0;
        epoch_now[x]   = merged[x].epoch;
        tag_now[x]     = merged[x].data[TAG_LSB+:TAG_W];
        channel_now[x] = merged[x].channel;
      end else begin
        open_now[x]    = open_q[x];
        judged_now[x]  = judged_ctx_q[x];
        good_now[x]    = good_q[x];
        ended_now[x]   = ended_q[x];
        epoch_now[x]   = epoch_q[x];
        tag_now[x]     = tag_ctx_q[x];
        channel_now[x] = channel_ctx_q[x];
      end
      if (open_now[x] && !judged_now[x]
          && (broadcast.good[epoch_now[x]] || broadcast.bad[epoch_now[x]])) begin
        judged_now[x] = 1'b1;
        good_now[x]   = broadcast.good[epoch_now[x]];
      end
      if (taken[x] && merged[x].eof) ended_now[x] = 1'b1;
      commit[x] = ended_now[x] && judged_now[x] && good_now[x]
          && !(done_before[x] && !(taken[x] && merged[x].sof));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= '0;
      judged_ctx_q <= '0;
      good_q       <= '0;
      ended_q      <= '0;
      for (int x = 0; x < NUM_CTX; x++) begin
        epoch_q[x]       <= '0;
        tag_ctx_q[x]     <= '0;
        channel_ctx_q[x] <= '0;
      end
    end else begin
      open_q       <= open_now;
      judged_ctx_q <= judged_now;
      good_q       <= good_now;
      ended_q      <= ended_now;
      for (int x = 0; x < NUM_CTX; x++) begin
        epoch_q[x]       <= epoch_now[x];
        tag_ctx_q[x]     <= tag_now[x];
        channel_ctx_q[x] <= channel_now[x];
      end
    end
  end

  // Next expected number of each channel. The gap window stays at its reset value, far longer
  // than the proof depth, so no gap can move it.
  localparam int unsigned COUNT_W = 4;
  logic [COUNT_W-1:0] expected_q[NUM_CHANNELS_P];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS_P; c++) expected_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS_P; c++) begin
        for (int x = 0; x < NUM_CTX; x++) begin
          if (commit[x] && (channel_now[x] == CHANNEL_W'(c))) expected_q[c] <= expected_q[c] + 1'b1;
        end
      end
    end
  end

  // Each good delivery is its channel's next expected number, and one channel delivers one frame
  // a cycle at most
  always_comb begin
    if (rst_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        assert (!commit[x] || (COUNT_W'(tag_now[x]) == expected_q[channel_now[x]]));
        for (int y = x + 1; y < NUM_CTX; y++) begin
          assert (!(commit[x] && commit[y] && (channel_now[x] == channel_now[y])));
        end
      end
    end
  end

  // Deliveries the depth reaches, checked by line_arb_delivery_cover
  always_comb begin
    if (rst_n) begin
      cover (commit[CTX_BUF]);
      cover (commit[CTX_LIVE_B]);
      cover (expected_q[0] == COUNT_W'(2));
    end
  end

endmodule
