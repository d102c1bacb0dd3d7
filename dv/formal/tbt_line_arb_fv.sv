// Line arbiter with its replay buffers: every good frame delivered once and in sequence order
module tbt_line_arb_fv
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS_P = 4,
    parameter int unsigned USED_CHANNELS = 2,
    parameter int unsigned REPLAY_BYTES_P = 512,
    parameter int unsigned REPLAY_FRAMES_P = 2,
    parameter int unsigned TAG_W = 2,
    // Number of tag 0
    parameter logic [SEQ_W-1:0] BASE = '0,
    // Host writes of CHAN_EXPECTED, to a number of a tag, in any cycle
    parameter bit HOST_WRITES = 1'b0,
    // Move the expected number to the one each EVT_GAP names
    parameter bit FOLLOW_GAPS = 1'b0,
    // Longest frame in words, 0 for no limit
    parameter int unsigned MAX_WORDS = 0,
    parameter bit READY_ALWAYS = 1'b0,
    // Step a cover run must reach, 0 for none
    parameter int unsigned REACH_STEP = 0,
    localparam int unsigned NUM_LINES_FV = 2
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
    input logic                                   ext_arb_ready,
    input logic                                   host_valid,
    input logic [   CHANNEL_W-1:0]                host_channel,
    input logic [       TAG_W-1:0]                host_tag
);

  localparam int unsigned TAG_LSB = 56;
  localparam int unsigned IDLE_WORDS = 2;
  localparam int unsigned WORD_COUNT_W = 4;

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
  logic [NUM_LINES_FV-1:0] waiting;
  logic [NUM_LINES_FV-1:0] early_now;
  logic [NUM_LINES_FV-1:0] early_q;
  logic [NUM_LINES_FV-1:0] early_good_q;
  logic [NUM_LINES_FV-1:0] last_due_q;
  logic [1:0] idle_q[NUM_LINES_FV];
  logic [WORD_COUNT_W-1:0] words_q[NUM_LINES_FV];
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

    // A verdict belongs to the open frame until it has one, and otherwise to the next frame,
    // whose sof beat then comes in the next cycle
    assign waiting[l] = had_frame_q[l] && !judged_q[l];
    assign early_now[l] = verdict[l].valid && !frame_start[l] && !waiting[l];
    assign seq[l] = '{
            valid: seq_valid[l],
            channel: channel[l],
            seq: BASE + SEQ_W'(beat[l].sof ? tag[l] : tag_q[l])
        };

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_frame_q[l]   <= 1'b0;
        had_frame_q[l]  <= 1'b0;
        landed_q[l]     <= 1'b0;
        judged_q[l]     <= 1'b0;
        early_q[l]      <= 1'b0;
        early_good_q[l] <= 1'b0;
        last_due_q[l]   <= 1'b0;
        idle_q[l]       <= 2'(IDLE_WORDS);
        words_q[l]      <= '0;
        tag_q[l]        <= '0;
        channel_q[l]    <= '0;
        offset_q[l]     <= '0;
      end else begin
        if (beat[l].valid) offset_q[l] <= beat[l].offset + OFFSET_W'(8);
        if (frame_start[l]) begin
          had_frame_q[l] <= 1'b1;
          landed_q[l]    <= seq_valid[l];
          judged_q[l]    <= early_q[l] || verdict[l].valid;
          words_q[l]     <= WORD_COUNT_W'(1);
          tag_q[l]       <= tag[l];
          channel_q[l]   <= beat[l].channel;
        end else begin
          landed_q[l] <= landed_q[l] || seq_valid[l];
          judged_q[l] <= judged_q[l] || verdict[l].valid;
          if (beat[l].valid && (words_q[l] != '1)) words_q[l] <= words_q[l] + 1'b1;
        end
        if (beat[l].valid) in_frame_q[l] <= !beat[l].eof;
        early_q[l] <= early_now[l];
        early_good_q[l] <= early_now[l] && verdict[l].good;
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
        if (MAX_WORDS != 0) begin
          assume (!beat[l].valid || beat[l].eof
                  || ((beat[l].sof ? WORD_COUNT_W'(0) : words_q[l]) < WORD_COUNT_W'(MAX_WORDS - 1)));
        end

        // A new frame only after the last one's verdict and the idle words between frames
        assume (!frame_start[l] || !had_frame_q[l] || judged_q[l]);
        assume (!frame_start[l] || (idle_q[l] == 2'(IDLE_WORDS)));

        // One sequence field, on a word of the frame
        assume (!seq_valid[l] || (beat[l].valid && (beat[l].sof || !landed_q[l])));

        // One verdict, at most one word before the last; good only once the sequence field has
        // landed. A cut frame's verdict may come with its sof beat, or one cycle before it when
        // that beat is its only one.
        assume (!verdict[l].valid
                || (frame_start[l] ? !early_q[l] : (waiting[l] || !in_frame_q[l])));
        assume (!early_q[l]
                || (frame_start[l] && beat[l].eof && (!early_good_q[l] || seq_valid[l])));
        assume (!last_due_q[l] || (beat[l].valid && beat[l].eof));
        assume (!(verdict[l].valid && verdict[l].good) || early_now[l] || seq_valid[l]
                || (landed_q[l] && !frame_start[l]));
        assume (!seq_valid[l] || !judged_q[l] || !verdict[l].valid || frame_start[l]);
      end else begin
        assume (!word_valid[l] && !seq_valid[l] && !verdict_valid[l]);
      end
    end
  end

  if (READY_ALWAYS) begin : g_ready
    always_comb if (rst_n) assume (ext_arb_ready);
  end

  // Host writes of CHAN_EXPECTED, each held until it is answered
  tbt_host_req_t host_req;
  tbt_host_rsp_t host_rsp;
  logic [SEQ_W-1:0] host_value;
  logic host_valid_q;
  logic [CHANNEL_W-1:0] host_channel_q;
  logic [TAG_W-1:0] host_tag_q;
  logic host_answered_q;
  logic host_held;

  assign host_value = BASE + SEQ_W'(host_tag);
  assign host_req = '{
          valid: host_valid,
          write: 1'b1,
          addr: 16'h0104 + {host_channel, 5'h00},
          wdata: host_value
      };
  assign host_held = host_valid_q && !host_answered_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_valid_q    <= 1'b0;
      host_answered_q <= 1'b0;
    end else begin
      host_valid_q    <= host_valid;
      host_answered_q <= host_rsp.ready;
    end
    host_channel_q <= host_channel;
    host_tag_q     <= host_tag;
  end

  always_comb begin
    if (rst_n && HOST_WRITES) begin
      assume (!host_valid || (host_channel < CHANNEL_W'(USED_CHANNELS)));
      assume (!host_held
              || (host_valid && (host_channel == host_channel_q) && (host_tag == host_tag_q)));
    end else begin
      assume (!host_valid);
    end
  end

  // Design
  tbt_event_t evt;
  logic evt_valid;
  tbt_unit_drop_t evt_drop;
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
      .host_req             (host_req),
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
  logic [NUM_CTX-1:0] failed_now;
  logic [NUM_CTX-1:0] passed_now;
  logic [EPOCH_W-1:0] epoch_now[NUM_CTX];
  logic [TAG_W-1:0] tag_now[NUM_CTX];
  logic [CHANNEL_W-1:0] channel_now[NUM_CTX];
  logic [NUM_CTX-1:0] commit;

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      taken[x] = merged[x].valid && ((x != CTX_BUF) || ext_arb_ready);
      done_before[x] = ended_q[x] && judged_ctx_q[x];
      failed_now[x] = 1'b0;
      passed_now[x] = 1'b0;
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
        failed_now[x] = broadcast.bad[epoch_now[x]];
        passed_now[x] = broadcast.good[epoch_now[x]];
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

  // A frame closes, and its channel's expected number moves, when its id is broadcast good, or in
  // the cycle after its last part is taken for a replay shown known good. A live frame's verdict
  // can come one word before its last part, so the close is not always the cycle of the delivery.
  logic [NUM_CTX-1:0] known_commit_q;
  logic [NUM_CTX-1:0] closing;
  logic [TAG_W-1:0] closing_tag[NUM_CTX];
  logic [CHANNEL_W-1:0] closing_channel[NUM_CTX];
  logic [SEQ_W-1:0] closing_seq[NUM_CTX];

  always_ff @(posedge clk) begin
    if (!rst_n) known_commit_q <= '0;
    else known_commit_q <= commit & ~open_now;
  end

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      closing[x] = known_commit_q[x] || passed_now[x];
      closing_tag[x] = known_commit_q[x] ? tag_ctx_q[x] : tag_now[x];
      closing_channel[x] = known_commit_q[x] ? channel_ctx_q[x] : channel_now[x];
      closing_seq[x] = BASE + SEQ_W'(closing_tag[x]);
    end
  end

  // Gaps are taken from the record the arbiter raises, in the cycle it moves the number. The event
  // itself can wait several cycles behind frame-bad events of both lines, and by then the frame
  // the gap moved to may have closed.
  logic gap_raised;
  tbt_event_t gap_record;

  assign gap_raised = u_dut.event_all[tbt_line_arb_pkg::EVT_GAP_SRC];
  assign gap_record = u_dut.u_regs.event_record[tbt_line_arb_pkg::EVT_GAP_SRC];

  // Deliveries, closes, host writes and gaps of each channel in this cycle
  logic [NUM_CHANNELS_P-1:0] delivered;
  logic [SEQ_W-1:0] channel_seq[NUM_CHANNELS_P];
  logic [NUM_CHANNELS_P-1:0] closed;
  logic [SEQ_W-1:0] closed_seq[NUM_CHANNELS_P];
  logic [NUM_CHANNELS_P-1:0] host_write;
  logic [NUM_CHANNELS_P-1:0] gap_moved;
  logic [SEQ_W-1:0] gap_from;
  logic [SEQ_W-1:0] gap_to;
  logic [SEQ_W-1:0] gap_distance;
  logic [SEQ_W-1:0] gap_tag;

  always_comb begin
    delivered = '0;
    closed = '0;
    host_write = '0;
    gap_moved = '0;
    for (int c = 0; c < NUM_CHANNELS_P; c++) begin
      channel_seq[c] = '0;
      closed_seq[c]  = '0;
    end
    for (int x = 0; x < NUM_CTX; x++) begin
      if (commit[x]) begin
        delivered[channel_now[x]]   = 1'b1;
        channel_seq[channel_now[x]] = BASE + SEQ_W'(tag_now[x]);
      end
      if (closing[x]) begin
        closed[closing_channel[x]]     = 1'b1;
        closed_seq[closing_channel[x]] = closing_seq[x];
      end
    end
    if (host_valid && host_rsp.ready) host_write[host_channel] = 1'b1;
    gap_from = SEQ_W'(gap_record.data0);
    gap_to = SEQ_W'(gap_record.data1);
    gap_distance = gap_to - gap_from;
    gap_tag = gap_to - BASE;
    if (FOLLOW_GAPS && gap_raised) gap_moved[CHANNEL_W'(gap_record.id)] = 1'b1;
  end

  // Next expected number of each channel. A close advances it only from its own number, and a
  // host write wins over a close or a gap in the same cycle, as in the arbiter. A resolved gap
  // moves it to the number its record names.
  logic [SEQ_W-1:0] expected_q[NUM_CHANNELS_P];
  logic [SEQ_W-1:0] advanced  [NUM_CHANNELS_P];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS_P; c++) begin
      advanced[c] = expected_q[c];
      if (closed[c] && (closed_seq[c] == expected_q[c])) advanced[c] = expected_q[c] + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS_P; c++) expected_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS_P; c++) begin
        expected_q[c] <= advanced[c];
        if (gap_moved[c]) expected_q[c] <= gap_to;
        if (host_write[c]) expected_q[c] <= host_value;
      end
    end
  end

  // A frame already in flight at a host write still closes with its own number, which was the
  // channel's expected number at that write or at an earlier one since the last close. We keep
  // those numbers as a mask over the tags and accept one of them for the next close.
  logic [2**TAG_W-1:0] excused_q[NUM_CHANNELS_P];
  logic [SEQ_W-1:0] advanced_tag[NUM_CHANNELS_P];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS_P; c++) advanced_tag[c] = advanced[c] - BASE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS_P; c++) excused_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS_P; c++) begin
        if (closed[c]) excused_q[c] <= '0;
        if (host_write[c]) begin
          excused_q[c] <= (closed[c] ? '0 : excused_q[c])
              | ((advanced_tag[c] < SEQ_W'(2 ** TAG_W)) ? (2 ** TAG_W)'(1) << advanced_tag[c] : '0);
        end
      end
    end
  end

  // Tags of each channel whose good verdict a line has shown
  logic [2**TAG_W-1:0] good_seen_q[NUM_CHANNELS_P];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CHANNELS_P; c++) good_seen_q[c] <= '0;
    end else begin
      for (int l = 0; l < NUM_LINES_FV; l++) begin
        if ((verdict[l].valid && verdict[l].good && !early_now[l])
            || (frame_start[l] && early_good_q[l])) begin
          good_seen_q[channel[l]][tag[l]] <= 1'b1;
        end
      end
    end
  end

  // Each good close is its channel's next expected number, or after a host write a number the
  // write may have overtaken, and one channel delivers and closes one frame a cycle at most
  always_comb begin
    if (rst_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        assert (!closing[x] || (closing_seq[x] == expected_q[closing_channel[x]])
                || excused_q[closing_channel[x]][closing_tag[x]]);
        for (int y = x + 1; y < NUM_CTX; y++) begin
          assert (!(commit[x] && commit[y] && (channel_now[x] == channel_now[y])));
          assert (!(closing[x] && closing[y] && (closing_channel[x] == closing_channel[y])));
        end
      end
    end
  end

  // A gap starts from the expected number and moves ahead to a number that arrived good
  always_comb begin
    if (rst_n && FOLLOW_GAPS && gap_raised) begin
      assert (gap_record.code == EVT_GAP);
      assert (gap_from == expected_q[CHANNEL_W'(gap_record.id)]);
      assert ((gap_distance != '0) && !gap_distance[SEQ_W-1]);
      assert ((gap_tag < SEQ_W'(2 ** TAG_W))
              && good_seen_q[CHANNEL_W'(gap_record.id)][TAG_W'(gap_tag)]);
    end
  end

  // Last two gaps raised. An EVT_GAP on the event port must be one of them. A gap raised while an
  // older one still waits in its source register is dropped, and gaps come more than two cycles
  // apart, so two records are enough.
  logic [1:0] raised_valid_q;
  tbt_event_t raised_q[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raised_valid_q <= '0;
    end else if (gap_raised) begin
      raised_valid_q <= {raised_valid_q[0], 1'b1};
      raised_q[0]    <= gap_record;
      raised_q[1]    <= raised_q[0];
    end
  end

  always_comb begin
    if (rst_n && FOLLOW_GAPS && evt_valid && (evt.code == EVT_GAP)) begin
      assert ((raised_valid_q[0] && (evt == raised_q[0]))
              || (raised_valid_q[1] && (evt == raised_q[1])));
    end
  end

  // Events for the cover run. A run that skips the per-step check of its assumptions relies on
  // REACH_STEP to show that they can still be met at its last step.
  logic [4:0] step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) step_q <= 5'd1;
    else if (step_q != '1) step_q <= step_q + 1'b1;
  end

  logic [NUM_CHANNELS_P-1:0] last_valid_q;
  logic [SEQ_W-1:0] last_seq_q[NUM_CHANNELS_P];
  logic [NUM_CHANNELS_P-1:0] gap_seen_q;
  logic [NUM_CHANNELS_P-1:0] written_q;
  logic [NUM_CHANNELS_P-1:0] failed_valid_q;
  logic [TAG_W-1:0] failed_tag_q[NUM_CHANNELS_P];
  logic [NUM_CHANNELS_P-1:0] standby_sent_q;
  logic [NUM_CHANNELS_P-1:0] standby_sent;

  always_comb begin
    standby_sent = '0;
    if (commit[CTX_BUF] && failed_valid_q[channel_now[CTX_BUF]]
        && (tag_now[CTX_BUF] == failed_tag_q[channel_now[CTX_BUF]])) begin
      standby_sent[channel_now[CTX_BUF]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q   <= '0;
      gap_seen_q     <= '0;
      written_q      <= '0;
      failed_valid_q <= '0;
      standby_sent_q <= '0;
      for (int c = 0; c < NUM_CHANNELS_P; c++) begin
        last_seq_q[c]   <= '0;
        failed_tag_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS_P; c++) begin
        if (delivered[c]) begin
          last_valid_q[c] <= 1'b1;
          last_seq_q[c] <= channel_seq[c];
          gap_seen_q[c] <= 1'b0;
          standby_sent_q[c] <= standby_sent[c];
        end
        if (closed[c]) written_q[c] <= 1'b0;
        if (gap_moved[c]) gap_seen_q[c] <= 1'b1;
        if (host_write[c] && (host_value != advanced[c])) written_q[c] <= 1'b1;
      end
      // A live winner whose verdict was bad
      for (int l = 0; l < NUM_LINES_FV; l++) begin
        if (failed_now[l] && verdict[l].valid && !verdict[l].good) begin
          failed_valid_q[channel_now[l]] <= 1'b1;
          failed_tag_q[channel_now[l]]   <= tag_now[l];
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (!HOST_WRITES && !FOLLOW_GAPS) begin
        cover (commit[CTX_BUF]);
        cover (commit[CTX_LIVE_B]);
        cover (expected_q[0] == SEQ_W'(2));
      end
      if (FOLLOW_GAPS && !HOST_WRITES) begin
        cover (delivered[0] && gap_seen_q[0]);
        cover (delivered[0] && standby_sent_q[0]);
      end
      if (REACH_STEP != 0) cover (step_q == 5'(REACH_STEP));
      if (HOST_WRITES) begin
        cover (delivered[0] && last_valid_q[0] && (last_seq_q[0] == '1));
        cover (closed[0] && written_q[0] && (closed_seq[0] == expected_q[0]));
        cover (closed[0] && written_q[0] && (closed_seq[0] != expected_q[0]));
      end
    end
  end

endmodule
