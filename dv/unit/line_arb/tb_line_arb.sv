// Unit testbench of the line arbiter and its replay buffers
module tb_line_arb;
  import tbt_pkg::*;

  localparam int unsigned MAX_CYCLES = 120000;
  localparam int unsigned MAX_PAYLOAD = 2048;
  localparam int unsigned FRAME_OVERHEAD = 66;

  // Events dropped together
  localparam int unsigned NUM_EVT_KINDS = 4 + NUM_CHANNELS;
  localparam int unsigned STALE_KIND = 4;
  localparam int REARM_CYCLE = 1000;
  localparam int REARM_LAG = 20;
  localparam int SECOND_WINDOW = 500;
  localparam int RELEASE_CYCLE = 1600;

  logic clk;
  logic rst_n;
  tbt_host_req_t host_req;
  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  logic evt_ready;
  tbt_unit_drop_t evt_drop;
  tbt_rx_beat_t beat_in[2];
  tbt_rx_seq_t seq_in[2];
  tbt_rx_verdict_t verdict_in[2];
  logic [1:0] start_in;
  logic ext_ready;
  tbt_mrg_beat_t merged;
  tbt_verdict_t verdict_out;
  tbt_chan_status_t status[NUM_CHANNELS];
  tbt_arb_stat_t arb_time_stat;

  tbt_line_arb u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .host_req             (host_req),
      .host_rsp             (host_rsp),
      .evt                  (evt),
      .evt_valid            (evt_valid),
      .evt_ready            (evt_ready),
      .evt_drop             (evt_drop),
      .mac_arb_beat_a_c2    (beat_in[0]),
      .mac_arb_beat_b_c2    (beat_in[1]),
      .mac_arb_seq_a        (seq_in[0]),
      .mac_arb_seq_b        (seq_in[1]),
      .mac_arb_verdict_a    (verdict_in[0]),
      .mac_arb_verdict_b    (verdict_in[1]),
      .mac_arb_frame_start_a(start_in[0]),
      .mac_arb_frame_start_b(start_in[1]),
      .ext_arb_ready        (ext_ready),
      .arb_ext_beat_c3      (merged),
      .arb_all_verdict      (verdict_out),
      .arb_all_chan_status  (status),
      .arb_time_stat        (arb_time_stat)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Line schedules, one entry per cycle
  tbt_rx_beat_t sched_beat[2][MAX_CYCLES];
  tbt_rx_seq_t sched_seq[2][MAX_CYCLES];
  tbt_rx_verdict_t sched_verdict[2][MAX_CYCLES];
  logic sched_start[2][MAX_CYCLES];
  int line_free[2];
  int last_cycle;

  // Publication record of the reference model
  logic [31:0] published[NUM_CHANNELS][$];
  int frame_len[logic [33:0]];
  bit good_copy[logic [33:0]];
  int bad_copies;
  int line_bad_copies[2];
  int failures;
  string scenario;
  int gap_window;
  bit replay_backpressure;
  logic [31:0] start_seq[NUM_CHANNELS];
  bit lossy;
  bit gap_never;
  bit hold_tail;
  bit events_held;
  int tail_wait;
  int silence_window;
  int reset_cycle;
  logic [31:0] phase_two[$];
  int early_gap_events;
  int expect_ctx[logic [33:0]];
  bit expect_live[logic [33:0]];
  int stale_events[NUM_CHANNELS];
  int cycle;
  bit running;
  logic stall;

  function automatic logic [33:0] key(int channel, logic [31:0] seq);
    return {2'(channel), seq};
  endfunction

  function automatic logic [7:0] payload_byte(int channel, logic [31:0] seq, int index);
    logic [31:0] h;
    if (index < 4) return seq[8*(3-index)+:8];
    if (index == 4) return 8'(channel);
    h = (seq * 32'h9E37_79B1) ^ (32'(index) * 32'h85EB_CA77) ^ (32'(channel) << 24);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B_3C6D;
    return h[7:0] ^ h[23:16];
  endfunction

  task automatic fail(string message);
    failures++;
    $display("FAIL %s at cycle %0d", message, cycle);
  endtask

  // Bad-frame events still expected on each line
  typedef struct {
    int channel;
    logic [7:0] reason;
    int deadline;
  } cut_event_t;
  cut_event_t cut_expect[2][$];

  // One copy of a datagram on one line. Its payload starts in lane 2, or 6 after a lane-4 start.
  task automatic place(int line, int channel, logic [31:0] seq, int len, int start, bit good,
                       bit corrupt_seq, bit lane4);
    int t;
    int first_offset;
    int words;
    int seq_word;
    int fcs_word;
    int spoiled;
    logic [31:0] wire_seq;
    tbt_rx_beat_t b;
    t = (start > line_free[line]) ? start : line_free[line];
    first_offset = lane4 ? -6 : -2;
    words = (len - 1 - first_offset) / 8 + 1;
    seq_word = (3 - first_offset) / 8;
    fcs_word = (len + extra_bytes + 3 - first_offset) / 8;
    wire_seq = corrupt_seq ? seq + 32'h4000_0000 : seq;
    spoiled = good ? -1 : 5 + int'($urandom % 32'(len - 5));
    if (t + fcs_word + 2 >= int'(MAX_CYCLES)) begin
      fail("schedule past the end of the test");
      return;
    end
    for (int k = 0; k < words; k++) begin
      b = '0;
      b.valid = 1'b1;
      b.offset = 16'(first_offset + 8 * k);
      b.sof = (k == 0);
      b.eof = (k == words - 1);
      b.channel = 2'(channel);
      for (int i = 0; i < 8; i++) begin
        int offset;
        offset = first_offset + 8 * k + i;
        if ((offset >= 0) && (offset < len)) begin
          b.keep[i] = 1'b1;
          b.data[8*i+:8] = payload_byte(channel, wire_seq, offset);
          if (offset == spoiled) b.data[8*i+:8] = ~b.data[8*i+:8];
        end else begin
          b.data[8*i+:8] = 8'($urandom);
        end
      end
      sched_beat[line][t+k] = b;
    end
    sched_seq[line][t+seq_word] = '{valid: 1'b1, channel: 2'(channel), seq: wire_seq};
    sched_verdict[line][t+fcs_word-1] = '{valid: 1'b1, good: good, reason: good ? 8'h00 : 8'h80};
    sched_start[line][t] = 1'b1;
    line_free[line] = t + (len + extra_bytes + FRAME_OVERHEAD + 7) / 8;
    if (t + words > last_cycle) last_cycle = t + words;
    frame_len[key(channel, seq)] = len;
    if (good) good_copy[key(channel, seq)] = 1'b1;
    else begin
      bad_copies++;
      line_bad_copies[line]++;
      if (scenario == "judged_at_start") begin
        cut_expect[line].push_back('{channel: channel, reason: 8'h80, deadline: t + fcs_word + 30});
      end
    end
  endtask

  // A frame cut short at frame length cut_len, untagged with a 20-byte IPv4 header, so that its
  // payload starts at frame byte 42. As the receive MAC sends it, its beats run from its first
  // payload word to the end word, and its bad verdict follows the end word by one cycle, which is
  // the cycle of the sof beat or the one before.
  task automatic place_cut(int line, int channel, logic [31:0] seq, int cut_len, int start,
                           bit lane4);
    int t;
    int first_offset;
    int payload_bytes;
    int end_word;
    int seq_word;
    logic [7:0] reason;
    tbt_rx_beat_t b;
    t = (start > line_free[line]) ? start : line_free[line];
    first_offset = lane4 ? -6 : -2;
    payload_bytes = (cut_len > 42) ? cut_len - 42 : 0;
    end_word = (cut_len - 42 - first_offset) / 8;
    seq_word = (3 - first_offset) / 8;
    reason = (payload_bytes >= 4) ? 8'h81 : 8'h85;
    for (int k = 0; k <= end_word; k++) begin
      b = '0;
      b.valid = 1'b1;
      b.offset = 16'(first_offset + 8 * k);
      b.sof = (k == 0);
      b.eof = (k == end_word);
      b.channel = 2'(channel);
      for (int i = 0; i < 8; i++) begin
        int offset;
        offset = first_offset + 8 * k + i;
        b.data[8*i+:8] = 8'($urandom);
        if ((offset >= 0) && (offset < payload_bytes)) begin
          b.keep[i] = 1'b1;
          b.data[8*i+:8] = payload_byte(channel, seq, offset);
        end
      end
      sched_beat[line][t+k] = b;
    end
    if (payload_bytes >= 4) begin
      sched_seq[line][t+seq_word] = '{valid: 1'b1, channel: 2'(channel), seq: seq};
    end
    sched_verdict[line][t+end_word-1] = '{valid: 1'b1, good: 1'b0, reason: reason};
    sched_start[line][t] = 1'b1;
    line_free[line] = t + (payload_bytes + FRAME_OVERHEAD + 7) / 8;
    if (t + end_word > last_cycle) last_cycle = t + end_word;
    bad_copies++;
    line_bad_copies[line]++;
    cut_expect[line].push_back('{channel: channel, reason: reason, deadline: t + 30});
  endtask

  function automatic int random_len();
    return 24 + int'($urandom % 32'd400);
  endfunction

  // Each cut frame raises its own EVT_FRAME_BAD soon after its verdict, before its sequence field
  // has landed
  task automatic check_cut_event(tbt_event_t record);
    int line;
    cut_event_t expected;
    if ((scenario != "cut_start") && (scenario != "judged_at_start")) return;
    line = int'(record.flags[0]);
    if (cut_expect[line].size() == 0) begin
      fail($sformatf("bad-frame event of line %0d for no cut frame", line));
      return;
    end
    expected = cut_expect[line].pop_front();
    if ((int'(record.id) != expected.channel) || record.flags[1] || (record.data0 != '0)
        || (record.aux != 32'(expected.reason))) begin
      fail($sformatf("bad-frame event of line %0d: channel %0d flags %0x aux %0x data0 %0x",
                     line, record.id, record.flags, record.aux, record.data0));
    end
  endtask

  always @(posedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if ((cut_expect[l].size() != 0) && (cycle > cut_expect[l][0].deadline)) begin
        fail($sformatf("no bad-frame event of line %0d for its cut frame of channel %0d", l,
                       cut_expect[l][0].channel));
        void'(cut_expect[l].pop_front());
      end
    end
  end

  // Output monitor, one frame record per context
  logic [7:0] got_byte[NUM_CTX][MAX_PAYLOAD];
  bit got_seen[NUM_CTX][MAX_PAYLOAD];
  bit ctx_open[NUM_CTX];
  bit ctx_eof[NUM_CTX];
  bit ctx_has_id[NUM_CTX];
  bit ctx_verdict[NUM_CTX];
  bit ctx_good[NUM_CTX];
  bit ctx_first_shown;
  // Two tentative live frames of one channel: one must be withdrawn within a few cycles
  bit ctx_rival_pending[NUM_CTX];
  int ctx_rival[NUM_CTX];
  int ctx_rival_deadline[NUM_CTX];
  int ctx_eof_cycle[NUM_CTX];
  int ctx_start_cycle[NUM_CTX];
  logic [EPOCH_W-1:0] ctx_epoch[NUM_CTX];
  logic [CHANNEL_W-1:0] ctx_channel[NUM_CTX];
  int chan_verdict_cycle[NUM_CHANNELS];
  logic [31:0] delivered[NUM_CHANNELS][$];
  int delivered_ctx[logic [33:0]];
  int live_frames;
  int replay_frames;
  tbt_rx_beat_t previous_beat[2];
  int gap_events[NUM_CHANNELS];
  int bad_events;
  int replay_events;
  int dropped_events;
  int drop_counts[$];
  int verdict_pairs;
  int three_ids;
  int buffer_starved;
  int buffer_full_width;
  int pending_open_tail;
  int buffer_starts;
  int extra_bytes;
  int late_good;

  function automatic logic [63:0] keep_mask(logic [7:0] keep);
    logic [63:0] mask;
    for (int i = 0; i < 8; i++) mask[8*i+:8] = {8{keep[i]}};
    return mask;
  endfunction

  function automatic logic [31:0] delivered_next_gap(tbt_event_t record);
    if (good_copy.exists(key(int'(record.id[CHANNEL_W-1:0]), record.data1[31:0]))) begin
      return record.data1[31:0];
    end
    return ~record.data1[31:0];
  endfunction

  task automatic host_expect_error(input bit write, input logic [15:0] address);
    @(negedge clk);
    host_req = '{valid: 1'b1, write: write, addr: address, wdata: 32'hFFFF_FFFF};
    forever begin
      @(negedge clk);
      if (host_rsp.ready) break;
    end
    if (!host_rsp.error) fail($sformatf("host access to %04x answered no error", address));
    host_req = '0;
  endtask

  task automatic commit_frame(int x);
    logic [31:0] seq;
    int len;
    logic [CHANNEL_W-1:0] channel;
    ctx_open[x] = 1'b0;
    if (!ctx_good[x]) return;
    channel = ctx_channel[x];
    for (int i = 0; i < 4; i++) begin
      if (!got_seen[x][i]) begin
        fail("committed frame without its sequence bytes");
        return;
      end
    end
    seq = {got_byte[x][0], got_byte[x][1], got_byte[x][2], got_byte[x][3]};
    if (!frame_len.exists(key(channel, seq))) begin
      fail($sformatf("committed unknown frame channel %0d seq %08x", channel, seq));
      return;
    end
    len = frame_len[key(channel, seq)];
    for (int i = 0; i < int'(MAX_PAYLOAD); i++) begin
      if ((i < len) && (!got_seen[x][i] || (got_byte[x][i] != payload_byte(channel, seq, i)))) begin
        fail($sformatf("payload byte %0d of channel %0d seq %08x", i, channel, seq));
        return;
      end
      if ((i >= len) && got_seen[x][i]) begin
        fail($sformatf("byte %0d past the end of channel %0d seq %08x", i, channel, seq));
        return;
      end
    end
    delivered[channel].push_back(seq);
    delivered_ctx[key(channel, seq)] = x;
    if (x == CTX_BUF) replay_frames++;
    else live_frames++;
  endtask

  always @(posedge clk) begin
    tbt_emask_t held;
    tbt_emask_t taken_ids;
    tbt_mrg_part_t part;
    logic [EPOCH_W-1:0] lowest;
    bit found;
    if (!rst_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        ctx_open[x] = 1'b0;
        ctx_rival_pending[x] = 1'b0;
      end
      ctx_first_shown = 1'b0;
      buffer_starts = 0;
      replay_events = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) chan_verdict_cycle[c] = -10;
    end else begin
      // Ids held at the start of the cycle; new frames take the lowest free, line A first
      held = '0;
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx_open[x] && ctx_has_id[x] && !ctx_verdict[x]) held[ctx_epoch[x]] = 1'b1;
      end
      if ($countones(held) == 3) three_ids++;
      taken_ids = held;
      for (int x = 0; x < NUM_CTX; x++) begin
        part = merged[x];
        if (part.valid && part.sof && ((x != CTX_BUF) || !ctx_first_shown)) begin
          if (x == CTX_BUF) begin
            ctx_first_shown = 1'b1;
            buffer_starts++;
          end
          if (part.open) begin
            lowest = '0;
            found = 1'b0;
            for (int e = NUM_EPOCHS - 1; e >= 0; e--) begin
              if (!taken_ids[e]) begin
                lowest = EPOCH_W'(e);
                found  = 1'b1;
              end
            end
            if (!found || (part.epoch != lowest)) begin
              fail($sformatf("context %0d took id %0d, lowest free %0d", x, part.epoch, lowest));
            end
            taken_ids[part.epoch] = 1'b1;
          end
        end
      end

      // A pair of tentative live frames resolves by a withdrawal or a bad verdict of either
      for (int x = 0; x < NUM_CTX; x++) begin
        if (ctx_rival_pending[x]) begin
          if ((ctx_verdict[x] && !ctx_good[x])
              || (ctx_verdict[ctx_rival[x]] && !ctx_good[ctx_rival[x]])) begin
            ctx_rival_pending[x] = 1'b0;
          end else if (cycle > ctx_rival_deadline[x]) begin
            fail($sformatf("two frames of channel %0d open", ctx_channel[x]));
            ctx_rival_pending[x] = 1'b0;
          end
        end
      end

      // Parts taken by the extractor; the live parts are never held
      for (int x = 0; x < NUM_CTX; x++) begin
        part = merged[x];
        if (part.valid && ((x != CTX_BUF) || ext_ready)) begin
          if (part.sof) begin
            if (ctx_open[x]) fail($sformatf("frame started on context %0d while it is open", x));
            ctx_rival_pending[x] = 1'b0;
            for (int y = 0; y < NUM_CTX; y++) begin
              if ((y != x) && ctx_open[y] && (ctx_channel[y] == part.channel)
                  && !(ctx_verdict[y] && !ctx_good[y])) begin
                if ((x == CTX_BUF) || (y == CTX_BUF)) begin
                  fail($sformatf("two frames of channel %0d open", part.channel));
                end
                ctx_rival_pending[x] = 1'b1;
                ctx_rival[x] = y;
                ctx_rival_deadline[x] = cycle + 8;
              end
            end
            if (chan_verdict_cycle[part.channel] >= cycle) begin
              fail("frame started in the cycle of its channel's verdict");
            end
            ctx_open[x] = 1'b1;
            ctx_eof[x] = 1'b0;
            ctx_has_id[x] = part.open;
            ctx_verdict[x] = !part.open;
            ctx_good[x] = !part.open;
            ctx_epoch[x] = part.epoch;
            ctx_channel[x] = part.channel;
            ctx_start_cycle[x] = cycle;
            for (int i = 0; i < int'(MAX_PAYLOAD); i++) got_seen[x][i] = 1'b0;
          end
          if (x == CTX_BUF) ctx_first_shown = 1'b0;
          if (!ctx_open[x] || ctx_eof[x] || (part.channel != ctx_channel[x])) begin
            fail($sformatf("part outside its frame on context %0d", x));
          end
          if (part.open && (!ctx_has_id[x] || ctx_verdict[x] || (part.epoch != ctx_epoch[x]))) begin
            fail($sformatf("open part on context %0d without its own open id", x));
          end
          if (ctx_verdict[x] && !ctx_good[x] && (part.keep != '0)) begin
            fail("payload of a bad epoch after its verdict");
          end
          if ((part.replay != (x == CTX_BUF))) fail("replay bit does not follow the context");
          for (int b = 0; b < MRG_BYTES; b++) begin
            int offset;
            offset = int'(16'(part.offset + 16'(b)));
            if (part.keep[b]) begin
              if (offset >= int'(MAX_PAYLOAD)) fail("offset out of range");
              else begin
                got_byte[x][offset] = part.data[8*b+:8];
                got_seen[x][offset] = 1'b1;
              end
            end
          end
          // A live part is its line's word of the cycle before
          if (x != CTX_BUF) begin
            if (!previous_beat[x].valid || (previous_beat[x].offset != part.offset)
                || (part.data[63:0] != previous_beat[x].data) || (part.keep[15:8] != '0)) begin
              fail($sformatf("live part of line %0d not one cycle after its word", x));
            end
          end
          if (part.eof) begin
            ctx_eof[x] = 1'b1;
            ctx_eof_cycle[x] = cycle;
            if (ctx_verdict[x]) commit_frame(x);
          end
        end
      end

      // Verdict masks
      if ((verdict_out.good & verdict_out.bad) != '0) fail("verdict masks share a bit");
      if ((verdict_out.good != '0) && (verdict_out.bad != '0)) verdict_pairs++;
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        if (verdict_out.good[e] || verdict_out.bad[e]) begin
          found = 1'b0;
          for (int x = 0; x < NUM_CTX; x++) begin
            if (!found && ctx_open[x] && ctx_has_id[x] && !ctx_verdict[x]
                && (ctx_epoch[x] == EPOCH_W'(e))) begin
              found = 1'b1;
              if ((x == CTX_BUF) && verdict_out.good[e]
                  && (!ctx_eof[x] || (ctx_eof_cycle[x] >= cycle))) begin
                fail("good verdict of a replay before the cycle after its last part");
              end
              if ((x == CTX_BUF) && verdict_out.good[e] && ctx_eof[x]) late_good++;
              ctx_verdict[x] = 1'b1;
              ctx_good[x] = verdict_out.good[e];
              chan_verdict_cycle[ctx_channel[x]] = cycle;
              if (ctx_eof[x]) commit_frame(x);
            end
          end
          if (!found) fail($sformatf("verdict for id %0d, which no open frame holds", e));
        end
      end

      // Coverage of the shared stream
      if (merged[CTX_LIVE_A].valid && merged[CTX_LIVE_B].valid && u_dut.u_buffer.active_q
          && !merged[CTX_BUF].valid) begin
        buffer_starved++;
      end
      if (merged[CTX_BUF].valid && ext_ready && (merged[CTX_BUF].keep[15:8] != '0)
          && (buffer_starved != 0)) begin
        buffer_full_width++;
      end
      if (merged[CTX_BUF].valid && merged[CTX_BUF].eof && merged[CTX_BUF].open && !ext_ready
          && ((merged[CTX_LIVE_A].valid && merged[CTX_LIVE_A].sof && merged[CTX_LIVE_A].open)
              || (merged[CTX_LIVE_B].valid && merged[CTX_LIVE_B].sof && merged[CTX_LIVE_B].open)))
      begin
        pending_open_tail++;
      end

      // With A always first and nothing lost, a frame is in flight or a re-sort is due whenever
      // the channel holds one, so its gap window never runs
      if (gap_never) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (status[c].gap) fail($sformatf("gap status of channel %0d", c));
        end
      end
      previous_beat[0] = beat_in[0];
      previous_beat[1] = beat_in[1];
      dropped_events += int'(evt_drop);
      if (evt_drop != '0) drop_counts.push_back(int'(evt_drop));
      if (evt_valid && evt_ready) begin
        case (evt.code)
          EVT_GAP: begin
            gap_events[evt.id[CHANNEL_W-1:0]]++;
            if (evt.flags[0]) early_gap_events++;
            if (evt.data1 != 64'(delivered_next_gap(evt)))
              fail("gap event with a wrong new number");
          end
          EVT_STALE: stale_events[evt.id[CHANNEL_W-1:0]]++;
          EVT_FRAME_BAD: begin
            bad_events++;
            check_cut_event(evt);
          end
          EVT_REPLAY: replay_events++;
          default: ;
        endcase
      end
    end
  end

  // The tail of a replay that has caught up with its writer: with E the cycle of the frame's eof
  // beat and n its words, the last part is taken in E+d, d = 5, 6, 4, 5 for n mod 4 = 0 to 3, when
  // the room is two words from E+1 on and every part is taken. A replay has caught up when by E it
  // has shown every word that the replay timing rules let it show, n-6, n-5, n-6 or n-7 words.
  int tail_eof_cycle[2];
  int tail_words[2];
  int tail_count[2];
  int tail_shown;
  int tail_shown_at_eof;
  int tail_full_room_since;
  int tail_checked;
  int tail_expect[4] = '{5, 6, 4, 5};
  int tail_lag[4] = '{6, 5, 6, 7};
  always @(posedge clk) begin
    int l;
    int d;
    if (!rst_n) begin
      tail_checked = 0;
      tail_shown = 0;
      tail_shown_at_eof = 0;
      tail_full_room_since = 0;
    end else if (cycle >= 0) begin
      l = int'(u_dut.u_buffer.line);
      if (u_dut.buf_space != 2'd2) tail_full_room_since = cycle + 1;
      if (merged[CTX_BUF].valid && ext_ready && (merged[CTX_BUF].keep != '0)) begin
        if (merged[CTX_BUF].sof) tail_shown = 0;
        tail_shown += (merged[CTX_BUF].keep[15:8] != '0) ? 2 : 1;
      end
      for (int k = 0; k < 2; k++) begin
        if (beat_in[k].valid) begin
          if (beat_in[k].sof) tail_count[k] = 0;
          tail_count[k]++;
          if (beat_in[k].eof) begin
            tail_eof_cycle[k] = cycle;
            tail_words[k] = tail_count[k];
            if (u_dut.u_buffer.busy && (k == l)) tail_shown_at_eof = tail_shown;
          end
        end
      end
      if (merged[CTX_BUF].valid && merged[CTX_BUF].eof && (merged[CTX_BUF].keep != '0)
          && ext_ready && (scenario == "trailing_standby")) begin
        d = cycle - tail_eof_cycle[l];
        if ((tail_shown_at_eof == tail_words[l] - tail_lag[tail_words[l]%4])
            && (tail_full_room_since <= tail_eof_cycle[l] + 1)) begin
          tail_checked++;
          if (d != tail_expect[tail_words[l]%4]) begin
            fail($sformatf("replay of %0d words taken %0d cycles after its eof, expected %0d",
                           tail_words[l], d, tail_expect[tail_words[l]%4]));
          end
        end
        tail_shown_at_eof = -1;
      end
    end
  end

  // Stimulus
  always @(negedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (rst_n && (cycle >= 0) && (cycle < int'(MAX_CYCLES))) begin
        beat_in[l] <= sched_beat[l][cycle];
        seq_in[l] <= sched_seq[l][cycle];
        verdict_in[l] <= sched_verdict[l][cycle];
        start_in[l] <= sched_start[l][cycle];
      end else begin
        beat_in[l] <= '0;
        seq_in[l] <= '0;
        verdict_in[l] <= '0;
        start_in[l] <= 1'b0;
      end
    end
    evt_ready <= (($urandom % 8) != 0) && !(events_held && (cycle < RELEASE_CYCLE));
  end

  // The extractor holds back only replay beats, which come at 16 bytes a cycle
  always_comb begin
    ext_ready = 1'b1;
    if (replay_backpressure && merged[CTX_BUF].valid && stall) ext_ready = 1'b0;
    if (hold_tail && merged[CTX_BUF].valid && merged[CTX_BUF].eof && (tail_wait < 30)) begin
      ext_ready = 1'b0;
    end
  end
  always @(negedge clk) stall <= ($urandom % 3) == 0;

  // The last part of a replay waits up to 30 cycles, so that its verdict comes first
  always @(posedge clk) begin
    if (merged[CTX_BUF].valid && merged[CTX_BUF].eof && !ext_ready) tail_wait <= tail_wait + 1;
    else tail_wait <= 0;
  end

  always @(posedge clk) begin
    if (!running) cycle <= -1;
    else cycle <= cycle + 1;
  end

  // Error pulses, and the stale flags as they rise, counted from the last reset
  int stat_duplicates;
  int stat_gaps;
  int stat_stale;
  int stale_rises;
  int stale_rise_cycle[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] stale_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      stat_duplicates = 0;
      stat_gaps = 0;
      stat_stale = 0;
      stale_rises = 0;
      stale_before = '0;
    end else begin
      stat_duplicates += $countones(arb_time_stat.duplicate);
      stat_gaps += arb_time_stat.gap;
      stat_stale += arb_time_stat.stale;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (status[c].stale && !stale_before[c]) begin
          stale_rises++;
          stale_rise_cycle[c] = cycle;
        end
        stale_before[c] = status[c].stale;
      end
    end
  end

  // Event queue model, one holding register per kind and the output register. In drops_together
  // the four silence windows run out in one cycle, a frame of each channel re-arms its window and
  // they run out together again, all with evt_ready held low. The second round finds every holding
  // register full but the one whose record has moved on to the output register.
  bit model_held[NUM_EVT_KINDS];
  bit model_out_full;
  int model_out_kind;
  int model_raised;
  int model_lost;
  int model_delivered[NUM_EVT_KINDS];
  int model_drops[$];

  // The lowest held record moves into a free output register, which empties while ready is high
  task automatic model_settle(bit ready);
    int lowest;
    forever begin
      if (model_out_full && ready) begin
        model_delivered[model_out_kind]++;
        model_out_full = 1'b0;
      end
      lowest = -1;
      for (int k = NUM_EVT_KINDS - 1; k >= 0; k--) begin
        if (model_held[k]) lowest = k;
      end
      if (model_out_full || (lowest < 0)) break;
      model_held[lowest] = 1'b0;
      model_out_full = 1'b1;
      model_out_kind = lowest;
    end
  endtask

  // Records raised in one cycle, each lost if its own holding register is full
  task automatic model_raise(bit [NUM_EVT_KINDS-1:0] kinds);
    int lost;
    lost = 0;
    for (int k = 0; k < NUM_EVT_KINDS; k++) begin
      if (kinds[k]) begin
        model_raised++;
        if (model_held[k]) lost++;
        else model_held[k] = 1'b1;
      end
    end
    model_lost += lost;
    if (lost != 0) model_drops.push_back(lost);
  endtask

  task automatic check_drops_together();
    bit [NUM_EVT_KINDS-1:0] all_stale;
    int delivered_stale;
    all_stale = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) all_stale[STALE_KIND+c] = 1'b1;
    model_settle(1'b0);
    model_raise(all_stale);
    model_settle(1'b0);
    model_raise(all_stale);
    model_settle(1'b1);

    if (drop_counts.size() != model_drops.size()) begin
      fail($sformatf("evt_drop set in %0d cycles, expected %0d", drop_counts.size(),
                     model_drops.size()));
    end
    foreach (model_drops[i]) begin
      if ((i < drop_counts.size()) && (drop_counts[i] != model_drops[i])) begin
        fail($sformatf("evt_drop counted %0d events, %0d were lost", drop_counts[i],
                       model_drops[i]));
      end
    end
    if (dropped_events != model_lost) begin
      fail($sformatf("evt_drop adds up to %0d, %0d events lost", dropped_events, model_lost));
    end
    delivered_stale = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      delivered_stale += stale_events[c];
      if (stale_events[c] != model_delivered[STALE_KIND+c]) begin
        fail($sformatf("%0d stale events on channel %0d, expected %0d", stale_events[c], c,
                       model_delivered[STALE_KIND+c]));
      end
      if (stale_rise_cycle[c] != stale_rise_cycle[0]) fail("silence windows ran out apart");
    end
    if (delivered_stale + dropped_events != model_raised) begin
      fail($sformatf("%0d events delivered and %0d counted dropped of %0d raised", delivered_stale,
                     dropped_events, model_raised));
    end
    $display("%0d stale events raised, %0d delivered, %0d dropped", model_raised, delivered_stale,
             dropped_events);
  endtask

  task automatic host_access(input bit write, input logic [15:0] address, input logic [31:0] wdata,
                             output logic [31:0] rdata);
    @(negedge clk);
    host_req = '{valid: 1'b1, write: write, addr: address, wdata: wdata};
    forever begin
      @(negedge clk);
      if (host_rsp.ready) break;
    end
    rdata = host_rsp.rdata;
    if (host_rsp.error) fail($sformatf("host access to %04x answered an error", address));
    host_req = '0;
  endtask

  // Scenarios
  task automatic publish_both(int channel, logic [31:0] seq, int len, int time_a, int time_b,
                              bit good_a, bit good_b);
    published[channel].push_back(seq);
    if (time_a >= 0) place(0, channel, seq, len, time_a, good_a, 1'b0, seq[0]);
    if (time_b >= 0) place(1, channel, seq, len, time_b, good_b, 1'b0, !seq[0]);
  endtask

  task automatic build_scenario();
    int t;
    int skew;
    logic [31:0] seq[NUM_CHANNELS];
    for (int c = 0; c < NUM_CHANNELS; c++) seq[c] = start_seq[c];
    t = 20;
    case (scenario)
      "skew": begin
        for (int n = 0; n < 60; n++) begin
          publish_both(n % 2, seq[n%2], random_len(), t, t + 17, 1'b1, 1'b1);
          seq[n%2]++;
          t += 40 + int'($urandom % 40);
        end
      end
      "a_lags": begin
        for (int n = 0; n < 60; n++) begin
          publish_both(n % 3, seq[n%3], random_len(), t + 31, t, 1'b1, 1'b1);
          seq[n%3]++;
          t += 30 + int'($urandom % 60);
        end
      end
      "lead_swap": begin
        for (int n = 0; n < 80; n++) begin
          skew = int'($urandom % 60) - 30;
          publish_both(0, seq[0], random_len(), t + ((skew > 0) ? skew : 0),
                       t + ((skew < 0) ? -skew : 0), 1'b1, 1'b1);
          seq[0]++;
          t += 20 + int'($urandom % 50);
        end
      end
      "lost": begin
        for (int n = 0; n < 80; n++) begin
          int which;
          which = int'($urandom % 10);
          if ((n == 30) || (n == 31) || (n == 55)) begin
            published[1].push_back(seq[1]);
            frame_len[key(1, seq[1])] = 100;
          end else begin
            publish_both(1, seq[1], random_len(), (which == 0) ? -1 : t, (which == 1) ? -1 : t + 9,
                         1'b1, 1'b1);
          end
          seq[1]++;
          t += 40 + int'($urandom % 40);
        end
      end
      "duplicates": begin
        for (int n = 0; n < 60; n++) begin
          int len;
          len = random_len();
          publish_both(2, seq[2], len, t, t + 12, 1'b1, 1'b1);
          if ((n % 7) == 3) place(0, 2, seq[2], len, t + 200, 1'b1, 1'b0, 1'b0);
          if ((n % 5) == 4)
            place(1, 2, seq[2] - 3, frame_len[key(2, seq[2]-3)], t + 60, 1'b1, 1'b0, 1'b1);
          seq[2]++;
          t += 50 + int'($urandom % 40);
        end
      end
      "bad_winner", "backpressure": begin
        for (int n = 0; n < 80; n++) begin
          bit bad_a;
          bad_a = (n % 4) == 1;
          publish_both(0, seq[0], random_len(), t, t + 25 + int'($urandom % 30), !bad_a, 1'b1);
          seq[0]++;
          t += 30 + int'($urandom % 40);
        end
      end
      "dr2": begin
        // A's N fails while B's N is buffered and N+1 arrives on both lines
        for (int n = 0; n < 40; n++) begin
          int len;
          len = 60 + int'($urandom % 200);
          publish_both(3, seq[3], len, t, t + 6 + int'($urandom % 8), (n % 3) != 1, 1'b1);
          seq[3]++;
          t += (len + FRAME_OVERHEAD + 7) / 8;
        end
      end
      "trailing_standby", "trailing_backpressure": begin
        // Back to back on both lines with B about 40 cycles behind, so a standby replayed after
        // A's bad verdict catches up with its own copy still arriving on B
        for (int n = 0; n < 40; n++) begin
          int len;
          len = 380 + int'($urandom % 240);
          publish_both(0, seq[0], len, t, t + 36 + int'($urandom % 10), (n % 2) == 0, 1'b1);
          seq[0]++;
          t += (len + FRAME_OVERHEAD + 7) / 8;
        end
      end
      "wrap": begin
        // The frame before the wrap is lost on both lines, and B lags
        for (int n = 0; n < 30; n++) begin
          if (seq[0] == 32'hFFFF_FFFF) begin
            published[0].push_back(seq[0]);
            frame_len[key(0, seq[0])] = 100;
          end else begin
            publish_both(0, seq[0], random_len(), t, t + 45, 1'b1, 1'b1);
          end
          if (n == 16)
            place(1, 0, 32'hFFFF_FFFE, frame_len[key(0, 32'hFFFF_FFFE)], t + 50, 1'b1, 1'b0, 1'b0);
          seq[0]++;
          t += 40 + int'($urandom % 40);
        end
      end
      "far_future": begin
        for (int n = 0; n < 30; n++) begin
          if (n == 10) begin
            published[1].push_back(seq[1]);
            place(0, 1, seq[1], 120, t, 1'b0, 1'b1, 1'b0);
            place(1, 1, seq[1], 120, t + 20, 1'b1, 1'b0, 1'b0);
            t += gap_window * 3;
          end else begin
            publish_both(1, seq[1], random_len(), t, t + 20, 1'b1, 1'b1);
          end
          seq[1]++;
          t += 40 + int'($urandom % 40);
        end
      end
      "long_gap": begin
        // Channel 0 loses a frame on both lines while channel 1 runs at full rate
        for (int n = 0; n < 200; n++) begin
          int len;
          len = 200 + int'($urandom % 1000);
          publish_both(1, seq[1], len, t, t + 10, 1'b1, 1'b1);
          seq[1]++;
          if ((n % 40) == 5) begin
            if (n == 45) begin
              published[0].push_back(seq[0]);
              frame_len[key(0, seq[0])] = 100;
            end else begin
              publish_both(0, seq[0], 64, t + 1, t + 12, 1'b1, 1'b1);
            end
            seq[0]++;
          end
          t += (len + FRAME_OVERHEAD + 7) / 8;
        end
      end
      "full_rate": begin
        // Both lines at full rate, one copy in a hundred bad on a random line
        for (int n = 0; n < 400; n++) begin
          int len;
          int channel;
          bit bad;
          bit bad_line;
          len = 64 + int'($urandom % 1400);
          channel = int'($urandom % NUM_CHANNELS);
          bad = ($urandom % 100) == 0;
          bad_line = 1'($urandom);
          skew = int'($urandom % 40) - 20;
          publish_both(channel, seq[channel], len, t + ((skew > 0) ? skew : 0),
                       t + ((skew < 0) ? -skew : 0), !(bad && !bad_line), !(bad && bad_line));
          seq[channel]++;
          t += (len + FRAME_OVERHEAD + 7) / 8;
        end
      end
      "exhaust": begin
        // A lost frame and a long window: the buffers run out and the gap is declared early
        for (int n = 0; n < 40; n++) begin
          if (n == 3) begin
            published[0].push_back(seq[0]);
            frame_len[key(0, seq[0])] = 100;
          end else begin
            publish_both(0, seq[0], 1400, t, t + 8, 1'b1, 1'b1);
          end
          seq[0]++;
          t += (1400 + FRAME_OVERHEAD + 7) / 8;
        end
      end
      "first_word": begin
        // A's N is live and B has lost it. B's N+1 starts d cycles after N's close in cycle c,
        // its sequence field landing in its first word (lane 0) or its second (lane 4). It starts
        // live only from c+2, and a lane-4 start in c+1 wins at its landing from the buffer.
        for (int d = -2; d <= 3; d++) begin
          for (int lane4 = 0; lane4 < 2; lane4++) begin
            int close;
            published[0].push_back(seq[0]);
            published[0].push_back(seq[0] + 1);
            place(0, 0, seq[0], 300, t, 1'b1, 1'b0, 1'b0);
            close = t + (300 + 3 + 2) / 8 - 1;
            place(1, 0, seq[0] + 1, 200, close + d, 1'b1, 1'b0, lane4 == 1);
            expect_ctx[key(0, seq[0])] = CTX_LIVE_A;
            expect_ctx[key(0, seq[0]+1)] = (d >= 2) ? CTX_LIVE_B : CTX_BUF;
            seq[0] += 2;
            t += 400;
          end
        end
        // B leads by a frame, so A's late copy of N starts in the same cycle as B's N+1, in
        // every pair of start lanes. B's N+1 must start live beside A's duplicate.
        for (int lanes = 0; lanes < 4; lanes++) begin
          int next;
          published[0].push_back(seq[0]);
          published[0].push_back(seq[0] + 1);
          place(1, 0, seq[0], 200, t, 1'b1, 1'b0, lanes[0]);
          next = line_free[1];
          place(1, 0, seq[0] + 1, 200, next, 1'b1, 1'b0, lanes[1]);
          place(0, 0, seq[0], 200, next, 1'b1, 1'b0, lanes[0]);
          expect_ctx[key(0, seq[0])] = CTX_LIVE_B;
          expect_ctx[key(0, seq[0]+1)] = CTX_LIVE_B;
          seq[0] += 2;
          t += 400;
        end
      end
      "first_word_clean": begin
        // Every frame good on both lines in order, one line a fixed 0 to 60 cycles behind, back
        // to back at full rate in either start lane. Every frame must start live.
        int lag_a;
        skew = int'($urandom % 61);
        lag_a = int'($urandom % 2);
        for (int n = 0; n < 150; n++) begin
          int len;
          len = 24 + int'($urandom % 600);
          published[n%2].push_back(seq[n%2]);
          place(0, n % 2, seq[n%2], len, t + ((lag_a == 1) ? skew : 0), 1'b1, 1'b0,
                1'($urandom % 2));
          place(1, n % 2, seq[n%2], len, t + ((lag_a == 1) ? 0 : skew), 1'b1, 1'b0,
                1'($urandom % 2));
          expect_live[key(n % 2, seq[n%2])] = 1'b1;
          seq[n%2]++;
          t += (len + FRAME_OVERHEAD + 7) / 8;
        end
      end
      "overlap", "a12": begin
        // A 1,500-byte frame of one channel on one line, and 10 cycles later the first copy of
        // another channel's next frame on the other line, which must go live at once. In the a12
        // variant the later frame starts in lane 4, so its sequence field lands one word late.
        for (int n = 0; n < 10; n++) begin
          int first;
          int second;
          first = (scenario == "a12") ? 1 : 0;
          second = (scenario == "a12") ? 0 : 1;
          published[first].push_back(seq[first]);
          published[second].push_back(seq[second]);
          place(0, first, seq[first], 1500, t, 1'b1, 1'b0, 1'b0);
          place(1, second, seq[second], 200, t + 10, 1'b1, 1'b0, scenario == "a12");
          place(1, first, seq[first], 1500, t + 260, 1'b1, 1'b0, 1'b0);
          place(0, second, seq[second], 200, t + 300, 1'b1, 1'b0, 1'b0);
          expect_ctx[key(first, seq[first])] = CTX_LIVE_A;
          expect_ctx[key(second, seq[second])] = CTX_LIVE_B;
          seq[first]++;
          seq[second]++;
          t += 600;
        end
      end
      "a12_a13": begin
        // N-1 live on A, N held on B and known good before N-1 ends, A's copy of N lost. N is
        // replayed after N-1 closes, and N+1 lands on A during that replay, so it must wait in
        // the buffer and follow N.
        for (int n = 0; n < 8; n++) begin
          published[0].push_back(seq[0]);
          published[0].push_back(seq[0] + 1);
          published[0].push_back(seq[0] + 2);
          place(0, 0, seq[0], 1400, t, 1'b1, 1'b0, 1'b0);
          place(1, 0, seq[0] + 1, 600, t + 20, 1'b1, 1'b0, n[0]);
          place(0, 0, seq[0] + 2, 300, t + 190, 1'b1, 1'b0, n[1]);
          place(1, 0, seq[0] + 2, 300, t + 450, 1'b1, 1'b0, 1'b0);
          expect_ctx[key(0, seq[0])] = CTX_LIVE_A;
          expect_ctx[key(0, seq[0]+1)] = CTX_BUF;
          expect_ctx[key(0, seq[0]+2)] = CTX_BUF;
          seq[0] += 3;
          t += 700;
        end
      end
      "a14": begin
        // A's copy of N fails, so B's copy is replayed while it still arrives. Its last part is
        // held back until its good verdict has come, while frames of another channel start on A.
        for (int n = 0; n < 10; n++) begin
          published[0].push_back(seq[0]);
          place(0, 0, seq[0], 800, t, 1'b0, 1'b0, 1'b0);
          place(1, 0, seq[0], 800, t + 40, 1'b1, 1'b0, n[0]);
          for (int k = 0; k < 8; k++) begin
            published[1].push_back(seq[1]);
            place(0, 1, seq[1], 80 + 8 * k, t + 120, 1'b1, 1'b0, k[0]);
            place(1, 1, seq[1], 80 + 8 * k, t + 320, 1'b1, 1'b0, 1'b0);
            seq[1]++;
          end
          seq[0]++;
          t += 700;
        end
      end
      "verdict_pair": begin
        // Frames of two channels end in the same cycle on both lines, one good and one bad, A's
        // bad in even rounds and B's in odd ones. The bad one's other copy comes later.
        for (int n = 0; n < 12; n++) begin
          int len;
          len = 100 + int'($urandom % 600);
          published[0].push_back(seq[0]);
          published[1].push_back(seq[1]);
          place(0, 0, seq[0], len, t, n[0], 1'b0, 1'b0);
          place(1, 1, seq[1], len, t, !n[0], 1'b0, 1'b0);
          place(1, 0, seq[0], len, t + 200, 1'b1, 1'b0, 1'b1);
          place(0, 1, seq[1], len, t + 200, 1'b1, 1'b0, 1'b1);
          seq[0]++;
          seq[1]++;
          t += 500;
        end
      end
      "replay_both_live": begin
        // A standby of channel 2 replays while both lines carry long live frames of channels 0 and
        // 1, so the buffer context first gets no room and then all of it
        for (int n = 0; n < 5; n++) begin
          published[2].push_back(seq[2]);
          published[0].push_back(seq[0]);
          published[1].push_back(seq[1]);
          place(0, 2, seq[2], 300, t, 1'b0, 1'b0, 1'b0);
          place(1, 2, seq[2], 300, t + 20, 1'b1, 1'b0, n[0]);
          place(0, 0, seq[0], 1500, t + 40, 1'b1, 1'b0, 1'b0);
          place(1, 1, seq[1], 1500, t + 60, 1'b1, 1'b0, 1'b1);
          place(1, 0, seq[0], 1500, t + 400, 1'b1, 1'b0, 1'b0);
          place(0, 1, seq[1], 1500, t + 450, 1'b1, 1'b0, 1'b0);
          expect_ctx[key(0, seq[0])] = CTX_LIVE_A;
          expect_ctx[key(1, seq[1])] = CTX_LIVE_B;
          expect_ctx[key(2, seq[2])] = CTX_BUF;
          seq[0]++;
          seq[1]++;
          seq[2]++;
          t += 900;
        end
      end
      "ids": begin
        // Two channels at a time, one first on each line, the other copy later, one first copy in
        // four bad, so live frames and replays hold ids together
        for (int n = 0; n < 150; n++) begin
          int first;
          int second;
          int len_a;
          int len_b;
          first = int'($urandom % 3);
          second = (first + 1 + int'($urandom % 2)) % 3;
          len_a = 64 + int'($urandom % 500);
          len_b = 64 + int'($urandom % 500);
          published[first].push_back(seq[first]);
          published[second].push_back(seq[second]);
          place(0, first, seq[first], len_a, t, ($urandom % 4) != 0, 1'b0, 1'($urandom));
          place(1, second, seq[second], len_b, t + int'($urandom % 20), ($urandom % 4) != 0, 1'b0,
                1'($urandom));
          place(1, first, seq[first], len_a, t + 30 + int'($urandom % 40), 1'b1, 1'b0,
                1'($urandom));
          place(0, second, seq[second], len_b, t + 30 + int'($urandom % 40), 1'b1, 1'b0,
                1'($urandom));
          seq[first]++;
          seq[second]++;
          t += (len_a + len_b) / 8 + 20;
        end
      end
      "exhaust_both": begin
        // Channel 0 loses a frame while both lines also carry channel 1, so the buffers fill with
        // channel 0's held frames beside live traffic and the gap is declared early
        for (int n = 0; n < 40; n++) begin
          if (n == 3) begin
            published[0].push_back(seq[0]);
            frame_len[key(0, seq[0])] = 100;
          end else begin
            publish_both(0, seq[0], 1400, t, t + 8, 1'b1, 1'b1);
          end
          seq[0]++;
          publish_both(1, seq[1], 200, t, t + 8, 1'b1, 1'b1);
          seq[1]++;
          t += (1600 + 2 * FRAME_OVERHEAD + 7) / 8;
        end
      end
      "late_verdict": begin
        // B's copies carry bytes past their UDP length, so their verdict comes 30 cycles after
        // their last payload word. A's bad copy makes B's the standby, which is replayed while it
        // arrives and taken whole before its good verdict.
        for (int n = 0; n < 12; n++) begin
          int len;
          len = 100 + int'($urandom % 150);
          published[0].push_back(seq[0]);
          place(0, 0, seq[0], 100, t, 1'b0, 1'b0, 1'b0);
          extra_bytes = 240;
          place(1, 0, seq[0], len, t + 5, 1'b1, 1'b0, n[0]);
          extra_bytes = 0;
          expect_ctx[key(0, seq[0])] = CTX_BUF;
          seq[0]++;
          t += 200;
        end
      end
      "silence_together": begin
        // No traffic: the four silence windows run out in one cycle
      end
      "drops_together": begin
        // One short frame of each channel, channels 2 and 3 later by the lag taken off their
        // second windows
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          published[c].push_back(seq[c]);
          place(c % 2, c, seq[c], 24, REARM_CYCLE + REARM_LAG * (c / 2), 1'b1, 1'b0, 1'b0);
          seq[c]++;
        end
      end
      "silence": begin
        for (int n = 0; n < 20; n++) begin
          publish_both(2, seq[2], random_len(), t, t + 14, 1'b1, 1'b1);
          seq[2]++;
          t += 40 + int'($urandom % 20);
        end
      end
      "reset": begin
        for (int n = 0; n < 40; n++) begin
          if (t >= reset_cycle - 40 && t < reset_cycle + 60) t = reset_cycle + 60;
          if (t >= reset_cycle) phase_two.push_back(seq[0]);
          publish_both(0, seq[0], random_len(), t, t + 11, 1'b1, 1'b1);
          seq[0]++;
          t += 40 + int'($urandom % 20);
          if ((n == 15) && (t < reset_cycle)) t = reset_cycle - 30;
        end
      end
      "tie": begin
        // Both lines land the same number in one cycle, or one cycle apart
        for (int n = 0; n < 60; n++) begin
          int len;
          len  = random_len();
          skew = (n % 3) - 1;
          published[1].push_back(seq[1]);
          place(0, 1, seq[1], len, t + ((skew > 0) ? skew : 0), (n % 7) != 3, 1'b0, seq[1][0]);
          place(1, 1, seq[1], len, t + ((skew < 0) ? -skew : 0), 1'b1, 1'b0, seq[1][0]);
          seq[1]++;
          t += 30 + int'($urandom % 40);
        end
      end
      "cut_start": begin
        // A frame of a channel cut short on one line, then that number and the next two good on
        // the other line only. The line's frame before it is of another channel.
        int round;
        round = 0;
        for (int x = 0; x < 2; x++) begin
          for (int lane4 = 0; lane4 < 2; lane4++) begin
            for (int cut_len = lane4 ? 44 : 40; cut_len <= (lane4 ? 51 : 55); cut_len++) begin
              int c;
              int d;
              c = round % 2;
              d = 2 + round % 2;
              published[d].push_back(seq[d]);
              place(x, d, seq[d], 40 + int'($urandom % 60), t, 1'b1, 1'b0, round[1]);
              place_cut(x, c, seq[c], cut_len, t + 5, lane4[0]);
              for (int n = 0; n < 3; n++) begin
                published[c].push_back(seq[c]);
                place(1 - x, c, seq[c], random_len(), t + 60 + 150 * n, 1'b1, 1'b0, n[0]);
                seq[c]++;
              end
              seq[d]++;
              round++;
              t += 560;
            end
          end
        end
      end
      "judged_at_start": begin
        // Short datagrams whose verdict comes with their sof beat, good or bad, among longer ones,
        // so that they win, wait as standbys and are held ahead
        for (int n = 0; n < 90; n++) begin
          int len;
          len = (((n % 3) == 0) && !n[0]) ? random_len() : 4 + int'($urandom % 7);
          skew = int'($urandom % 40) - 20;
          publish_both(n % 2, seq[n%2], len, ((n % 11) == 5) ? -1 : t + ((skew > 0) ? skew : 0),
                       t + ((skew < 0) ? -skew : 0), (n % 4) != 1, (n % 4) != 3);
          seq[n%2]++;
          t += 20 + int'($urandom % 40);
        end
      end
      default: fail($sformatf("unknown scenario %s", scenario));
    endcase
  endtask

  // Reference outcome: every published number with a good copy, once and in order
  task automatic check_outcome();
    logic [31:0] expected[$];
    int expected_gaps;
    bit missing;
    $display("replay tails checked: %0d", tail_checked);
    if ((scenario == "trailing_standby") && (tail_checked < 8)) begin
      fail($sformatf("only %0d caught-up replay tails checked", tail_checked));
    end
    if (scenario == "reset") begin
      // Frames before the reset form an unbroken run, and every frame after it arrives
      foreach (delivered[0][i]) begin
        if (i < delivered[0].size() - phase_two.size()) begin
          if (delivered[0][i] != start_seq[0] + 32'(i))
            fail("frames before the reset out of order");
        end else if (delivered[0][i] != phase_two[i-(delivered[0].size()-phase_two.size())]) begin
          fail($sformatf("frame %0d after the reset is %08x", i, delivered[0][i]));
        end
      end
      if (delivered[0].size() < phase_two.size()) fail("frames lost after the reset");
      $display("channel 0: %0d frames delivered, %0d after the reset", delivered[0].size(),
               phase_two.size());
      return;
    end
    if (lossy) begin
      // Frames may be lost to a full buffer, never duplicated or reordered
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        for (int i = 1; i < delivered[c].size(); i++) begin
          logic [31:0] step;
          step = delivered[c][i] - delivered[c][i-1];
          if ((step == 0) || step[31]) fail($sformatf("channel %0d frame %0d out of order", c, i));
        end
        foreach (delivered[c][i]) begin
          if (!good_copy.exists(key(c, delivered[c][i])))
            fail("delivered a frame with no good copy");
        end
        $display("channel %0d: %0d frames delivered, %0d gaps", c, delivered[c].size(),
                 gap_events[c]);
      end
      if (early_gap_events == 0) fail("no gap was declared early");
      return;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      expected.delete();
      expected_gaps = 0;
      missing = 1'b0;
      for (int i = 0; i < published[c].size(); i++) begin
        if (good_copy.exists(key(c, published[c][i]))) begin
          expected.push_back(published[c][i]);
          if (missing) expected_gaps++;
          missing = 1'b0;
        end else begin
          missing = 1'b1;
        end
      end
      if (delivered[c].size() != expected.size()) begin
        fail($sformatf(
             "channel %0d delivered %0d frames, expected %0d",
             c,
             delivered[c].size(),
             expected.size()
             ));
      end
      foreach (expected[i]) begin
        if ((i < delivered[c].size()) && (delivered[c][i] != expected[i])) begin
          fail($sformatf(
               "channel %0d frame %0d is %08x, expected %08x", c, i, delivered[c][i], expected[i]));
          break;
        end
      end
      if (gap_events[c] != expected_gaps) begin
        fail($sformatf(
             "channel %0d raised %0d gap events, expected %0d", c, gap_events[c], expected_gaps));
      end
      $display("channel %0d: %0d frames delivered, %0d gaps", c, delivered[c].size(),
               gap_events[c]);
    end
    if ((dropped_events == 0) && (bad_events != bad_copies)) begin
      fail($sformatf("%0d bad-frame events for %0d bad copies", bad_events, bad_copies));
    end
  endtask

  initial begin
    logic [31:0] rdata;
    running = 1'b0;
    failures = 0;
    bad_copies = 0;
    line_bad_copies = '{0, 0};
    last_cycle = 0;
    line_free[0] = 0;
    line_free[1] = 0;
    host_req = '0;
    replay_backpressure = 1'b0;
    hold_tail = 1'b0;
    verdict_pairs = 0;
    three_ids = 0;
    buffer_starved = 0;
    buffer_full_width = 0;
    pending_open_tail = 0;
    buffer_starts = 0;
    extra_bytes = 0;
    late_good = 0;
    for (int l = 0; l < 2; l++) begin
      for (int t = 0; t < int'(MAX_CYCLES); t++) begin
        sched_beat[l][t] = '0;
        sched_seq[l][t] = '0;
        sched_verdict[l][t] = '0;
        sched_start[l][t] = 1'b0;
      end
    end
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "skew";
    gap_window = 400;
    for (int c = 0; c < NUM_CHANNELS; c++) start_seq[c] = 32'd1000 * 32'(c + 1);
    if (scenario == "wrap") start_seq[0] = 32'hFFFF_FFF0;
    if (scenario == "long_gap") gap_window = 3000;
    if ((scenario == "backpressure") || (scenario == "trailing_backpressure")) begin
      replay_backpressure = 1'b1;
    end
    lossy = (scenario == "exhaust") || (scenario == "exhaust_both");
    hold_tail = scenario == "a14";
    events_held = scenario == "drops_together";
    gap_never = (scenario == "trailing_standby") || (scenario == "trailing_backpressure");
    if (lossy) gap_window = 20000;
    silence_window = (scenario == "silence") ? 500 : 0;
    reset_cycle = (scenario == "reset") ? 900 : -1;
    build_scenario();

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      host_access(1'b1, 16'h0104 + 16'(c * 32), start_seq[c], rdata);
      host_access(1'b1, 16'h0108 + 16'(c * 32), 32'(gap_window), rdata);
      host_access(1'b0, 16'h0104 + 16'(c * 32), 32'd0, rdata);
      if (rdata != start_seq[c]) fail("expected number does not read back");
    end
    host_access(1'b1, 16'h014C, 32'(silence_window), rdata);
    if ((scenario == "silence_together") || (scenario == "drops_together")) begin
      int first_write;
      // Each later window is shorter by the cycles since the first write
      running = 1'b1;
      @(posedge clk);
      first_write = cycle;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        host_access(1'b1, 16'h010C + 16'(c * 32), 32'd600 - 32'(cycle - first_write), rdata);
      end
    end
    running = 1'b1;
    while (cycle < last_cycle + gap_window + 2000) begin
      @(posedge clk);
      if ((scenario == "drops_together") && (cycle == REARM_CYCLE - 300)) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          host_access(1'b1, 16'h010C + 16'(c * 32), 32'(SECOND_WINDOW - REARM_LAG * (c / 2)),
                      rdata);
        end
      end
      if ((reset_cycle > 0) && (cycle == reset_cycle)) begin
        // Reset in mid-frame, then a host access in the first cycle after it
        #0.5 rst_n = 1'b0;
        repeat (3) @(posedge clk);
        #0.5 rst_n = 1'b1;
        host_access(1'b0, 16'h0104, 32'd0, rdata);
        if (rdata != 32'd0) fail("expected number not cleared by reset");
        host_access(1'b1, 16'h0104, phase_two[0], rdata);
        host_access(1'b1, 16'h0108, 32'(gap_window), rdata);
      end
      if (cycle > int'(MAX_CYCLES) - 2) begin
        $fatal(1, "FAIL watchdog: test did not finish");
      end
    end
    check_outcome();

    // Every held frame must have been released, and no buffer ran out
    host_access(1'b0, 16'h0010, 32'd0, rdata);
    if (rdata != {16'(REPLAY_BYTES / 256), 16'(REPLAY_BYTES / 256)}) begin
      fail($sformatf("replay buffers not empty at the end: free pages %08x", rdata));
    end
    if (scenario != "reset") begin
      for (int l = 0; l < 2; l++) begin
        host_access(1'b0, 16'(4 * l), 32'd0, rdata);
        if (rdata != 32'(line_bad_copies[l])) begin
          fail($sformatf("LINE_BAD of line %0d reads %0d for %0d bad copies", l, rdata,
                         line_bad_copies[l]));
        end
      end
      for (int l = 0; l < 2; l++) begin
        if (cut_expect[l].size() != 0) fail("cut frames without their bad-frame event");
      end
    end
    host_access(1'b0, 16'h0008, 32'd0, rdata);
    if (lossy ? (rdata == '0) : (rdata != '0)) begin
      fail($sformatf("line A buffer ran out %0d times", rdata));
    end
    host_access(1'b0, 16'h000C, 32'd0, rdata);
    if (!lossy && (rdata != '0)) fail($sformatf("line B buffer ran out %0d times", rdata));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      host_access(1'b0, 16'h0110 + 16'(c * 32), 32'd0, rdata);
      if (rdata[2:1] != 2'b00) fail($sformatf("channel %0d still busy or in a gap", c));
    end

    // The error pulses add up to the channel counters
    begin
      int duplicates;
      int gaps;
      int replays;
      duplicates = 0;
      gaps = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        host_access(1'b0, 16'h0114 + 16'(c * 32), 32'd0, rdata);
        duplicates += rdata;
        host_access(1'b0, 16'h0118 + 16'(c * 32), 32'd0, rdata);
        gaps += rdata;
      end
      if (stat_duplicates != duplicates) begin
        fail($sformatf("%0d duplicate pulses for %0d duplicates", stat_duplicates, duplicates));
      end
      if (stat_gaps != gaps) fail($sformatf("%0d gap pulses for %0d gaps", stat_gaps, gaps));
      // Every replay shown is counted once and raises one event
      replays = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        host_access(1'b0, 16'h011C + 16'(c * 32), 32'd0, rdata);
        replays += rdata;
      end
      if (replays != buffer_starts) begin
        fail($sformatf("%0d replays counted for %0d shown", replays, buffer_starts));
      end
      if ((dropped_events == 0) && (replay_events != buffer_starts)) begin
        fail($sformatf("%0d replay events for %0d replays shown", replay_events, buffer_starts));
      end
      if (stat_stale != stale_rises) begin
        fail($sformatf("%0d stale pulses for %0d stale markings", stat_stale, stale_rises));
      end
      $display("%0d duplicates, %0d gaps, %0d stale markings", duplicates, gaps, stale_rises);
    end

    // Silence marks the channel stale until the host clears it
    if (scenario == "silence") begin
      if (stale_events[2] != 1) fail($sformatf("%0d stale events on channel 2", stale_events[2]));
      host_access(1'b0, 16'h0150, 32'd0, rdata);
      if (rdata[0] != 1'b1) fail("channel 2 not stale after its silence window");
      host_access(1'b1, 16'h0150, 32'd1, rdata);
      host_access(1'b0, 16'h0150, 32'd0, rdata);
      if (rdata[0] != 1'b0) fail("stale not cleared by the host");
      host_expect_error(1'b0, 16'h0014);
      host_expect_error(1'b1, 16'h0000);
      host_expect_error(1'b1, 16'h0114);
      host_expect_error(1'b0, 16'h0180);
      host_access(1'b1, 16'h0100, 32'd1, rdata);
      host_access(1'b0, 16'h0100, 32'd0, rdata);
      if ((rdata != 32'd1) || !status[0].verify_mode) fail("verify mode not set");
    end
    // Four stale markings in one cycle leave as four error pulses
    if (scenario == "silence_together") begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (stale_events[c] != 1) fail($sformatf("%0d stale events on channel %0d", stale_events[c], c));
        if (stale_rise_cycle[c] != stale_rise_cycle[0]) fail("silence windows ran out apart");
      end
      if (stale_rises != NUM_CHANNELS) fail($sformatf("%0d stale markings", stale_rises));
    end
    if (scenario == "drops_together") check_drops_together();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ((scenario != "silence" || c != 2) && (scenario != "silence_together")
          && (scenario != "drops_together") && (stale_events[c] != 0))
        fail("unexpected stale event");
    end
    // Directed expectations of the shared stream
    foreach (expect_live[k]) begin
      if (!delivered_ctx.exists(k)) fail($sformatf("frame %09x not delivered", k));
      else if (delivered_ctx[k] == CTX_BUF) fail($sformatf("frame %09x not live", k));
    end
    foreach (expect_ctx[k]) begin
      if (!delivered_ctx.exists(k)) fail($sformatf("frame %09x not delivered", k));
      else if (delivered_ctx[k] != expect_ctx[k]) begin
        fail($sformatf("frame %09x on context %0d, expected %0d", k, delivered_ctx[k], expect_ctx[k]));
      end
    end
    if ((scenario == "verdict_pair") && (verdict_pairs < 12)) begin
      fail($sformatf("%0d cycles with a good and a bad verdict", verdict_pairs));
    end
    if ((scenario == "replay_both_live") && ((buffer_starved == 0) || (buffer_full_width == 0))) begin
      fail($sformatf("buffer context starved %0d cycles, then %0d full parts", buffer_starved,
                     buffer_full_width));
    end
    if ((scenario == "a14") && (pending_open_tail == 0)) fail("no live start beside a held tail");
    if ((scenario == "late_verdict") && (late_good == 0)) fail("no replay verdict after its last part");
    if (((scenario == "ids") || (scenario == "replay_both_live")) && (three_ids == 0)) begin
      fail("never three ids held");
    end
    $display("%0d frames live, %0d replayed, %0d replay events, %0d bad copies", live_frames,
             replay_frames, replay_events, bad_copies);
    $display("%0d verdict pairs, %0d cycles with three ids, %0d starved, %0d held tails",
             verdict_pairs, three_ids, buffer_starved, pending_open_tail);
    if (failures == 0) begin
      $display("PASS tbt_line_arb %s", scenario);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL tbt_line_arb %s: %0d checks failed", scenario, failures);
    end
  end

endmodule
