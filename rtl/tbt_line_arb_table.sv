// Searches of the line arbiter's held-frame table.
// Every search here looks at all descriptors of both lines at once and at the channel records,
// as registered at the start of the cycle. The arbiter's next-state logic uses the results in its
// own order.
module tbt_line_arb_table
  import tbt_pkg::*;
  import tbt_line_arb_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS  = tbt_pkg::NUM_CHANNELS,
    parameter int unsigned REPLAY_FRAMES = tbt_pkg::REPLAY_FRAMES,
    parameter int unsigned SLOT_W        = (REPLAY_FRAMES > 1) ? $clog2(REPLAY_FRAMES) : 1,
    parameter int unsigned NUM_DESC      = NUM_LINES * REPLAY_FRAMES
) (
    // Registered descriptors and channels
    input desc_t                          desc_q         [   NUM_LINES][REPLAY_FRAMES],
    input logic        [       SEQ_W-1:0] chan_expected_q[NUM_CHANNELS],
    input logic        [NUM_CHANNELS-1:0] chan_busy_q,
    input logic        [NUM_CHANNELS-1:0] chan_buffered_q,
    input logic        [NUM_CHANNELS-1:0] chan_resort_q,
    input logic        [NUM_CHANNELS-1:0] chan_line_q,
    input logic        [      SLOT_W-1:0] chan_slot_q    [NUM_CHANNELS],
    input logic        [NUM_CHANNELS-1:0] chan_occupied_q,
    input tbt_rx_seq_t                    seq_in         [   NUM_LINES],

    // Re-sort of the lowest channel that asks for one
    output logic                     resort_found,
    output logic [    CHANNEL_W-1:0] resort_chan,
    output logic                     resort_take,
    output logic                     pick_line,
    output logic [       SLOT_W-1:0] pick_slot,
    output logic [REPLAY_FRAMES-1:0] resort_behind[NUM_LINES],

    // Buffered winner that may start its replay
    output logic                 replay_found,
    output logic [CHANNEL_W-1:0] replay_chan,
    output logic                 replay_line,
    output logic [   SLOT_W-1:0] replay_slot,

    // Copies of each line's landing already held, on its own line and on the other
    output logic [NUM_LINES-1:0] dup_held,
    output logic [NUM_LINES-1:0] other_held,

    // Lowest free descriptor of each line
    output logic [NUM_LINES-1:0] slot_found,
    output logic [   SLOT_W-1:0] slot_free [NUM_LINES],

    // Channels where a full buffer may declare a gap early
    output logic [NUM_CHANNELS-1:0] early_allowed,

    // Flat view for the gap windows
    output logic [ NUM_DESC-1:0] desc_held,
    output logic [ NUM_DESC-1:0] desc_bad,
    output logic [CHANNEL_W-1:0] desc_channel[NUM_DESC],
    output logic [    SEQ_W-1:0] desc_seq    [NUM_DESC]
);

  // Frames name channels below NUM_CHANNELS, so an index reads only the low bits of a channel
  localparam int unsigned CHAN_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CHAN_INDEX_W-1:0] channel_index(input logic [CHANNEL_W-1:0] channel);
    return CHAN_INDEX_W'(channel);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Re-sort candidate: copies now behind, and the first-arrived copy of the expected number
  always_comb begin
    logic pick_found;
    logic pick_second;
    logic [SEQ_W-1:0] diff;

    resort_found = 1'b0;
    resort_chan = '0;
    pick_found = 1'b0;
    pick_second = 1'b1;
    pick_line = 1'b0;
    pick_slot = '0;
    diff = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (chan_resort_q[c]) begin
        resort_found = 1'b1;
        resort_chan  = CHANNEL_W'(c);
      end
    end
    for (int l = 0; l < NUM_LINES; l++) begin
      resort_behind[l] = '0;
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        if (resort_found && (desc_q[l][s].state == SLOT_HELD)
            && (desc_q[l][s].channel == resort_chan)) begin
          diff = desc_q[l][s].seq - chan_expected_q[channel_index(resort_chan)];
          if (diff[SEQ_W-1]) begin
            resort_behind[l][s] = 1'b1;
          end else if ((diff == '0) && (!pick_found || (pick_second && !desc_q[l][s].second))) begin
            pick_found  = 1'b1;
            pick_second = desc_q[l][s].second;
            pick_line   = 1'(l);
            pick_slot   = SLOT_W'(s);
          end
        end
      end
    end
    resort_take = resort_found && pick_found && !chan_busy_q[channel_index(resort_chan)];
  end

  // Lowest channel whose frame in flight waits in a buffer and that no context carries
  always_comb begin
    replay_found = 1'b0;
    replay_chan  = '0;
    replay_line  = 1'b0;
    replay_slot  = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (chan_busy_q[c] && chan_buffered_q[c] && !chan_occupied_q[c]
          && (desc_q[chan_line_q[c]][chan_slot_q[c]].state == SLOT_FLIGHT)
          && !desc_q[chan_line_q[c]][chan_slot_q[c]].started) begin
        replay_found = 1'b1;
        replay_chan  = CHANNEL_W'(c);
        replay_line  = chan_line_q[c];
        replay_slot  = chan_slot_q[c];
      end
    end
  end

  // Held copies of each landing and free descriptors
  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      dup_held[l]   = 1'b0;
      other_held[l] = 1'b0;
      slot_found[l] = 1'b0;
      slot_free[l]  = '0;
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        if (((desc_q[l][s].state == SLOT_HELD) || (desc_q[l][s].state == SLOT_FLIGHT))
            && (desc_q[l][s].channel == seq_in[l].channel) && (desc_q[l][s].seq == seq_in[l].seq))
        begin
          dup_held[l] = 1'b1;
        end
        if (((desc_q[1-l][s].state == SLOT_HELD) || (desc_q[1-l][s].state == SLOT_FLIGHT))
            && (desc_q[1-l][s].channel == seq_in[l].channel)
            && (desc_q[1-l][s].seq == seq_in[l].seq)) begin
          other_held[l] = 1'b1;
        end
      end
      for (int s = REPLAY_FRAMES - 1; s >= 0; s--) begin
        if (desc_q[l][s].state == SLOT_FREE) begin
          slot_found[l] = 1'b1;
          slot_free[l]  = SLOT_W'(s);
        end
      end
    end
  end

  // A full buffer declares a gap early only where the window could run after the drop's cycle and
  // a held ahead copy is known good. Otherwise it could pass a frame still arriving on the other
  // line. The gap windows take this a cycle after the drop, so the registered state is the state
  // after the drop's decisions.
  always_comb begin
    logic [NUM_CHANNELS-1:0] expected_held;
    logic [NUM_CHANNELS-1:0] good_ahead;
    logic [SEQ_W-1:0] distance;
    expected_held = '0;
    good_ahead = '0;
    distance = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        if ((desc_q[l][s].state == SLOT_HELD) || (desc_q[l][s].state == SLOT_FLIGHT)) begin
          distance = desc_q[l][s].seq - chan_expected_q[channel_index(desc_q[l][s].channel)];
          if (distance == '0) begin
            expected_held[channel_index(desc_q[l][s].channel)] = 1'b1;
          end else if (!distance[SEQ_W-1] && (desc_q[l][s].state == SLOT_HELD)
                       && desc_q[l][s].known && desc_q[l][s].good) begin
            good_ahead[channel_index(desc_q[l][s].channel)] = 1'b1;
          end
        end
      end
    end
    early_allowed = ~chan_busy_q & ~expected_held & good_ahead;
  end

  // Registered view of the descriptors for the gap windows
  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        desc_held[l*REPLAY_FRAMES+s] = desc_q[l][s].state == SLOT_HELD;
        desc_bad[l*REPLAY_FRAMES+s] = desc_q[l][s].known && !desc_q[l][s].good;
        desc_channel[l*REPLAY_FRAMES+s] = desc_q[l][s].channel;
        desc_seq[l*REPLAY_FRAMES+s] = desc_q[l][s].seq;
      end
    end
  end

endmodule
