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

    output tbt_event_t evt,
    output logic       evt_valid,
    input  logic       evt_ready,
    output logic       evt_drop,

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

  localparam int unsigned SLOT_W = (REPLAY_FRAMES > 1) ? $clog2(REPLAY_FRAMES) : 1;
  localparam int unsigned NUM_PAGES = REPLAY_BYTES / 256;
  localparam int unsigned PAGE_COUNT_W = $clog2(NUM_PAGES + 1);
  localparam int unsigned NUM_EVT_KINDS = EVT_STALE_SRC + NUM_CHANNELS;
  localparam int unsigned NUM_DESC = NUM_LINES * REPLAY_FRAMES;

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

  // State
  line_rec_t line_q[NUM_LINES];
  line_rec_t line_d[NUM_LINES];
  desc_t desc_q[NUM_LINES][REPLAY_FRAMES];
  desc_t desc_d[NUM_LINES][REPLAY_FRAMES];
  chan_t chan_q[NUM_CHANNELS];
  chan_t chan_d[NUM_CHANNELS];
  logic [NUM_LINES-1:0] withdraw_q;
  logic [NUM_LINES-1:0] withdraw_d;

  // Buffer context: the frame it replays, its id and how far it got
  logic rep_active_q;
  logic rep_active_d;
  logic rep_line_q;
  logic rep_line_d;
  logic [SLOT_W-1:0] rep_slot_q;
  logic [SLOT_W-1:0] rep_slot_d;
  logic [CHANNEL_W-1:0] rep_chan_q;
  logic [CHANNEL_W-1:0] rep_chan_d;
  logic rep_shown_q;
  logic rep_shown_a;
  logic rep_shown_d;
  logic rep_done_q;
  logic rep_done_d;
  logic rep_open_q;
  logic rep_open_a;
  logic rep_open_d;
  logic [EPOCH_W-1:0] rep_epoch_q;
  logic [EPOCH_W-1:0] rep_epoch_a;
  logic [EPOCH_W-1:0] rep_epoch_d;
  logic rep_abort_q;
  logic rep_abort_d;
  logic close_q;
  logic close_d;

  // Live contexts
  logic [NUM_LINES-1:0] live_start;
  logic [EPOCH_W-1:0] live_start_epoch[NUM_LINES];
  logic [NUM_LINES-1:0] live_release;
  logic [NUM_LINES-1:0] live_blank;
  logic [NUM_LINES-1:0] live_hold_next;
  logic [NUM_LINES-1:0] live_in_frame;
  logic [NUM_LINES-1:0] live_has_id;
  logic [EPOCH_W-1:0] live_epoch[NUM_LINES];
  logic [CHANNEL_W-1:0] live_channel[NUM_LINES];
  tbt_mrg_part_t live_part[NUM_LINES];

  // Buffer context stage
  logic [1:0] buf_space;
  logic buf_flush;
  logic buf_closing;
  logic buf_rd_valid;
  logic buf_rd_ready;
  logic buf_pending;
  logic buf_first_load;
  logic buf_load_ok;
  logic buf_open_offer;
  logic [EPOCH_W-1:0] buf_epoch_offer;
  logic [EPOCH_W-1:0] buf_part_epoch;
  logic buf_part_open;
  logic [NUM_EVT_KINDS-1:0] event_replay;
  logic buf_last_taken;
  tbt_mrg_part_t buf_part;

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
  logic [EPOCH_W-1:0] replay_epoch;

  tbt_verdict_t verdict_out;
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
  logic [CHANNEL_W-1:0] ctx_channel[NUM_CTX];
  logic [NUM_CHANNELS-1:0] chan_occupied;
  tbt_emask_t id_held;

  always_comb begin
    for (int l = 0; l < NUM_LINES; l++) begin
      start_channel[l] = beat[l].channel;
      ctx_busy[l] = live_in_frame[l] || live_has_id[l];
      ctx_channel[l] = live_channel[l];
    end
    // A closing part still waiting for the extractor keeps its channel
    ctx_busy[CTX_BUF] = rep_active_q || buf_part.valid;
    ctx_channel[CTX_BUF] = rep_active_q ? rep_chan_q : buf_part.channel;
    chan_occupied = '0;
    for (int x = 0; x < NUM_CTX; x++) begin
      if (ctx_busy[x]) chan_occupied[ctx_channel[x]] = 1'b1;
    end
    id_held = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      if (live_has_id[l]) id_held[live_epoch[l]] = 1'b1;
    end
    if (rep_open_q) id_held[rep_epoch_q] = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_expected[c] = chan_q[c].expected;
      chan_busy_q[c] = chan_q[c].busy;
      chan_busy_d[c] = chan_d[c].busy;
      chan_buffered_q[c] = chan_q[c].buffered;
      chan_resort_q[c] = chan_q[c].resort;
      chan_line_q[c] = chan_q[c].line;
      chan_slot_q[c] = chan_q[c].slot;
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

  // Next state of the whole arbiter. The steps below see each other's results in this order.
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
    logic live_now;
    route_e route;
    logic make_flight;
    logic [NUM_LINES-1:0] start_offer;
    logic [NUM_LINES-1:0] landed_now;
    tbt_emask_t id_free;
    logic close_now;

    first_flight = 1'b0;
    first_store = 1'b0;
    first_channel = '0;
    first_seq = '0;
    diff = '0;
    verdict_now = 1'b0;
    verdict_good = 1'b0;
    apply = 1'b0;
    apply_good = 1'b0;
    apply_slot = '0;
    entry_state = SLOT_FREE;
    entry_started = 1'b0;
    channel = '0;
    seq_value = '0;
    other_copy = 1'b0;
    busy = 1'b0;
    live_now = 1'b0;
    route = ROUTE_WAIT;
    make_flight = 1'b0;
    start_offer = '0;
    landed_now = '0;
    id_free = '0;
    close_now = close_q;

    line_d = line_q;
    desc_d = desc_q;
    chan_d = chan_q;
    withdraw_d = '0;
    rep_active_d = rep_active_q;
    rep_line_d = rep_line_q;
    rep_slot_d = rep_slot_q;
    rep_chan_d = rep_chan_q;
    rep_shown_a = rep_shown_q;
    rep_done_d = rep_done_q;
    rep_open_a = rep_open_q;
    rep_epoch_a = rep_epoch_q;
    rep_abort_d = rep_abort_q;
    close_d = 1'b0;

    live_start = '0;
    live_release = withdraw_q;
    live_blank = '0;
    for (int l = 0; l < NUM_LINES; l++) live_start_epoch[l] = '0;
    buf_flush = 1'b0;
    buf_closing = 1'b0;
    buf_rd_valid = 1'b0;
    buf_load_ok = 1'b0;
    buf_open_offer = 1'b0;
    buf_epoch_offer = '0;

    wr_start = '0;
    wr_valid = '0;
    rd_start = '0;
    rd_abort = '0;
    rd_ready = '0;
    for (int l = 0; l < NUM_LINES; l++) begin
      wr_slot[l]   = line_q[l].slot;
      rd_slot[l]   = rep_slot_q;
      free_mask[l] = '0;
    end
    verdict_out = '0;
    count_bad = '0;
    count_overflow = '0;
    count_gap = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) count_duplicate[c] = '0;
    count_line_duplicate = '0;
    event_valid = '0;
    early_request = '0;
    move_taken = 1'b0;

    // Withdrawn live frames give their ids back
    for (int l = 0; l < NUM_LINES; l++) begin
      if (withdraw_q[l]) verdict_out.bad[live_epoch[l]] = 1'b1;
    end

    // The re-sort candidate comes from the table; its request is taken now
    if (resort_found) chan_d[resort_chan].resort = 1'b0;

    // Verdicts, and descriptors lost to a full buffer, which count as bad
    for (int l = 0; l < NUM_LINES; l++) begin
      verdict_now = (verdict_in[l].valid
                     || (beat[l].valid && beat[l].sof && line_d[l].active))
                    && line_d[l].active && !line_d[l].verdict_seen;
      verdict_good = verdict_in[l].valid && verdict_in[l].good;
      apply = 1'b0;
      apply_good = verdict_good;
      apply_slot = line_d[l].slot;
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
            verdict_out.good[live_epoch[l]] = 1'b1;
          end else begin
            verdict_out.bad[live_epoch[l]] = 1'b1;
            live_blank[l] = 1'b1;
          end
          line_d[l].live = 1'b0;
        end
        if (line_d[l].landed && (line_d[l].route == ROUTE_LIVE)) begin
          channel = line_d[l].channel;
          if (chan_q[channel].busy && !chan_q[channel].buffered
              && (chan_q[channel].line == 1'(l))) begin
            chan_d[channel].busy   = 1'b0;
            chan_d[channel].resort = 1'b1;
            if (verdict_good && (chan_q[channel].expected == chan_q[channel].flight_seq)) begin
              chan_d[channel].expected = chan_q[channel].expected + 1'b1;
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
        desc_d[l][apply_slot].known = 1'b1;
        desc_d[l][apply_slot].good = apply_good;
        if ((entry_state == SLOT_HELD) && !apply_good) begin
          desc_d[l][apply_slot].state = SLOT_FREE;
          free_mask[l][apply_slot] = 1'b1;
        end else if (entry_state == SLOT_PROV && !apply_good && !line_d[l].has_slot) begin
          desc_d[l][apply_slot].state = SLOT_FREE;
          free_mask[l][apply_slot] = 1'b1;
        end else if (entry_state == SLOT_FLIGHT) begin
          if (entry_started && apply_good && rep_done_q) begin
            // Replay already taken whole; its id waits for this verdict
            close_now = 1'b1;
          end else if (entry_started && !apply_good && !rep_shown_q) begin
            // Nothing of the frame was shown, so it leaves no trace on the stream
            rd_abort[l] = 1'b1;
            buf_flush = 1'b1;
            rep_active_d = 1'b0;
            desc_d[l][apply_slot].state = SLOT_FREE;
            free_mask[l][apply_slot] = 1'b1;
          end else if (entry_started && !apply_good) begin
            rep_abort_d = 1'b1;
          end else if (!entry_started && !apply_good) begin
            desc_d[l][apply_slot].state = SLOT_FREE;
            free_mask[l][apply_slot] = 1'b1;
          end
          if (!apply_good && chan_q[channel].busy && chan_q[channel].buffered
              && (chan_q[channel].line == 1'(l)) && (chan_q[channel].slot == apply_slot)) begin
            chan_d[channel].busy   = 1'b0;
            chan_d[channel].resort = 1'b1;
          end
        end
      end
    end

    // A replay whose last part has been taken and whose verdict is good closes, and gives back its
    // id if it has one
    if (close_now) begin
      if (rep_open_q) verdict_out.good[rep_epoch_q] = 1'b1;
      rep_open_a   = 1'b0;
      rep_active_d = 1'b0;
      if (chan_q[rep_chan_q].busy && chan_q[rep_chan_q].buffered
          && (chan_q[rep_chan_q].line == rep_line_q) && (chan_q[rep_chan_q].slot == rep_slot_q))
      begin
        chan_d[rep_chan_q].busy   = 1'b0;
        chan_d[rep_chan_q].resort = 1'b1;
        if (chan_q[rep_chan_q].expected == chan_q[rep_chan_q].flight_seq) begin
          chan_d[rep_chan_q].expected = chan_q[rep_chan_q].expected + 1'b1;
        end
      end
      desc_d[rep_line_q][rep_slot_q].state = SLOT_FREE;
      free_mask[rep_line_q][rep_slot_q] = 1'b1;
    end

    // Frame starts: close a record that never got its verdict, open the new one with a spare slot.
    // A frame of an idle channel is offered its live context at once.
    for (int l = 0; l < NUM_LINES; l++) begin
      if (line_d[l].active && line_d[l].verdict_seen
          && (line_d[l].eof_seen || (beat[l].valid && beat[l].sof))) begin
        if (line_d[l].has_slot && (desc_d[l][line_d[l].slot].state == SLOT_PROV)) begin
          desc_d[l][line_d[l].slot].state = SLOT_FREE;
          free_mask[l][line_d[l].slot] = 1'b1;
        end
        line_d[l].active = 1'b0;
      end
      if (beat[l].valid && beat[l].sof) begin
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
            verdict_seen: 1'b0,
            good: 1'b0
        };
        start_offer[l] = !chan_occupied[beat[l].channel] && !chan_q[beat[l].channel].busy
            && !chan_q[beat[l].channel].resort && !ctx_busy[l];
        if (slot_found[l] && page_avail[l]) begin
          desc_d[l][slot_free[l]] = '{
              state: SLOT_PROV,
              channel: beat[l].channel,
              seq: '0,
              known: 1'b0,
              good: 1'b0,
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
        diff = seq_value - chan_q[channel].expected;
        other_copy = ((l == 1) && first_store && (first_channel == channel)
                      && (first_seq == seq_value)) || other_held[l];
        live_now = line_d[l].live || start_offer[l];
        // A pending re-sort may take the flight this cycle, and so may line A. A context still
        // carrying the channel holds the winner back, unless it is this frame's own.
        busy = chan_q[channel].busy || chan_q[channel].resort
            || ((l == 1) && first_flight && (first_channel == channel))
            || (chan_occupied[channel] && !line_d[l].live);
        make_flight = 1'b0;
        if (line_d[l].verdict_seen && !line_d[l].good) begin
          route = ROUTE_DROP;
        end else if (diff[SEQ_W-1]) begin
          route = ROUTE_DROP;
          count_duplicate[channel] = count_duplicate[channel] + 2'd1;
          count_line_duplicate[l] = 1'b1;
        end else if ((diff == '0) && !busy) begin
          make_flight = 1'b1;
          if (live_now && !line_d[l].verdict_seen) begin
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
          count_duplicate[channel] = count_duplicate[channel] + 2'd1;
          count_line_duplicate[l] = 1'b1;
        end else if (line_d[l].has_slot) begin
          route = ROUTE_STORE;
        end else begin
          route = ROUTE_DROP;
          count_overflow[l] = 1'b1;
          early_request[l] = 1'b1;
        end
        line_d[l].route = route;
        if ((diff == '0) && (route == ROUTE_STORE) && !make_flight) chan_d[channel].resort = 1'b1;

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
          desc_d[l][line_d[l].slot].state = SLOT_FREE;
          free_mask[l][line_d[l].slot] = 1'b1;
          line_d[l].has_slot = 1'b0;
        end
        if (route == ROUTE_STORE) begin
          desc_d[l][line_d[l].slot].state = make_flight ? SLOT_FLIGHT : SLOT_HELD;
          desc_d[l][line_d[l].slot].channel = channel;
          desc_d[l][line_d[l].slot].seq = seq_value;
          desc_d[l][line_d[l].slot].second = other_copy;
        end
        if (make_flight) begin
          chan_d[channel].busy = 1'b1;
          chan_d[channel].buffered = (route == ROUTE_STORE);
          chan_d[channel].line = 1'(l);
          chan_d[channel].slot = line_d[l].slot;
          chan_d[channel].flight_seq = seq_value;
        end
        if (l == 0) begin
          first_flight  = make_flight;
          first_store   = route == ROUTE_STORE;
          first_channel = channel;
          first_seq     = seq_value;
        end
      end
    end

    // Live starts take the lowest free ids, line A first. An id broadcast now is free again for a
    // part shown in the next cycle.
    id_free = ~id_held | verdict_out.good | verdict_out.bad;
    for (int l = 0; l < NUM_LINES; l++) begin
      channel = beat[l].channel;
      if (start_offer[l] && !landed_now[l]) begin
        // Another landing of this cycle may have taken the channel's flight
        if (chan_d[channel].busy || chan_d[channel].resort) start_offer[l] = 1'b0;
      end
      if ((l == 1) && live_start[0] && (beat[0].channel == channel)) start_offer[l] = 1'b0;
      if (start_offer[l]) begin
        live_start[l]  = 1'b1;
        line_d[l].live = 1'b1;
        for (int e = NUM_EPOCHS - 1; e >= 0; e--) begin
          if (id_free[e]) live_start_epoch[l] = EPOCH_W'(e);
        end
        id_free[live_start_epoch[l]] = 1'b0;
      end
    end

    // A replay's first part takes the next free id unless its frame is known good by then
    buf_open_offer = !(desc_d[rep_line_q][rep_slot_q].known && desc_d[rep_line_q][rep_slot_q].good);
    for (int e = NUM_EPOCHS - 1; e >= 0; e--) begin
      if (id_free[e]) buf_epoch_offer = EPOCH_W'(e);
    end

    // Re-sort apply, unless this cycle changed the channel or freed the pick
    for (int l = 0; l < NUM_LINES; l++) begin
      for (int s = 0; s < REPLAY_FRAMES; s++) begin
        if (resort_behind[l][s] && (desc_d[l][s].state == SLOT_HELD)) begin
          desc_d[l][s].state = SLOT_FREE;
          free_mask[l][s] = 1'b1;
        end
      end
    end
    // No step before this one can take the flight or move the number of a channel waiting for its
    // re-sort, so only the pick's own verdict can stop it
    if (resort_take) begin
      if (desc_d[pick_line][pick_slot].state == SLOT_HELD) begin
        desc_d[pick_line][pick_slot].state = SLOT_FLIGHT;
        chan_d[resort_chan].busy = 1'b1;
        chan_d[resort_chan].buffered = 1'b1;
        chan_d[resort_chan].line = pick_line;
        chan_d[resort_chan].slot = pick_slot;
        chan_d[resort_chan].flight_seq = chan_q[resort_chan].expected;
      end else begin
        chan_d[resort_chan].resort = 1'b1;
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
        if (line_d[l].has_slot && (desc_d[l][line_d[l].slot].state == SLOT_PROV)) begin
          desc_d[l][line_d[l].slot].state = SLOT_FREE;
          free_mask[l][line_d[l].slot] = 1'b1;
        end
        line_d[l].active = 1'b0;
      end
    end

    // Buffer context. A replay cut short by its verdict ends with an empty closing part once
    // nothing of it waits for the extractor; its bad verdict is broadcast in that cycle, so no
    // payload of the epoch is taken after it.
    if (rep_active_q && rep_abort_d && !buf_pending) begin
      if (rep_open_q) verdict_out.bad[rep_epoch_q] = 1'b1;
      buf_closing = !rep_done_q && !buf_last_taken;
      buf_flush = 1'b1;
      rd_abort[rep_line_q] = 1'b1;
      rep_abort_d = 1'b0;
      rep_open_a = 1'b0;
      rep_active_d = 1'b0;
      desc_d[rep_line_q][rep_slot_q].state = SLOT_FREE;
      free_mask[rep_line_q][rep_slot_q] = 1'b1;
    end else if (rep_active_q && rep_active_d && !rep_abort_d && !close_now) begin
      buf_rd_valid = rd_valid[rep_line_q];
      rd_ready[rep_line_q] = buf_rd_ready && buf_rd_valid;
      buf_load_ok = 1'b1;
      // A closing part of the replay before may still be taken after this one started
      if (buf_last_taken && rep_shown_q) begin
        rep_done_d = 1'b1;
        if (desc_d[rep_line_q][rep_slot_q].known && desc_d[rep_line_q][rep_slot_q].good) begin
          close_d = 1'b1;
        end
      end
    end

    // Start a buffered winner when the buffer context is free and nothing carries its channel. It
    // waits a cycle when a landing, or a verdict or a frame start on its own line, could change
    // what it relies on, so that no decision of this cycle feeds the start.
    if (replay_found && !ctx_busy[CTX_BUF] && !close_q
        && !seq_in[0].valid && !seq_in[1].valid && !verdict_in[replay_line].valid
        && !buf_overflow[replay_line] && !(beat[replay_line].valid && beat[replay_line].sof)) begin
      rd_start[replay_line] = 1'b1;
      rd_slot[replay_line] = replay_slot;
      desc_d[replay_line][replay_slot].started = 1'b1;
      buf_flush = 1'b1;
      rep_active_d = 1'b1;
      rep_line_d = replay_line;
      rep_slot_d = replay_slot;
      rep_chan_d = replay_chan;
      rep_shown_a = 1'b0;
      rep_done_d = 1'b0;
      rep_open_a = 1'b0;
      rep_epoch_a = '0;
      rep_abort_d = 1'b0;
    end

    // A resolved gap moves the expected number to a held frame known good. It stands back for a
    // cycle in which a landing on its channel, or a verdict or frame start on the frame's line,
    // could change what it relies on, and the walk then offers it again.
    if (move_valid && !chan_q[move_channel].busy && !chan_q[move_channel].resort
        && (chan_q[move_channel].expected == move_from)
        && (desc_q[move_line][move_slot].state == SLOT_HELD)
        && (desc_q[move_line][move_slot].seq == move_to)
        && desc_q[move_line][move_slot].known && desc_q[move_line][move_slot].good
        && !(seq_in[0].valid && (seq_in[0].channel == move_channel))
        && !(seq_in[1].valid && (seq_in[1].channel == move_channel))
        && !verdict_in[move_line].valid && !buf_overflow[move_line]
        && !(beat[move_line].valid && beat[move_line].sof)) begin
      move_taken = 1'b1;
      event_valid[EVT_GAP_SRC] = 1'b1;
      count_gap[move_channel] = 1'b1;
      chan_d[move_channel].expected = move_to;
      chan_d[move_channel].stale = 1'b1;
      chan_d[move_channel].resort = 1'b1;
    end

    // Silence windows
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (silence_expired[c]) begin
        chan_d[c].stale = 1'b1;
        event_valid[EVT_STALE_SRC+c] = 1'b1;
      end
    end

    // Host writes go last and win over the datapath
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (host_expected_write[c]) begin
        chan_d[c].expected = host_expected_value;
        chan_d[c].resort   = 1'b1;
      end
      if (host_stale_clear[c]) chan_d[c].stale = 1'b0;
    end
  end

  // The buffer context's first part takes the offered id. This step follows the part's loading,
  // so it stands apart from the next-state block that feeds the buffer context.
  always_comb begin
    rep_shown_d  = rep_shown_a;
    rep_open_d   = rep_open_a;
    rep_epoch_d  = rep_epoch_a;
    count_replay = '0;
    event_replay = '0;
    if (buf_load_ok && buf_first_load && !rep_shown_q) begin
      rep_shown_d = 1'b1;
      rep_open_d = buf_open_offer;
      rep_epoch_d = buf_open_offer ? buf_epoch_offer : '0;
      count_replay[rep_chan_q] = 1'b1;
      event_replay[EVT_REPLAY_SRC] = 1'b1;
    end
  end
  assign replay_epoch = rep_epoch_d;
  assign buf_part_open = rep_shown_q ? rep_open_a : buf_open_offer;
  assign buf_part_epoch = rep_shown_q ? rep_epoch_q : (buf_open_offer ? buf_epoch_offer : '0);

  // Room for the buffer context next cycle
  assign buf_space = 2'd2 - 2'(live_hold_next[0]) - 2'(live_hold_next[1]);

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
      rep_active_q <= 1'b0;
      rep_line_q <= 1'b0;
      rep_slot_q <= '0;
      rep_chan_q <= '0;
      rep_shown_q <= 1'b0;
      rep_done_q <= 1'b0;
      rep_open_q <= 1'b0;
      rep_epoch_q <= '0;
      rep_abort_q <= 1'b0;
      close_q <= 1'b0;
    end else begin
      line_q <= line_d;
      desc_q <= desc_d;
      chan_q <= chan_d;
      withdraw_q <= withdraw_d;
      rep_active_q <= rep_active_d;
      rep_line_q <= rep_line_d;
      rep_slot_q <= rep_slot_d;
      rep_chan_q <= rep_chan_d;
      rep_shown_q <= rep_shown_d;
      rep_done_q <= rep_done_d;
      rep_open_q <= rep_open_d;
      rep_epoch_q <= rep_epoch_d;
      rep_abort_q <= rep_abort_d;
      close_q <= close_d;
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
        .has_id       (live_has_id[l]),
        .epoch        (live_epoch[l]),
        .frame_channel(live_channel[l])
    );
  end

  tbt_line_arb_buffer u_buffer (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_valid     (buf_rd_valid),
      .rd_data      (rd_data[rep_line_q]),
      .rd_keep      (rd_keep[rep_line_q]),
      .rd_offset    (rd_offset[rep_line_q]),
      .rd_sof       (rd_sof[rep_line_q]),
      .rd_eof       (rd_eof[rep_line_q]),
      .rd_ready     (buf_rd_ready),
      .space        (buf_space),
      .flush        (buf_flush),
      .closing      (buf_closing),
      .epoch        (buf_part_epoch),
      .open         (buf_part_open),
      .channel      (rep_chan_q),
      .ext_arb_ready(ext_arb_ready),
      .part         (buf_part),
      .pending      (buf_pending),
      .first_load   (buf_first_load),
      .last_taken   (buf_last_taken)
  );

  assign arb_ext_beat_c3[CTX_LIVE_A] = live_part[0];
  assign arb_ext_beat_c3[CTX_LIVE_B] = live_part[1];
  assign arb_ext_beat_c3[CTX_BUF] = buf_part;
  assign arb_all_verdict = verdict_out;

  // A channel waiting for its re-sort shows no gap. Between a close and the re-sort it holds the
  // next frame or a standby now behind, and the lanes would otherwise hold back their decisions.
  logic [NUM_CHANNELS-1:0] gap_shown;
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gap_shown[c] = gap_status[c] && !chan_q[c].resort;
      arb_all_chan_status[c] = '{
          stale: chan_q[c].stale,
          gap: gap_shown[c],
          verify_mode: cfg_verify[c]
      };
      status_expected[c] = chan_q[c].expected;
      status_stale[c] = chan_q[c].stale;
      stale_next[c] = chan_d[c].stale;
      status_gap[c] = gap_shown[c];
      status_busy[c] = chan_q[c].busy;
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
      .event_valid         (event_valid | event_replay),
      .bad_landed          ({line_q[1].landed, line_q[0].landed}),
      .bad_channel         ({line_q[1].channel, line_q[0].channel}),
      .bad_seq             ({line_q[1].seq, line_q[0].seq}),
      .bad_reason          ({verdict_in[1].reason, verdict_in[0].reason}),
      .replay_line         (rep_line_q),
      .replay_chan         (rep_chan_q),
      .replay_epoch        (replay_epoch),
      .replay_seq          (desc_q[rep_line_q][rep_slot_q].seq),
      .move_channel        (move_channel),
      .move_from           (move_from),
      .move_to             (move_to),
      .move_early          (move_early),
      .arb_time_stat       (arb_time_stat)
  );

endmodule
