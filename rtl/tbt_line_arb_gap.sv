// Gap and silence windows of the line arbiter.
// A channel's gap window runs while it holds frames and has none in flight. When it expires, or a
// full buffer declares it early in the cycle after its drop, we walk every descriptor for the held frame with the smallest
// distance, and the arbiter moves the expected number there if that frame is held and known good.
module tbt_line_arb_gap
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = tbt_pkg::NUM_CHANNELS,
    parameter int unsigned REPLAY_FRAMES = tbt_pkg::REPLAY_FRAMES,
    localparam int unsigned NUM_LINES = 2,
    localparam int unsigned NUM_DESC = NUM_LINES * REPLAY_FRAMES,
    localparam int unsigned SLOT_W = (REPLAY_FRAMES > 1) ? $clog2(REPLAY_FRAMES) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [    NUM_DESC-1:0] desc_held,
    input logic [    NUM_DESC-1:0] desc_bad,
    input logic [   CHANNEL_W-1:0] desc_channel       [    NUM_DESC],
    input logic [       SEQ_W-1:0] desc_seq           [    NUM_DESC],
    input logic [       SEQ_W-1:0] chan_expected      [NUM_CHANNELS],
    input logic [NUM_CHANNELS-1:0] chan_busy_q,
    input logic [NUM_CHANNELS-1:0] chan_busy_d,
    input logic [   NUM_LINES-1:0] alloc_valid,
    input logic [      SLOT_W-1:0] alloc_slot         [   NUM_LINES],
    input logic [   NUM_LINES-1:0] early_request,
    input logic [NUM_CHANNELS-1:0] early_allowed,
    input logic [NUM_CHANNELS-1:0] host_expected_write,
    input logic                    move_taken,
    input logic [   NUM_LINES-1:0] frame_start,
    input logic [   CHANNEL_W-1:0] start_channel      [   NUM_LINES],
    input logic [            31:0] cfg_gap_window     [NUM_CHANNELS],
    input logic [            31:0] cfg_silence_window [NUM_CHANNELS],

    output logic [NUM_CHANNELS-1:0] gap_status,
    output logic                    move_valid,
    output logic [   CHANNEL_W-1:0] move_channel,
    output logic                    move_line,
    output logic [      SLOT_W-1:0] move_slot,
    output logic [       SEQ_W-1:0] move_from,
    output logic [       SEQ_W-1:0] move_to,
    output logic                    move_early,
    output logic [NUM_CHANNELS-1:0] silence_expired
);

  // Frames name channels below NUM_CHANNELS, so an index reads only the low bits of a channel
  localparam int unsigned CHAN_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CHAN_INDEX_W-1:0] channel_index(input logic [CHANNEL_W-1:0] channel);
    return CHAN_INDEX_W'(channel);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned SCAN_W = $clog2(NUM_DESC);

  logic [31:0] gap_timer_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] gap_expired_q;
  logic [NUM_CHANNELS-1:0] gap_early_q;
  logic [31:0] silence_timer_q[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] silence_fired_q;
  logic [REPLAY_FRAMES-1:0] age_q[NUM_LINES][REPLAY_FRAMES];

  logic scan_active_q;
  logic [CHANNEL_W-1:0] scan_chan_q;
  logic [SCAN_W-1:0] scan_index_q;
  logic scan_found_q;
  logic [SEQ_W-1:0] scan_best_q;
  logic [SCAN_W-1:0] scan_best_index_q;
  logic [SEQ_W-1:0] scan_expected_q;

  // Held frames per channel
  logic [NUM_CHANNELS-1:0] held_any;
  logic [NUM_CHANNELS-1:0] gap_running;
  always_comb begin
    held_any = '0;
    for (int d = 0; d < NUM_DESC; d++) begin
      if (desc_held[d]) held_any[channel_index(desc_channel[d])] = 1'b1;
    end
    gap_running = ~chan_busy_q & held_any & ~gap_expired_q;
  end

  assign gap_status = gap_running | gap_expired_q;

  // Oldest held ahead-frame of each line, for an early declaration
  logic [NUM_LINES-1:0] early_found;
  logic [CHANNEL_W-1:0] early_chan  [NUM_LINES];
  always_comb begin
    logic [REPLAY_FRAMES-1:0] ahead;
    logic [REPLAY_FRAMES-1:0] older;
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        ahead[s] = desc_held[l*REPLAY_FRAMES+s]
            && (desc_seq[l*REPLAY_FRAMES+s] != chan_expected[channel_index(
            desc_channel[l*REPLAY_FRAMES+s])]);
      end
      early_found[l] = 1'b0;
      early_chan[l]  = '0;
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        for (int j = 0; j < REPLAY_FRAMES; j++) older[j] = age_q[l][j][s];
        if (ahead[s] && ((ahead & older) == '0)) begin
          early_found[l] = 1'b1;
          early_chan[l]  = desc_channel[l*REPLAY_FRAMES+s];
        end
      end
    end
  end

  // An early declaration is taken a cycle after its drop, with the conditions judged on the
  // registered state, which keeps the arbiter's next-state logic off the gap flops.
  logic [NUM_LINES-1:0] early_pending_q;
  logic [CHANNEL_W-1:0] early_pending_chan_q[NUM_LINES];
  logic [NUM_CHANNELS-1:0] early_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_pending_q <= '0;
      for (int l = 0; l < NUM_LINES; l++) early_pending_chan_q[l] <= '0;
    end else begin
      for (int l = 0; l < NUM_LINES; l++) begin
        early_pending_q[l] <= early_request[l] && early_found[l] && !gap_expired_q[channel_index(
            early_chan[l]
        )];
        early_pending_chan_q[l] <= early_chan[l];
      end
    end
  end

  always_comb begin
    early_hit = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (early_pending_q[l]) early_hit[channel_index(early_pending_chan_q[l])] = 1'b1;
    end
    early_hit = early_hit & early_allowed;
  end

  // Walk step
  logic scan_last;
  logic [SEQ_W-1:0] scan_distance;
  logic scan_hit;
  logic scan_found;
  logic [SEQ_W-1:0] scan_best;
  logic [SCAN_W-1:0] scan_best_index;
  logic scan_start;
  logic [CHANNEL_W-1:0] scan_start_chan;

  always_comb begin
    scan_last = scan_index_q == SCAN_W'(NUM_DESC - 1);
    scan_distance = desc_seq[scan_index_q] - scan_expected_q;
    scan_hit = scan_active_q && desc_held[scan_index_q] && !desc_bad[scan_index_q]
        && (desc_channel[scan_index_q] == scan_chan_q) && !scan_distance[SEQ_W-1]
        && (!scan_found_q || (scan_distance < (scan_best_q - scan_expected_q)));
    scan_found = scan_found_q || scan_hit;
    scan_best = scan_hit ? desc_seq[scan_index_q] : scan_best_q;
    scan_best_index = scan_hit ? scan_index_q : scan_best_index_q;
    scan_start = 1'b0;
    scan_start_chan = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (gap_expired_q[c]) begin
        scan_start = 1'b1;
        scan_start_chan = CHANNEL_W'(c);
      end
    end
  end

  // The walk's result is offered from registers in the cycle after its last step
  logic move_pending_q;
  logic [CHANNEL_W-1:0] move_channel_q;
  logic [SCAN_W-1:0] move_index_q;
  logic [SEQ_W-1:0] move_from_q;
  logic [SEQ_W-1:0] move_to_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_pending_q <= 1'b0;
      move_channel_q <= '0;
      move_index_q <= '0;
      move_from_q <= '0;
      move_to_q <= '0;
    end else begin
      move_pending_q <= scan_active_q && scan_last && scan_found;
      if (scan_active_q && scan_last) begin
        move_channel_q <= scan_chan_q;
        move_index_q <= scan_best_index;
        move_from_q <= scan_expected_q;
        move_to_q <= scan_best;
      end
    end
  end

  assign move_valid = move_pending_q && gap_expired_q[channel_index(move_channel_q)];
  assign move_channel = move_channel_q;
  assign move_line = move_index_q[SCAN_W-1];
  assign move_slot = SLOT_W'(move_index_q);
  assign move_from = move_from_q;
  assign move_to = move_to_q;
  assign move_early = gap_early_q[channel_index(move_channel_q)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_chan_q <= '0;
      scan_index_q <= '0;
      scan_found_q <= 1'b0;
      scan_best_q <= '0;
      scan_best_index_q <= '0;
      scan_expected_q <= '0;
    end else if (!scan_active_q) begin
      scan_active_q <= scan_start && !move_pending_q;
      scan_chan_q <= scan_start_chan;
      scan_index_q <= '0;
      scan_found_q <= 1'b0;
      scan_expected_q <= chan_expected[channel_index(scan_start_chan)];
    end else begin
      scan_active_q <= !scan_last;
      scan_index_q <= scan_index_q + 1'b1;
      scan_found_q <= scan_found;
      scan_best_q <= scan_best;
      scan_best_index_q <= scan_best_index;
    end
  end

  // Gap windows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_expired_q <= '0;
      gap_early_q   <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) gap_timer_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        gap_timer_q[c] <= gap_running[c] ? gap_timer_q[c] + 1'b1 : '0;
        if (chan_busy_d[c] || host_expected_write[c]) begin
          gap_expired_q[c] <= 1'b0;
        end else if (scan_active_q && scan_last && (scan_chan_q == CHANNEL_W'(c)) && !scan_found)
        begin
          gap_expired_q[c] <= 1'b0;
        end else if (move_pending_q && move_taken && (move_channel_q == CHANNEL_W'(c))) begin
          gap_expired_q[c] <= 1'b0;
        end else if (early_hit[c]) begin
          gap_expired_q[c] <= 1'b1;
          gap_early_q[c]   <= 1'b1;
        end else if (gap_running[c] && (gap_timer_q[c] >= cfg_gap_window[c])) begin
          gap_expired_q[c] <= 1'b1;
          gap_early_q[c]   <= 1'b0;
        end
      end
    end
  end

  // Age order of each line's slots, set when a frame takes its slot
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LINES; l++) begin
      if (alloc_valid[l]) begin
        for (int s = 0; s < REPLAY_FRAMES; s++) age_q[l][s][alloc_slot[l]] <= 1'b1;
        age_q[l][alloc_slot[l]] <= '0;
      end
    end
  end

  // Silence windows
  logic [NUM_CHANNELS-1:0] activity;
  always_comb begin
    activity = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (frame_start[l]) activity[channel_index(start_channel[l])] = 1'b1;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      silence_expired[c] = !activity[c] && (cfg_silence_window[c] != '0) && !silence_fired_q[c]
          && ((silence_timer_q[c] + 1'b1) >= cfg_silence_window[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      silence_fired_q <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) silence_timer_q[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (activity[c]) begin
          silence_timer_q[c] <= '0;
          silence_fired_q[c] <= 1'b0;
        end else if ((cfg_silence_window[c] != '0) && !silence_fired_q[c]) begin
          silence_timer_q[c] <= silence_timer_q[c] + 1'b1;
          if (silence_expired[c]) silence_fired_q[c] <= 1'b1;
        end
      end
    end
  end

endmodule
