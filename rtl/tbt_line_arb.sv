// Line arbiter and sequence tracker.
// Each channel keeps its next expected sequence number and at most one frame in flight. A frame
// whose channel is idle starts in its line's live context at its first word, and the landing of its
// sequence field confirms it or withdraws it. Standby, held and late winners wait in the line's
// replay buffer and leave on the buffer context, one frame at a time, in the room the live
// contexts leave. Every frame shown before its verdict is known holds an epoch id of the pool
// until its verdict has been broadcast.
module tbt_line_arb
  import tbt_pkg::*;
  import tbt_line_arb_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS  = tbt_pkg::NUM_CHANNELS,
    parameter int unsigned REPLAY_BYTES  = tbt_pkg::REPLAY_BYTES,
    parameter int unsigned REPLAY_FRAMES = tbt_pkg::REPLAY_FRAMES
) (
    input logic clk,
    input logic rst_n,

    input  tbt_host_req_t host_req,
    output tbt_host_rsp_t host_rsp,

    output tbt_event_t     evt,
    output logic           evt_valid,
    input  logic           evt_ready,
    output tbt_unit_drop_t evt_drop,

    input tbt_rx_beat_t    mac_arb_beat_a_c2,
    input tbt_rx_beat_t    mac_arb_beat_b_c2,
    input tbt_rx_seq_t     mac_arb_seq_a,
    input tbt_rx_seq_t     mac_arb_seq_b,
    input tbt_rx_verdict_t mac_arb_verdict_a,
    input tbt_rx_verdict_t mac_arb_verdict_b,
    input logic            mac_arb_frame_start_a,
    input logic            mac_arb_frame_start_b,

    input  logic             ext_arb_ready,
    output tbt_mrg_beat_t    arb_ext_beat_c3,
    output tbt_verdict_t     arb_all_verdict,
    output tbt_chan_status_t arb_all_chan_status[NUM_CHANNELS],
    output tbt_arb_stat_t    arb_time_stat
);

  // Frames name channels below NUM_CHANNELS, so an index reads only the low bits of a channel
  localparam int unsigned CHAN_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CHAN_INDEX_W-1:0] channel_index(input logic [CHANNEL_W-1:0] channel);
    return CHAN_INDEX_W'(channel);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned SLOT_W = (REPLAY_FRAMES > 1) ? $clog2(REPLAY_FRAMES) : 1;
  localparam int unsigned NUM_PAGES = REPLAY_BYTES / 256;
  localparam int unsigned PAGE_COUNT_W = $clog2(NUM_PAGES + 1);
  localparam int unsigned NUM_EVT_KINDS = EVT_STALE_SRC + NUM_CHANNELS;
  localparam int unsigned NUM_DESC = NUM_LINES * REPLAY_FRAMES;

  // Inputs by line
  tbt_rx_beat_t beat[NUM_LINES];
  tbt_rx_seq_t seq_in[NUM_LINES];
  tbt_rx_verdict_t verdict_in[NUM_LINES];
  logic [NUM_LINES-1:0] frame_start;

  assign beat[0] = mac_arb_beat_a_c2;
  assign beat[1] = mac_arb_beat_b_c2;
  assign seq_in[0] = mac_arb_seq_a;
  assign seq_in[1] = mac_arb_seq_b;
  assign verdict_in[0] = mac_arb_verdict_a;
  assign verdict_in[1] = mac_arb_verdict_b;
  assign frame_start = {mac_arb_frame_start_b, mac_arb_frame_start_a};

  // State of the sequence tracker
  desc_t desc_q[NUM_LINES][REPLAY_FRAMES];
  logic [NUM_CHANNELS-1:0] chan_stale_q;
  logic [NUM_CHANNELS-1:0] chan_stale_d;
  logic [NUM_LINES-1:0] line_landed;
  logic [NUM_LINES-1:0] bad_landed;
  logic [NUM_LINES-1:0][CHANNEL_W-1:0] bad_channel;
  logic [NUM_LINES-1:0][SEQ_W-1:0] bad_seq;
  tbt_rx_reason_t [NUM_LINES-1:0] bad_reason;

  // Live contexts
  logic [NUM_LINES-1:0] live_start;
  logic [EPOCH_W-1:0] live_start_epoch[NUM_LINES];
  logic [NUM_LINES-1:0] live_release;
  logic [NUM_LINES-1:0] live_blank;
  logic [NUM_LINES-1:0] live_hold_next;
  logic [NUM_LINES-1:0] live_in_frame;
  logic [NUM_LINES-1:0] live_blanked;
  logic [NUM_LINES-1:0] live_has_id;
  logic [EPOCH_W-1:0] live_epoch[NUM_LINES];
  logic [CHANNEL_W-1:0] live_channel[NUM_LINES];
  tbt_mrg_part_t live_part[NUM_LINES];

  // Buffer context
  logic [1:0] buf_space;
  logic buf_offer;
  logic buf_verdict;
  logic buf_verdict_good;
  logic buf_known_good;
  logic [EPOCH_W-1:0] buf_epoch_offer;
  logic buf_rd_start;
  logic buf_rd_abort;
  logic buf_rd_ready;
  logic buf_busy;
  logic [CHANNEL_W-1:0] buf_channel;
  logic buf_line;
  logic [SLOT_W-1:0] buf_slot;
  logic buf_has_id;
  logic [EPOCH_W-1:0] buf_epoch;
  tbt_verdict_t buf_shown;
  logic buf_close;
  logic buf_release;
  logic buf_first_shown;
  logic [EPOCH_W-1:0] buf_first_epoch;
  tbt_mrg_part_t buf_part;

  // Live starts and verdicts of this cycle
  tbt_verdict_t verdict_live;
  logic [NUM_LINES-1:0] start_ready;

  // Replay buffer ports
  logic [NUM_LINES-1:0] wr_start;
  logic [SLOT_W-1:0] wr_slot[NUM_LINES];
  logic [NUM_LINES-1:0] wr_valid;
  logic [NUM_LINES-1:0] page_avail;
  logic [NUM_LINES-1:0] buf_overflow;
  logic [PAGE_COUNT_W-1:0] free_pages[NUM_LINES];
  logic [REPLAY_FRAMES-1:0] free_mask[NUM_LINES];
  logic [NUM_LINES-1:0] rd_start;
  logic [SLOT_W-1:0] rd_slot[NUM_LINES];
  logic [NUM_LINES-1:0] rd_abort;
  logic [NUM_LINES-1:0] rd_ready;
  logic [NUM_LINES-1:0] rd_valid;
  logic [MRG_DATA_W-1:0] rd_data[NUM_LINES];
  logic [MRG_BYTES-1:0] rd_keep[NUM_LINES];
  logic [OFFSET_W-1:0] rd_offset[NUM_LINES];
  logic [NUM_LINES-1:0] rd_sof;
  logic [NUM_LINES-1:0] rd_eof;

  // Host side
  logic [NUM_CHANNELS-1:0] cfg_verify;
  logic [31:0] cfg_gap_window[NUM_CHANNELS];
  logic [31:0] cfg_silence_window[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] host_expected_write;
  logic [SEQ_W-1:0] host_expected_value;
  logic [NUM_CHANNELS-1:0] host_stale_clear;
  logic [SEQ_W-1:0] status_expected[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] status_stale;
  logic [NUM_CHANNELS-1:0] stale_next;
  logic [NUM_CHANNELS-1:0] status_gap;
  logic [NUM_CHANNELS-1:0] status_busy;
  logic [1:0] count_duplicate[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] count_gap;
  logic [NUM_CHANNELS-1:0] count_replay;
  logic [NUM_LINES-1:0] count_bad;
  logic [NUM_LINES-1:0] count_overflow;
  logic [NUM_LINES-1:0] count_line_duplicate;
  logic [NUM_EVT_KINDS-1:0] event_valid;
  logic [NUM_EVT_KINDS-1:0] event_all;

  logic [NUM_LINES-1:0] early_request;

  // Gap windows
  logic [NUM_DESC-1:0] desc_held;
  logic [NUM_DESC-1:0] desc_bad;
  logic [CHANNEL_W-1:0] desc_channel[NUM_DESC];
  logic [SEQ_W-1:0] desc_seq[NUM_DESC];
  logic [SEQ_W-1:0] chan_expected[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] chan_busy_q;
  logic [NUM_CHANNELS-1:0] chan_busy_d;
  logic [NUM_CHANNELS-1:0] chan_buffered_q;
  logic [NUM_CHANNELS-1:0] chan_resort_q;
  logic [NUM_CHANNELS-1:0] chan_line_q;
  logic [SLOT_W-1:0] chan_slot_q[NUM_CHANNELS];
  logic [CHANNEL_W-1:0] start_channel[NUM_LINES];
  logic [NUM_CHANNELS-1:0] gap_status;
  logic move_valid;
  logic [CHANNEL_W-1:0] move_channel;
  logic move_line;
  logic [SLOT_W-1:0] move_slot;
  logic [SEQ_W-1:0] move_from;
  logic [SEQ_W-1:0] move_to;
  logic move_early;
  logic move_taken;
  logic [NUM_CHANNELS-1:0] silence_expired;

  // Channels that a context carries, and ids held, as registered
  logic [NUM_CTX-1:0] ctx_busy;
  logic [NUM_CTX-1:0] ctx_carries;
  logic [CHANNEL_W-1:0] ctx_channel[NUM_CTX];
  logic [NUM_CHANNELS-1:0] chan_occupied;
  tbt_emask_t id_held;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      start_channel[l] = beat[l].channel;
      ctx_busy[l] = live_in_frame[l] || live_has_id[l];
      ctx_carries[l] = (live_in_frame[l] || live_has_id[l]) && !live_blanked[l] && line_landed[l];
      ctx_channel[l] = live_channel[l];
    end
    ctx_busy[CTX_BUF] = buf_busy;
    ctx_carries[CTX_BUF] = buf_busy;
    ctx_channel[CTX_BUF] = buf_channel;

    // A withdrawn or failed frame's blanked tail does not hold its channel, and neither does a
    // live frame whose sequence field has not landed: the other line may start one of the same
    // channel, and the landings keep at most one of them
    chan_occupied = '0;
    for (int x = 0; x < NUM_CTX; x++) begin
      if (ctx_carries[x]) chan_occupied[channel_index(ctx_channel[x])] = 1'b1;
    end
    id_held = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (live_has_id[l]) id_held[live_epoch[l]] = 1'b1;
    end
    if (buf_has_id) id_held[buf_epoch] = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
    end
  end

  // Held-frame table searches
  logic resort_found;
  logic [CHANNEL_W-1:0] resort_chan;
  logic resort_take;
  logic pick_line;
  logic [SLOT_W-1:0] pick_slot;
  logic [REPLAY_FRAMES-1:0] resort_behind[NUM_LINES];
  logic replay_found;
  logic [CHANNEL_W-1:0] replay_chan;
  logic replay_line;
  logic [SLOT_W-1:0] replay_slot;
  logic [NUM_LINES-1:0] dup_held;
  logic [NUM_LINES-1:0] other_held;
  logic [NUM_LINES-1:0] slot_found;
  logic [SLOT_W-1:0] slot_free[NUM_LINES];
  logic [NUM_CHANNELS-1:0] early_allowed;

  tbt_line_arb_table #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .REPLAY_FRAMES(REPLAY_FRAMES),
      .SLOT_W       (SLOT_W)
  ) u_table (
      .desc_q         (desc_q),
      .chan_expected_q(chan_expected),
      .chan_busy_q    (chan_busy_q),
      .chan_buffered_q(chan_buffered_q),
      .chan_resort_q  (chan_resort_q),
      .chan_line_q    (chan_line_q),
      .chan_slot_q    (chan_slot_q),
      .chan_occupied_q(chan_occupied),
      .seq_in         (seq_in),
      .resort_found   (resort_found),
      .resort_chan    (resort_chan),
      .resort_take    (resort_take),
      .pick_line      (pick_line),
      .pick_slot      (pick_slot),
      .resort_behind  (resort_behind),
      .replay_found   (replay_found),
      .replay_chan    (replay_chan),
      .replay_line    (replay_line),
      .replay_slot    (replay_slot),
      .dup_held       (dup_held),
      .other_held     (other_held),
      .slot_found     (slot_found),
      .slot_free      (slot_free),
      .early_allowed  (early_allowed),
      .desc_held      (desc_held),
      .desc_bad       (desc_bad),
      .desc_channel   (desc_channel),
      .desc_seq       (desc_seq)
  );

  tbt_line_arb_route #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .REPLAY_FRAMES(REPLAY_FRAMES),
      .SLOT_W       (SLOT_W),
      .NUM_EVT_KINDS(NUM_EVT_KINDS)
  ) u_route (
      .clk                 (clk),
      .rst_n               (rst_n),
      .beat                (beat),
      .seq_in              (seq_in),
      .verdict_in          (verdict_in),
      .resort_found        (resort_found),
      .resort_chan         (resort_chan),
      .resort_take         (resort_take),
      .pick_line           (pick_line),
      .pick_slot           (pick_slot),
      .resort_behind       (resort_behind),
      .replay_found        (replay_found),
      .replay_line         (replay_line),
      .replay_slot         (replay_slot),
      .dup_held            (dup_held),
      .other_held          (other_held),
      .slot_found          (slot_found),
      .slot_free           (slot_free),
      .page_avail          (page_avail),
      .buf_overflow        (buf_overflow),
      .wr_start            (wr_start),
      .wr_slot             (wr_slot),
      .wr_valid            (wr_valid),
      .free_mask           (free_mask),
      .ctx_busy            (ctx_busy),
      .chan_occupied       (chan_occupied),
      .live_has_id         (live_has_id),
      .live_epoch          (live_epoch),
      .start_ready         (start_ready),
      .live_release        (live_release),
      .live_blank          (live_blank),
      .verdict_live        (verdict_live),
      .buf_offer           (buf_offer),
      .buf_verdict         (buf_verdict),
      .buf_verdict_good    (buf_verdict_good),
      .buf_known_good      (buf_known_good),
      .buf_close           (buf_close),
      .buf_release         (buf_release),
      .buf_rd_start        (buf_rd_start),
      .buf_line            (buf_line),
      .buf_slot            (buf_slot),
      .buf_channel         (buf_channel),
      .move_valid          (move_valid),
      .move_channel        (move_channel),
      .move_line           (move_line),
      .move_slot           (move_slot),
      .move_from           (move_from),
      .move_to             (move_to),
      .move_taken          (move_taken),
      .silence_expired     (silence_expired),
      .host_expected_write (host_expected_write),
      .host_expected_value (host_expected_value),
      .host_stale_clear    (host_stale_clear),
      .desc_q              (desc_q),
      .chan_expected       (chan_expected),
      .chan_busy_q         (chan_busy_q),
      .chan_busy_d         (chan_busy_d),
      .chan_buffered_q     (chan_buffered_q),
      .chan_resort_q       (chan_resort_q),
      .chan_line_q         (chan_line_q),
      .chan_slot_q         (chan_slot_q),
      .chan_stale_q        (chan_stale_q),
      .chan_stale_d        (chan_stale_d),
      .line_landed         (line_landed),
      .bad_landed          (bad_landed),
      .bad_channel         (bad_channel),
      .bad_seq             (bad_seq),
      .bad_reason          (bad_reason),
      .count_duplicate     (count_duplicate),
      .count_gap           (count_gap),
      .count_bad           (count_bad),
      .count_overflow      (count_overflow),
      .count_line_duplicate(count_line_duplicate),
      .event_valid         (event_valid),
      .early_request       (early_request)
  );

  // Ids of this cycle's live starts and of a first replay part, lowest free first and line A
  // before line B before the buffer. An id broadcast now is free again for a part shown in the
  // next cycle.
  always_comb begin
    tbt_emask_t id_free;
    id_free = ~id_held | verdict_live.good | verdict_live.bad | buf_shown.good | buf_shown.bad;
    live_start = start_ready;
    buf_epoch_offer = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      live_start_epoch[l] = '0;
      for (int e = NUM_EPOCHS - 1; e >= 0; e--) begin
        if (id_free[e]) live_start_epoch[l] = EPOCH_W'(e);
      end
      if (live_start[l]) id_free[live_start_epoch[l]] = 1'b0;
    end
    for (int e = NUM_EPOCHS - 1; e >= 0; e--) begin
      if (id_free[e]) buf_epoch_offer = EPOCH_W'(e);
    end
  end

  assign buf_space = 2'd2 - 2'(live_hold_next[0]) - 2'(live_hold_next[1]);

  tbt_line_arb_buffer #(
      .SLOT_W(SLOT_W)
  ) u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .offer        (buf_offer),
      .offer_line   (replay_line),
      .offer_slot   (replay_slot),
      .offer_channel(replay_chan),
      .verdict      (buf_verdict),
      .verdict_good (buf_verdict_good),
      .known_good   (buf_known_good),
      .epoch_offer  (buf_epoch_offer),
      .rd_valid     (rd_valid[buf_line]),
      .rd_data      (rd_data[buf_line]),
      .rd_keep      (rd_keep[buf_line]),
      .rd_offset    (rd_offset[buf_line]),
      .rd_sof       (rd_sof[buf_line]),
      .rd_eof       (rd_eof[buf_line]),
      .rd_start     (buf_rd_start),
      .rd_abort     (buf_rd_abort),
      .rd_ready     (buf_rd_ready),
      .space        (buf_space),
      .ext_arb_ready(ext_arb_ready),
      .part         (buf_part),
      .busy         (buf_busy),
      .channel      (buf_channel),
      .line         (buf_line),
      .slot         (buf_slot),
      .has_id       (buf_has_id),
      .epoch        (buf_epoch),
      .shown        (buf_shown),
      .close        (buf_close),
      .release_slot (buf_release),
      .first_shown  (buf_first_shown),
      .first_epoch  (buf_first_epoch)
  );

  // Replay ports, the replay count and event of the buffer context
  always_comb begin
    count_replay = '0;
    event_all = event_valid;
    if (buf_first_shown) begin
      count_replay[channel_index(buf_channel)] = 1'b1;
      event_all[EVT_REPLAY_SRC] = 1'b1;
    end
    for (int l = 0; l < NUM_LINES; l++) begin
      rd_start[l] = buf_rd_start && (replay_line == 1'(l));
      rd_slot[l]  = buf_rd_start ? replay_slot : buf_slot;
      rd_abort[l] = buf_rd_abort && (buf_line == 1'(l));
      rd_ready[l] = buf_rd_ready && (buf_line == 1'(l));
    end
  end

  // Merged stream
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_live
    tbt_line_arb_live u_live (
        .clk          (clk),
        .rst_n        (rst_n),
        .beat         (beat[l]),
        .start        (live_start[l]),
        .start_epoch  (live_start_epoch[l]),
        .release_id   (live_release[l]),
        .blank        (live_blank[l]),
        .part         (live_part[l]),
        .hold_next    (live_hold_next[l]),
        .in_frame     (live_in_frame[l]),
        .blanked      (live_blanked[l]),
        .has_id       (live_has_id[l]),
        .epoch        (live_epoch[l]),
        .frame_channel(live_channel[l])
    );
  end

  assign arb_ext_beat_c3[CTX_LIVE_A] = live_part[0];
  assign arb_ext_beat_c3[CTX_LIVE_B] = live_part[1];
  assign arb_ext_beat_c3[CTX_BUF] = buf_part;
  assign arb_all_verdict.good = verdict_live.good | buf_shown.good;
  assign arb_all_verdict.bad = verdict_live.bad | buf_shown.bad;

  // A channel waiting for its re-sort shows no gap. Between a close and the re-sort it holds the
  // next frame or a standby now behind, and the lanes would otherwise hold back their decisions.
  logic [NUM_CHANNELS-1:0] gap_shown;
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gap_shown[c] = gap_status[c] && !chan_resort_q[c];
      arb_all_chan_status[c] = '{
          stale: chan_stale_q[c],
          gap: gap_shown[c],
          verify_mode: cfg_verify[c]
      };
      status_expected[c] = chan_expected[c];
      status_stale[c] = chan_stale_q[c];
      stale_next[c] = chan_stale_d[c];
      status_gap[c] = gap_shown[c];
      status_busy[c] = chan_busy_q[c];
    end
  end

  // Replay buffers
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_buf
    tbt_replay_buf #(
        .REPLAY_BYTES (REPLAY_BYTES),
        .REPLAY_FRAMES(REPLAY_FRAMES)
    ) u_buf (
        .clk               (clk),
        .rst_n             (rst_n),
        .arb_buf_wr_start  (wr_start[l]),
        .arb_buf_wr_slot   (wr_slot[l]),
        .arb_buf_wr_valid  (wr_valid[l]),
        .arb_buf_wr_data   (beat[l].data),
        .arb_buf_wr_keep   (beat[l].keep),
        .arb_buf_wr_offset (beat[l].offset),
        .arb_buf_wr_last   (beat[l].eof),
        .buf_arb_page_avail(page_avail[l]),
        .buf_arb_overflow  (buf_overflow[l]),
        .buf_arb_free_pages(free_pages[l]),
        .arb_buf_free      (free_mask[l]),
        .arb_buf_rd_start  (rd_start[l]),
        .arb_buf_rd_slot   (rd_slot[l]),
        .arb_buf_rd_abort  (rd_abort[l]),
        .arb_buf_rd_ready  (rd_ready[l]),
        .buf_arb_rd_valid  (rd_valid[l]),
        .buf_arb_rd_data   (rd_data[l]),
        .buf_arb_rd_keep   (rd_keep[l]),
        .buf_arb_rd_offset (rd_offset[l]),
        .buf_arb_rd_sof    (rd_sof[l]),
        .buf_arb_rd_eof    (rd_eof[l])
    );
  end

  tbt_line_arb_gap #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .REPLAY_FRAMES(REPLAY_FRAMES)
  ) u_gap (
      .clk                (clk),
      .rst_n              (rst_n),
      .desc_held          (desc_held),
      .desc_bad           (desc_bad),
      .desc_channel       (desc_channel),
      .desc_seq           (desc_seq),
      .chan_expected      (chan_expected),
      .chan_busy_q        (chan_busy_q),
      .chan_busy_d        (chan_busy_d),
      .alloc_valid        (wr_start),
      .alloc_slot         (wr_slot),
      .early_request      (early_request),
      .early_allowed      (early_allowed),
      .host_expected_write(host_expected_write),
      .move_taken         (move_taken),
      .frame_start        (frame_start),
      .start_channel      (start_channel),
      .cfg_gap_window     (cfg_gap_window),
      .cfg_silence_window (cfg_silence_window),
      .gap_status         (gap_status),
      .move_valid         (move_valid),
      .move_channel       (move_channel),
      .move_line          (move_line),
      .move_slot          (move_slot),
      .move_from          (move_from),
      .move_to            (move_to),
      .move_early         (move_early),
      .silence_expired    (silence_expired)
  );

  tbt_line_arb_regs #(
      .NUM_CHANNELS (NUM_CHANNELS),
      .NUM_EVT_KINDS(NUM_EVT_KINDS),
      .PAGE_COUNT_W (PAGE_COUNT_W)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_req            (host_req),
      .host_rsp            (host_rsp),
      .evt                 (evt),
      .evt_valid           (evt_valid),
      .evt_ready           (evt_ready),
      .evt_drop            (evt_drop),
      .cfg_verify          (cfg_verify),
      .cfg_gap_window      (cfg_gap_window),
      .cfg_silence_window  (cfg_silence_window),
      .host_expected_write (host_expected_write),
      .host_expected_value (host_expected_value),
      .host_stale_clear    (host_stale_clear),
      .status_expected     (status_expected),
      .status_stale        (status_stale),
      .stale_next          (stale_next),
      .status_gap          (status_gap),
      .status_busy         (status_busy),
      .free_pages_a        (free_pages[0]),
      .free_pages_b        (free_pages[1]),
      .count_duplicate     (count_duplicate),
      .count_gap           (count_gap),
      .count_replay        (count_replay),
      .count_bad           (count_bad),
      .count_overflow      (count_overflow),
      .count_line_duplicate(count_line_duplicate),
      .event_valid         (event_all),
      .bad_landed          (bad_landed),
      .bad_channel         (bad_channel),
      .bad_seq             (bad_seq),
      .bad_reason          (bad_reason),
      .replay_line         (buf_line),
      .replay_chan         (buf_channel),
      .replay_epoch        (buf_first_epoch),
      .replay_seq          (desc_q[buf_line][buf_slot].seq),
      .move_channel        (move_channel),
      .move_from           (move_from),
      .move_to             (move_to),
      .move_early          (move_early),
      .arb_time_stat       (arb_time_stat)
  );

endmodule
