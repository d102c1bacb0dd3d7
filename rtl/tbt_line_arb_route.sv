// Sequence tracker of the line arbiter.
// It keeps each line's frame record, the held-frame descriptors of both lines and each channel's
// expected number and frame in flight. When a frame's sequence field lands we decide at once:
// behind is dropped, the expected number goes on as the winner (live if its line's context has
// it, otherwise from the buffer), and standby and ahead copies are held. A live frame that is not
// the winner after all is withdrawn.
module tbt_line_arb_route
  import tbt_pkg::*;
  import tbt_line_arb_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS  = tbt_pkg::NUM_CHANNELS,
    parameter int unsigned REPLAY_FRAMES = tbt_pkg::REPLAY_FRAMES,
    parameter int unsigned SLOT_W        = (REPLAY_FRAMES > 1) ? $clog2(REPLAY_FRAMES) : 1,
    parameter int unsigned NUM_EVT_KINDS = EVT_STALE_SRC + NUM_CHANNELS
) (
    input logic clk,
    input logic rst_n,

    // Receive MACs
    input tbt_rx_beat_t    beat      [NUM_LINES],
    input tbt_rx_seq_t     seq_in    [NUM_LINES],
    input tbt_rx_verdict_t verdict_in[NUM_LINES],

    // Held-frame table
    input logic                     resort_found,
    input logic [    CHANNEL_W-1:0] resort_chan,
    input logic                     resort_take,
    input logic                     pick_line,
    input logic [       SLOT_W-1:0] pick_slot,
    input logic [REPLAY_FRAMES-1:0] resort_behind[NUM_LINES],
    input logic                     replay_found,
    input logic                     replay_line,
    input logic [       SLOT_W-1:0] replay_slot,
    input logic [    NUM_LINES-1:0] dup_held,
    input logic [    NUM_LINES-1:0] other_held,
    input logic [    NUM_LINES-1:0] slot_found,
    input logic [       SLOT_W-1:0] slot_free    [NUM_LINES],

    // Replay buffers
    input  logic [    NUM_LINES-1:0] page_avail,
    input  logic [    NUM_LINES-1:0] buf_overflow,
    output logic [    NUM_LINES-1:0] wr_start,
    output logic [       SLOT_W-1:0] wr_slot     [NUM_LINES],
    output logic [    NUM_LINES-1:0] wr_valid,
    output logic [REPLAY_FRAMES-1:0] free_mask   [NUM_LINES],

    // Live contexts
    input  logic         [     NUM_CTX-1:0] ctx_busy,
    input  logic         [NUM_CHANNELS-1:0] chan_occupied,
    input  logic         [   NUM_LINES-1:0] live_has_id,
    input  logic         [     EPOCH_W-1:0] live_epoch   [NUM_LINES],
    output logic         [   NUM_LINES-1:0] start_ready,
    output logic         [   NUM_LINES-1:0] live_release,
    output logic         [   NUM_LINES-1:0] live_blank,
    output tbt_verdict_t                    verdict_live,

    // Buffer context
    output logic                 buf_offer,
    output logic                 buf_verdict,
    output logic                 buf_verdict_good,
    output logic                 buf_known_good,
    input  logic                 buf_close,
    input  logic                 buf_release,
    input  logic                 buf_rd_start,
    input  logic                 buf_line,
    input  logic [   SLOT_W-1:0] buf_slot,
    input  logic [CHANNEL_W-1:0] buf_channel,

    // Gap windows and host writes
    input  logic                    move_valid,
    input  logic [   CHANNEL_W-1:0] move_channel,
    input  logic                    move_line,
    input  logic [      SLOT_W-1:0] move_slot,
    input  logic [       SEQ_W-1:0] move_from,
    input  logic [       SEQ_W-1:0] move_to,
    output logic                    move_taken,
    input  logic [NUM_CHANNELS-1:0] silence_expired,
    input  logic [NUM_CHANNELS-1:0] host_expected_write,
    input  logic [       SEQ_W-1:0] host_expected_value,
    input  logic [NUM_CHANNELS-1:0] host_stale_clear,

    // State
    output desc_t                    desc_q         [   NUM_LINES][REPLAY_FRAMES],
    output logic  [       SEQ_W-1:0] chan_expected  [NUM_CHANNELS],
    output logic  [NUM_CHANNELS-1:0] chan_busy_q,
    output logic  [NUM_CHANNELS-1:0] chan_busy_d,
    output logic  [NUM_CHANNELS-1:0] chan_buffered_q,
    output logic  [NUM_CHANNELS-1:0] chan_resort_q,
    output logic  [NUM_CHANNELS-1:0] chan_line_q,
    output logic  [      SLOT_W-1:0] chan_slot_q    [NUM_CHANNELS],
    output logic  [NUM_CHANNELS-1:0] chan_stale_q,
    output logic  [NUM_CHANNELS-1:0] chan_stale_d,
    output logic  [   NUM_LINES-1:0] line_landed,

    // Fields of this cycle's EVT_FRAME_BAD of each line
    output logic           [NUM_LINES-1:0]                bad_landed,
    output logic           [NUM_LINES-1:0][CHANNEL_W-1:0] bad_channel,
    output logic           [NUM_LINES-1:0][    SEQ_W-1:0] bad_seq,
    output tbt_rx_reason_t [NUM_LINES-1:0]                bad_reason,

    // Counts and events of this cycle
    output logic [              1:0] count_duplicate     [NUM_CHANNELS],
    output logic [ NUM_CHANNELS-1:0] count_gap,
    output logic [    NUM_LINES-1:0] count_bad,
    output logic [    NUM_LINES-1:0] count_overflow,
    output logic [    NUM_LINES-1:0] count_line_duplicate,
    output logic [NUM_EVT_KINDS-1:0] event_valid,
    output logic [    NUM_LINES-1:0] early_request
);

  // Frames name channels below NUM_CHANNELS, so an index reads only the low bits of a channel
  localparam int unsigned CHAN_INDEX_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [CHAN_INDEX_W-1:0] channel_index(input logic [CHANNEL_W-1:0] channel);
    return CHAN_INDEX_W'(channel);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [CHAN_INDEX_W-1:0] move_index;
  assign move_index = channel_index(move_channel);

  typedef struct packed {
    logic                 active;
    logic                 landed;
    route_e               route;
    logic                 live;
    logic                 has_slot;
    logic [SLOT_W-1:0]    slot;
    logic [CHANNEL_W-1:0] channel;
    logic [SEQ_W-1:0]     seq;
    logic                 eof_seen;
    logic                 verdict_seen;
    logic                 good;
  } line_rec_t;

  typedef struct packed {
    logic [SEQ_W-1:0]  expected;
    logic              busy;
    logic              buffered;
    logic              line;
    logic [SLOT_W-1:0] slot;
    logic [SEQ_W-1:0]  flight_seq;
    logic              resort;
    logic              stale;
  } chan_t;

  line_rec_t line_q[NUM_LINES];
  line_rec_t line_d[NUM_LINES];
  desc_t desc_a[NUM_LINES][REPLAY_FRAMES];
  desc_t desc_d[NUM_LINES][REPLAY_FRAMES];
  chan_t chan_q[NUM_CHANNELS];
  chan_t chan_a[NUM_CHANNELS];
  chan_t chan_d[NUM_CHANNELS];
  logic [REPLAY_FRAMES-1:0] free_a[NUM_LINES];
  logic [NUM_LINES-1:0] withdraw_q;
  logic [NUM_LINES-1:0] withdraw_d;
  tbt_rx_verdict_t early_q[NUM_LINES];
  tbt_rx_verdict_t early_d[NUM_LINES];

  // Next state before the buffer context's requests. The steps below see each other's results in
  // this order.
  always_comb begin
    logic first_flight;
    logic first_store;
    logic [CHANNEL_W-1:0] first_channel;
    logic [SEQ_W-1:0] first_seq;
    logic [SEQ_W-1:0] diff;
    logic verdict_now;
    logic verdict_good;
    logic apply;
    logic apply_good;
    logic [SLOT_W-1:0] apply_slot;
    slot_state_e entry_state;
    logic entry_started;
    logic [CHANNEL_W-1:0] channel;
    logic [SEQ_W-1:0] seq_value;
    logic other_copy;
    logic busy;
    route_e route;
    logic make_flight;
    logic [NUM_LINES-1:0] start_offer;
    logic [NUM_LINES-1:0] landed_now;
    tbt_rx_verdict_t early;

    first_flight = 1'b0;
    first_store = 1'b0;
    first_channel = '0;
    first_seq = '0;
    diff = '0;
    entry_state = SLOT_FREE;
    entry_started = 1'b0;
    seq_value = '0;
    other_copy = 1'b0;
    busy = 1'b0;
    route = ROUTE_WAIT;
    make_flight = 1'b0;
    start_offer = '0;
    landed_now = '0;

    line_d = line_q;
    desc_a = desc_q;
    chan_a = chan_q;
    withdraw_d = '0;
    early_d = early_q;
    early = '0;

    start_ready = '0;
    live_release = withdraw_q;
    live_blank = '0;
    buf_verdict = 1'b0;
    buf_verdict_good = 1'b0;
    buf_offer = 1'b0;

    wr_start = '0;
    wr_valid = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      wr_slot[l] = line_q[l].slot;
      free_a[l]  = '0;
    end
    verdict_live = '0;
    count_bad = '0;
    count_overflow = '0;
    count_gap = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) count_duplicate[c] = '0;
    count_line_duplicate = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      bad_landed[l]  = line_q[l].landed;
      bad_channel[l] = line_q[l].channel;
      bad_seq[l]     = line_q[l].seq;
      bad_reason[l]  = verdict_in[l].valid ? verdict_in[l].reason : '0;
    end
    event_valid = '0;
    early_request = '0;
    move_taken = 1'b0;

    // Withdrawn live frames give their ids back
    for (int l = 0; l < NUM_LINES; l++) begin
      if (withdraw_q[l]) verdict_live.bad[live_epoch[l]] = 1'b1;
    end

    // The re-sort candidate comes from the table; its request is taken now
    if (resort_found) chan_a[channel_index(resort_chan)].resort = 1'b0;

    // Verdicts, and descriptors lost to a full buffer, which count as bad
    for (int l = 0; l < NUM_LINES; l++) begin
      verdict_now = (verdict_in[l].valid
                     || (beat[l].valid && beat[l].sof && line_d[l].active))
                    && line_d[l].active && !line_d[l].verdict_seen;
      verdict_good = verdict_in[l].valid && verdict_in[l].good;
      apply = 1'b0;
      apply_good = verdict_good;
      apply_slot = line_d[l].slot;

      // A verdict that finds no record waiting for it belongs to the line's next frame. A cut
      // frame's verdict can come with its sof beat or one cycle before it, so we keep it for the
      // frame start below.
      if (verdict_in[l].valid && !(line_d[l].active && !line_d[l].verdict_seen)
          && !early_q[l].valid) begin
        early_d[l] = verdict_in[l];
      end

      if (verdict_now) begin
        line_d[l].verdict_seen = 1'b1;
        line_d[l].good = verdict_good;
        if (!verdict_good) begin
          count_bad[l] = 1'b1;
          event_valid[EVT_BAD_A+l] = 1'b1;
        end
        // A live frame that has not landed yet is withdrawn whatever its verdict
        if (line_d[l].live && live_has_id[l] && !withdraw_q[l]) begin
          live_release[l] = 1'b1;
          if (line_d[l].landed && verdict_good) begin
            verdict_live.good[live_epoch[l]] = 1'b1;
          end else begin
            verdict_live.bad[live_epoch[l]] = 1'b1;
            live_blank[l] = 1'b1;
          end
          line_d[l].live = 1'b0;
        end
        if (line_d[l].landed && (line_d[l].route == ROUTE_LIVE)) begin
          channel = line_d[l].channel;
          if (chan_q[channel_index(
                  channel
              )].busy && !chan_q[channel_index(
                  channel
              )].buffered && (chan_q[channel_index(
                  channel
              )].line == 1'(l))) begin
            chan_a[channel_index(channel)].busy   = 1'b0;
            chan_a[channel_index(channel)].resort = 1'b1;
            if (verdict_good && (chan_q[channel_index(
                    channel
                )].expected == chan_q[channel_index(
                    channel
                )].flight_seq)) begin
              chan_a[channel_index(channel)].expected = chan_q[channel_index(channel)].expected +
                  1'b1;
            end
          end
        end else if (line_d[l].has_slot) begin
          apply = 1'b1;
        end
      end
      if (buf_overflow[l] && line_d[l].has_slot) begin
        apply = 1'b1;
        apply_good = 1'b0;
        count_overflow[l] = 1'b1;
        early_request[l] = 1'b1;
        line_d[l].has_slot = 1'b0;
      end

      if (apply && (desc_q[l][apply_slot].state != SLOT_FREE)
          && (!desc_q[l][apply_slot].known || !apply_good)) begin
        entry_state = desc_q[l][apply_slot].state;
        entry_started = desc_q[l][apply_slot].started;
        channel = desc_q[l][apply_slot].channel;
        desc_a[l][apply_slot].known = 1'b1;
        desc_a[l][apply_slot].good = apply_good;
        if ((entry_state == SLOT_HELD) && !apply_good) begin
          desc_a[l][apply_slot].state = SLOT_FREE;
          free_a[l][apply_slot] = 1'b1;
        end else if (entry_state == SLOT_PROV && !apply_good && !line_d[l].has_slot) begin
          desc_a[l][apply_slot].state = SLOT_FREE;
          free_a[l][apply_slot] = 1'b1;
        end else if (entry_state == SLOT_FLIGHT) begin
          if (entry_started) begin
            buf_verdict = 1'b1;
            buf_verdict_good = apply_good;
          end else if (!entry_started && !apply_good) begin
            desc_a[l][apply_slot].state = SLOT_FREE;
            free_a[l][apply_slot] = 1'b1;
          end
          if (!apply_good && chan_q[channel_index(
                  channel
              )].busy && chan_q[channel_index(
                  channel
              )].buffered && (chan_q[channel_index(
                  channel
              )].line == 1'(l)) && (chan_q[channel_index(
                  channel
              )].slot == apply_slot)) begin
            chan_a[channel_index(channel)].busy   = 1'b0;
            chan_a[channel_index(channel)].resort = 1'b1;
          end
        end
      end
    end

    // Frame starts: close a record that never got its verdict, open the new one with a spare slot.
    // A frame of an idle channel is offered its live context at once.
    for (int l = 0; l < NUM_LINES; l++) begin
      if (line_d[l].active && line_d[l].verdict_seen
          && (line_d[l].eof_seen || (beat[l].valid && beat[l].sof))) begin
        if (line_d[l].has_slot && (desc_a[l][line_d[l].slot].state == SLOT_PROV)) begin
          desc_a[l][line_d[l].slot].state = SLOT_FREE;
          free_a[l][line_d[l].slot] = 1'b1;
        end
        line_d[l].active = 1'b0;
      end
      if (beat[l].valid && beat[l].sof) begin
        early = early_d[l];
        early_d[l] = '0;
        line_d[l] = '{
            active: 1'b1,
            landed: 1'b0,
            route: ROUTE_WAIT,
            live: 1'b0,
            has_slot: slot_found[l] && page_avail[l],
            slot: slot_free[l],
            channel: beat[l].channel,
            seq: '0,
            eof_seen: 1'b0,
            verdict_seen: early.valid,
            good: early.good
        };

        // A frame judged already never starts live
        start_offer[l] = !chan_occupied[channel_index(beat[l].channel)] &&
            !chan_q[channel_index(beat[l].channel)].busy &&
            !chan_q[channel_index(beat[l].channel)].resort && !ctx_busy[l] && !early.valid;
        if (early.valid && !early.good) begin
          count_bad[l] = 1'b1;
          event_valid[EVT_BAD_A+l] = 1'b1;
          bad_landed[l] = 1'b0;
          bad_channel[l] = beat[l].channel;
          bad_seq[l] = '0;
          bad_reason[l] = early.reason;
        end
        if (slot_found[l] && page_avail[l]) begin
          desc_a[l][slot_free[l]] = '{
              state: SLOT_PROV,
              channel: beat[l].channel,
              seq: '0,
              known: early.valid,
              good: early.good,
              second: 1'b0,
              started: 1'b0
          };
          wr_start[l] = 1'b1;
          wr_slot[l] = slot_free[l];
        end
      end
    end

    // Sequence field landings, line A first so that A wins a tie
    for (int l = 0; l < NUM_LINES; l++) begin
      if (seq_in[l].valid && line_d[l].active && !line_d[l].landed) begin
        channel = seq_in[l].channel;
        seq_value = seq_in[l].seq;
        landed_now[l] = 1'b1;
        line_d[l].landed = 1'b1;
        line_d[l].channel = channel;
        line_d[l].seq = seq_value;
        diff = seq_value - chan_q[channel_index(channel)].expected;
        other_copy = ((l == 1) && first_store && (first_channel == channel)
                      && (first_seq == seq_value)) || other_held[l];
        // A pending re-sort may take the flight this cycle, and so may line A. A context still
        // carrying the channel holds the winner back, unless it is this frame's own.
        busy = chan_q[channel_index(channel)].busy || chan_q[channel_index(channel)].resort ||
            ((l == 1) && first_flight && (first_channel == channel)) ||
            (chan_occupied[channel_index(channel)] && !line_d[l].live);
        make_flight = 1'b0;
        if (line_d[l].verdict_seen && !line_d[l].good) begin
          route = ROUTE_DROP;
        end else if (diff[SEQ_W-1]) begin
          route = ROUTE_DROP;
          count_duplicate[channel_index(channel)] = count_duplicate[channel_index(channel)] + 2'd1;
          count_line_duplicate[l] = 1'b1;
        end else if ((diff == '0) && !busy) begin
          make_flight = 1'b1;
          if ((line_d[l].live || start_offer[l]) && !line_d[l].verdict_seen) begin
            route = ROUTE_LIVE;
          end else if (line_d[l].has_slot) begin
            route = ROUTE_STORE;
          end else begin
            route = ROUTE_DROP;
            make_flight = 1'b0;
            count_overflow[l] = 1'b1;
            early_request[l] = 1'b1;
          end
        end else if (dup_held[l]) begin
          route = ROUTE_DROP;
          count_duplicate[channel_index(channel)] = count_duplicate[channel_index(channel)] + 2'd1;
          count_line_duplicate[l] = 1'b1;
        end else if (line_d[l].has_slot) begin
          route = ROUTE_STORE;
        end else begin
          route = ROUTE_DROP;
          count_overflow[l] = 1'b1;
          early_request[l] = 1'b1;
        end
        line_d[l].route = route;
        if ((diff == '0) && (route == ROUTE_STORE) && !make_flight)
          chan_a[channel_index(channel)].resort = 1'b1;

        // Not the winner after all: the frame leaves its live context
        if (route != ROUTE_LIVE) begin
          start_offer[l] = 1'b0;
          if (line_d[l].live) begin
            line_d[l].live = 1'b0;
            withdraw_d[l]  = 1'b1;
            live_blank[l]  = 1'b1;
          end
        end

        if ((route != ROUTE_STORE) && line_d[l].has_slot) begin
          desc_a[l][line_d[l].slot].state = SLOT_FREE;
          free_a[l][line_d[l].slot] = 1'b1;
          line_d[l].has_slot = 1'b0;
        end
        if (route == ROUTE_STORE) begin
          desc_a[l][line_d[l].slot].state = make_flight ? SLOT_FLIGHT : SLOT_HELD;
          desc_a[l][line_d[l].slot].channel = channel;
          desc_a[l][line_d[l].slot].seq = seq_value;
          desc_a[l][line_d[l].slot].second = other_copy;
        end
        if (make_flight) begin
          chan_a[channel_index(channel)].busy = 1'b1;
          chan_a[channel_index(channel)].buffered = (route == ROUTE_STORE);
          chan_a[channel_index(channel)].line = 1'(l);
          chan_a[channel_index(channel)].slot = line_d[l].slot;
          chan_a[channel_index(channel)].flight_seq = seq_value;
        end
        if (l == 0) begin
          first_flight  = make_flight;
          first_store   = route == ROUTE_STORE;
          first_channel = channel;
          first_seq     = seq_value;
        end
      end
    end

    // Live starts. A landing of this cycle on the other line may have taken the channel's flight.
    // Both lines may start a tentative frame of one channel in the same cycle, as in any other
    // cycle, and their landings keep at most one.
    for (int l = 0; l < NUM_LINES; l++) begin
      channel = beat[l].channel;
      if (start_offer[l] && !landed_now[l] && (chan_a[channel_index(
              channel
          )].busy || chan_a[channel_index(
              channel
          )].resort)) begin
        start_offer[l] = 1'b0;
      end
      start_ready[l] = start_offer[l];
      if (start_offer[l]) line_d[l].live = 1'b1;
    end

    // Re-sort apply, unless this cycle changed the channel or freed the pick
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        if (resort_behind[l][s] && (desc_a[l][s].state == SLOT_HELD)) begin
          desc_a[l][s].state = SLOT_FREE;
          free_a[l][s] = 1'b1;
        end
      end
    end
    // No step before this one can take the flight or move the number of a channel waiting for its
    // re-sort, so only the pick's own verdict can stop it
    if (resort_take) begin
      if (desc_a[pick_line][pick_slot].state == SLOT_HELD) begin
        desc_a[pick_line][pick_slot].state = SLOT_FLIGHT;
        chan_a[channel_index(resort_chan)].busy = 1'b1;
        chan_a[channel_index(resort_chan)].buffered = 1'b1;
        chan_a[channel_index(resort_chan)].line = pick_line;
        chan_a[channel_index(resort_chan)].slot = pick_slot;
        chan_a[channel_index(resort_chan)].flight_seq = chan_q[channel_index(resort_chan)].expected;
      end else begin
        chan_a[channel_index(resort_chan)].resort = 1'b1;
      end
    end

    // Words of open frames go to the buffer until the frame goes live or is dropped
    for (int l = 0; l < NUM_LINES; l++) begin
      if (beat[l].valid && line_d[l].active && !line_d[l].eof_seen) begin
        // The route and slot as they stood before this cycle's landing, to keep the buffer off
        // this cycle's decisions; a word written for a frame dropped now is freed with its slot
        if (beat[l].sof) begin
          wr_valid[l] = wr_start[l];
        end else if (line_q[l].has_slot && (desc_q[l][line_q[l].slot].state != SLOT_FREE)
                     && ((line_q[l].route == ROUTE_WAIT) || (line_q[l].route == ROUTE_STORE))) begin
          wr_valid[l] = 1'b1;
        end
        if (beat[l].eof) line_d[l].eof_seen = 1'b1;
      end
      if (line_d[l].active && line_d[l].eof_seen && line_d[l].verdict_seen) begin
        if (line_d[l].has_slot && (desc_a[l][line_d[l].slot].state == SLOT_PROV)) begin
          desc_a[l][line_d[l].slot].state = SLOT_FREE;
          free_a[l][line_d[l].slot] = 1'b1;
        end
        line_d[l].active = 1'b0;
      end
    end

    // Offer a buffered winner when nothing carries its channel. It waits a cycle when a landing, or
    // a verdict or a frame start on its own line, could change what it relies on, so that no
    // decision of this cycle feeds the start.
    buf_offer = replay_found && !seq_in[0].valid && !seq_in[1].valid
        && !verdict_in[replay_line].valid && !buf_overflow[replay_line]
        && !(beat[replay_line].valid && beat[replay_line].sof);

    // A resolved gap moves the expected number to a held frame known good. It stands back for a
    // cycle in which a landing on its channel, or a verdict or frame start on the frame's line,
    // could change what it relies on, and the walk then offers it again.
    if (move_valid && !chan_q[move_index].busy && !chan_q[move_index].resort
        && (chan_q[move_index].expected == move_from)
        && (desc_q[move_line][move_slot].state == SLOT_HELD)
        && (desc_q[move_line][move_slot].seq == move_to)
        && desc_q[move_line][move_slot].known && desc_q[move_line][move_slot].good
        && !(seq_in[0].valid && (seq_in[0].channel == move_channel))
        && !(seq_in[1].valid && (seq_in[1].channel == move_channel))
        && !verdict_in[move_line].valid && !buf_overflow[move_line]
        && !(beat[move_line].valid && beat[move_line].sof)) begin
      move_taken = 1'b1;
      event_valid[EVT_GAP_SRC] = 1'b1;
      count_gap[move_index] = 1'b1;
      chan_a[move_index].expected = move_to;
      chan_a[move_index].stale = 1'b1;
      chan_a[move_index].resort = 1'b1;
    end

    // Silence windows
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (silence_expired[c]) begin
        chan_a[c].stale = 1'b1;
        event_valid[EVT_STALE_SRC+c] = 1'b1;
      end
    end
  end

  // Requests of the buffer context, then the host writes, which go last and win over the datapath
  always_comb begin
    desc_d = desc_a;
    chan_d = chan_a;
    free_mask = free_a;

    // A replay that closes good advances its channel and frees its descriptor
    if (buf_close) begin
      if (chan_q[channel_index(
              buf_channel
          )].busy && chan_q[channel_index(
              buf_channel
          )].buffered && (chan_q[channel_index(
              buf_channel
          )].line == buf_line) && (chan_q[channel_index(
              buf_channel
          )].slot == buf_slot)) begin
        chan_d[channel_index(buf_channel)].busy   = 1'b0;
        chan_d[channel_index(buf_channel)].resort = 1'b1;
        if (chan_q[channel_index(
                buf_channel
            )].expected == chan_q[channel_index(
                buf_channel
            )].flight_seq) begin
          chan_d[channel_index(buf_channel)].expected =
              chan_q[channel_index(buf_channel)].expected + 1'b1;
        end
      end
    end
    if (buf_close || buf_release) begin
      desc_d[buf_line][buf_slot].state = SLOT_FREE;
      free_mask[buf_line][buf_slot] = 1'b1;
    end
    if (buf_rd_start) desc_d[replay_line][replay_slot].started = 1'b1;

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (host_expected_write[c]) begin
        chan_d[c].expected = host_expected_value;
        chan_d[c].resort   = 1'b1;
      end
      if (host_stale_clear[c]) chan_d[c].stale = 1'b0;
    end
  end

  // Registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int l = 0; l < NUM_LINES; l++) begin
        line_q[l] <= '0;
        for (int s = 0; s < REPLAY_FRAMES; s++) begin
          desc_q[l][s] <= '0;
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) chan_q[c] <= '0;
      withdraw_q <= '0;
      for (int l = 0; l < NUM_LINES; l++) early_q[l] <= '0;
    end else begin
      line_q <= line_d;
      desc_q <= desc_d;
      chan_q <= chan_d;
      withdraw_q <= withdraw_d;
      early_q <= early_d;
    end
  end

  // State as the rest of the arbiter sees it
  assign buf_known_good = desc_a[buf_line][buf_slot].known && desc_a[buf_line][buf_slot].good;
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_expected[c] = chan_q[c].expected;
      chan_busy_q[c] = chan_q[c].busy;
      chan_busy_d[c] = chan_d[c].busy;
      chan_buffered_q[c] = chan_q[c].buffered;
      chan_resort_q[c] = chan_q[c].resort;
      chan_line_q[c] = chan_q[c].line;
      chan_slot_q[c] = chan_q[c].slot;
      chan_stale_q[c] = chan_q[c].stale;
      chan_stale_d[c] = chan_d[c].stale;
    end
    for (int l = 0; l < NUM_LINES; l++) begin
      line_landed[l] = line_q[l].landed;
    end
  end

endmodule
