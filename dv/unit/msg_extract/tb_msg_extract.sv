// Message extractor testbench: plays each context's generated beats side by side,
// shows the verdicts and the book's hold, and checks every price token, size token,
// event, ready and counter against a cycle model of the merge and skid rules
module tb_msg_extract;
  import tbt_pkg::*;

  localparam int unsigned MAX_BEATS = 8192;
  localparam int unsigned MAX_TOKENS = 4096;
  localparam int unsigned MAX_VERDICTS = 1024;
  localparam int unsigned MAX_EVENTS = 256;
  localparam int unsigned CFG_WORDS = 77;
  localparam int unsigned WAIT_DEPTH = 8;
  localparam int unsigned SKID_READY_LIMIT = 4;
  localparam int unsigned HOLD_LOST_LIMIT = 2;
  localparam int unsigned DRAIN = 40;

  logic clk;
  logic rst_n;
  tbt_host_req_t host_req;
  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  logic evt_ready;
  logic evt_drop;
  logic [STAMP_W-1:0] time_all_cycle;
  tbt_verdict_t verdict;
  tbt_mrg_beat_t beat;
  logic ready;
  tbt_msg_token_t token;
  tbt_size_token_t size;
  tbt_seq_cfg_t seq_cfg;
  logic book_hold;

  tbt_msg_extract #(
      .NUM_TEMPLATES  (NUM_TEMPLATES),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_req       (host_req),
      .host_rsp       (host_rsp),
      .evt            (evt),
      .evt_valid      (evt_valid),
      .evt_ready      (evt_ready),
      .evt_drop       (evt_drop),
      .time_all_cycle (time_all_cycle),
      .arb_all_verdict(verdict),
      .arb_ext_beat   (beat),
      .ext_arb_ready  (ready),
      .ext_book_token (token),
      .ext_book_size  (size),
      .book_ext_hold  (book_hold),
      .ext_mac_seq_cfg(seq_cfg)
  );

  initial begin
    clk = 1'b0;
    forever #1.28 clk = !clk;
  end

  logic [183:0] beats[MAX_BEATS];
  logic [127:0] tokens[MAX_TOKENS];
  logic [191:0] sizes[MAX_TOKENS];
  logic [31:0] verdicts[MAX_VERDICTS];
  logic [95:0] events[MAX_EVENTS];
  logic [31:0] config_words[CFG_WORDS];
  string case_name;
  int errors;

  int num_beats;
  int num_tokens;
  int num_sizes;
  int num_verdicts;
  int num_events;
  bit evt_stall;
  bit buffer_full_rate;
  bit fields_last;
  int drops_seen;

  // Host accesses of a modelled book that keeps the budget: one waits at a time, from a
  // random cycle at least hold_gap cycles after the last one was served. It raises the hold
  // while its stretch has a lost cycle left (two for a commit's table read) and takes the
  // first cycle without a token, and otherwise waits with the hold clear for the stretch to
  // end. With hold_pairs every access is a commit whose refresh comes pair_gap cycles after
  // the table read, so with pair_gap 0 the hold stays set across the host's cycle.
  int hold_rate;
  int hold_gap;
  int hold_need;
  bit hold_when_live;
  bit hold_pairs;
  int pair_gap;

  // Per beat: cycle it was taken, its tokens and its verdict
  int accept_cycle[MAX_BEATS];
  int beat_first_token[MAX_BEATS];
  int beat_tokens[MAX_BEATS];
  int beat_first_size[MAX_BEATS];
  int beat_sizes[MAX_BEATS];
  int beat_verdict[MAX_BEATS];
  int ctx_beat_list[3][$];

  // Model state of every token
  bit tok_alive[MAX_TOKENS];
  bit tok_open[MAX_TOKENS];
  bit tok_shown[MAX_TOKENS];
  bit tok_live[MAX_TOKENS];
  bit size_alive[MAX_TOKENS];
  bit size_open[MAX_TOKENS];

  // Results
  int shown_tokens;
  int shown_sizes;
  int dropped_tokens;
  int dropped_sizes;
  int waited_tokens;
  int early_tokens;
  int on_time_tokens;
  int late_tokens;
  int ready_low;
  int model_evt_drops;
  int host_served;
  int held_live_ctx;
  int held_buffer;
  int live_after_hold;
  int early_after_hold;
  int longest_hold;
  int waiting_after_host;
  int host_without_hold;
  int stretches_at_limit;
  int deepest_queue[3];

  // Drop pulses, wherever they fall
  always @(posedge clk) begin
    if (rst_n && evt_drop) drops_seen++;
  end

  // Deepest wait queue of each context, reported beside the results
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < 3; c++) begin
        if (int'(dut.wait_count[c]) > deepest_queue[c]) deepest_queue[c] = int'(dut.wait_count[c]);
      end
    end
  end

  // Watchdog
  initial begin
    repeat (40 * MAX_BEATS) @(posedge clk);
    $fatal(1, "FAIL watchdog: test did not finish");
  end

  task automatic host_access(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output logic error);
    @(negedge clk);
    host_req.valid = 1'b1;
    host_req.write = write;
    host_req.addr  = addr;
    host_req.wdata = wdata;
    do @(negedge clk); while (!host_rsp.ready);
    rdata = host_rsp.rdata;
    error = host_rsp.error;
    host_req = '0;
  endtask

  task automatic host_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic error;
    host_access(1'b1, addr, wdata, rdata, error);
    if (error) begin
      $display("FAIL host write 0x%04x answered with an error", addr);
      errors++;
    end
  endtask

  task automatic host_expect(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] rdata;
    logic error;
    host_access(1'b0, addr, 32'd0, rdata, error);
    if (error || (rdata !== value)) begin
      $display("FAIL %s: read 0x%08x (error %0d), expected 0x%08x", what, rdata, error, value);
      errors++;
    end
  endtask

  task automatic configure();
    logic [31:0] rdata;
    logic error;
    host_write(16'h0000, config_words[0]);
    host_write(16'h0004, config_words[1]);
    // With fields_last, the templates are committed under a type offset past every price, so
    // that only the MSG_FIELDS write after them can make them qualify
    host_write(16'h0008, fields_last ? {config_words[2][31:22], 6'h3F, config_words[2][15:0]}
                                     : config_words[2]);
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int k = 0; k < 4; k++) host_write(16'h0010 + 16'(4 * k), config_words[3+4*t+k]);
      host_write(16'h0020, 32'(t));
    end
    if (fields_last) host_write(16'h0008, config_words[2]);
    for (int t = 0; t < NUM_TEMPLATES; t++) begin
      for (int k = 0; k < 4; k++) begin
        host_expect(16'h0100 + 16'(16 * t + 4 * k), config_words[3+4*t+k], $sformatf(
                    "template %0d", t));
      end
    end
    host_access(1'b0, 16'h0800, 32'd0, rdata, error);
    if (!error) begin
      $display("FAIL read of an unmapped address answered without error");
      errors++;
    end
    if ({seq_cfg.big_endian, seq_cfg.width, seq_cfg.offset} != config_words[1][12:0]) begin
      $display("FAIL sequence field to the MACs is %0h", seq_cfg);
      errors++;
    end
  endtask

  // Record fields
  function automatic int tok_beat(int i);
    return int'(tokens[i][111:96]);
  endfunction
  function automatic int tok_ctx(int i);
    return int'(tokens[i][90:89]);
  endfunction
  function automatic bit tok_qualify(int i);
    return tokens[i][87];
  endfunction
  function automatic int tok_decide(int i);
    return accept_cycle[tok_beat(i)] + 2;
  endfunction
  function automatic int size_beat(int i);
    return int'(sizes[i][111:96]);
  endfunction
  function automatic int size_ctx(int i);
    return int'(sizes[i][85:84]);
  endfunction

  function automatic bit token_matches(int i, tbt_msg_token_t t, bit early);
    logic [127:0] e;
    bit ok;
    e  = tokens[i];
    ok = t.valid && (t.kind == tbt_token_kind_e'(e[85:84])) && (t.replay == e[82])
        && (t.channel == e[81:80]) && (t.epoch == e[79:78]) && (t.template_id == e[77:74])
        && (t.instrument == e[73:64]) && ({t.bid_price, t.ask_price} == e[63:0])
        && (t.ctx == CTX_W'(tok_ctx(i))) && (t.open == tok_open[i]) && (t.early == early)
        && (t.stamp == STAMP_W'(accept_cycle[tok_beat(i)] - int'(LAT_RX_MAC + LAT_LINE_ARB)));
    if (e[86] && (t.side != tbt_side_e'(e[83]))) ok = 0;
    return ok;
  endfunction

  function automatic bit size_matches(int i, tbt_size_token_t t);
    logic [191:0] e;
    e = sizes[i];
    return t.valid && (t.ask_valid == e[83]) && (t.bid_valid == e[82]) && (t.channel == e[81:80])
        && (t.epoch == e[79:78]) && (t.instrument == e[73:64]) && (t.open == size_open[i])
        && (!e[82] || (t.bid_size == e[63:32])) && (!e[83] || (t.ask_size == e[31:0]))
        && ({t.bid_price, t.ask_price} == e[191:128]);
  endfunction

  function automatic bit dropped_by(bit alive, bit open, int epoch, tbt_verdict_t v);
    return alive && open && v.bad[epoch];
  endfunction

  // Beats in, tokens and events out, each cycle at the falling edge. With stop above 0 the
  // run ends in that cycle, whatever is still in flight.
  task automatic run_stream(input int stop);
    int cycle;
    int next_pos[3];
    int wait_left[3];
    int hold_until[3];
    bit taken_buf[$];
    int verdict_at[int];
    int inflight[$];
    int pending[3][$];
    int m_slot;
    int size_inflight[$];
    int size_list[$];
    int size_slot;
    int next_event;
    int evt_rec[3];
    bit evt_rec_valid[3];
    int events_done;
    int idle_cycles;
    bit hold_q;
    bit kept_before;
    bit host_before;
    bit host_waiting;
    bit host_hold;
    bit host_commit;
    int refresh_at;
    int host_after;
    int hold_run;
    int lost_count;
    bit book_kept;
    bit book_bad_last;
    int book_lost;

    for (int i = 0; i < MAX_BEATS; i++) accept_cycle[i] = -1;
    for (int c = 0; c < 3; c++) begin
      next_pos[c] = 0;
      hold_until[c] = 0;
      wait_left[c] = (ctx_beat_list[c].size() > 0) ? int'(beats[ctx_beat_list[c][0]][177:170]) : 0;
      pending[c].delete();
      evt_rec_valid[c] = 0;
    end
    for (int i = 0; i < num_tokens; i++) begin
      tok_alive[i] = 1;
      tok_shown[i] = 0;
      tok_live[i]  = 0;
    end
    for (int i = 0; i < num_sizes; i++) size_alive[i] = 1;
    taken_buf = {0, 0};
    m_slot = -1;
    size_slot = -1;
    next_event = 0;
    events_done = 0;
    cycle = 0;
    idle_cycles = 0;
    hold_q = 0;
    kept_before = 0;
    host_before = 0;
    host_waiting = 0;
    host_hold = 0;
    host_commit = 0;
    refresh_at = -1;
    host_after = 0;
    hold_run = 0;
    lost_count = 0;
    book_kept = 0;
    book_bad_last = 0;
    book_lost = 0;

    while (idle_cycles < 8) begin
      tbt_verdict_t v;
      int busy;
      int drive_lanes;
      int decided[3][$];
      bit live[2];
      bit early;
      int expect_token;
      int next_token;
      int buf_queue;
      bit expect_ready;
      bit next_live;

      @(negedge clk);
      if (stop > 0 && cycle == stop) begin
        book_hold = 1'b0;
        return;
      end
      time_all_cycle = STAMP_W'(cycle);
      book_hold = hold_q;
      hold_run = hold_q ? hold_run + 1 : 0;
      if (hold_run > longest_hold) longest_hold = hold_run;
      if (cycle > 30 * MAX_BEATS) begin
        $fatal(1, "FAIL stream stalled in cycle %0d", cycle);
      end

      // Ready from the state at the start of the cycle
      buf_queue = pending[CTX_BUF].size();
      if (m_slot >= 0 && tok_ctx(m_slot) == CTX_BUF) buf_queue--;
      expect_ready = (buf_queue + 2 * int'(taken_buf[$]) + 2 * int'(taken_buf[$-1]) + 2 <= WAIT_DEPTH)
          && (size_list.size() <= SKID_READY_LIMIT);
      if (ready !== expect_ready) begin
        $display("FAIL cycle %0d ready %0d, expected %0d (buffer queue %0d, skid %0d)", cycle, ready,
                 expect_ready, buf_queue, size_list.size());
        errors++;
      end
      ready_low += int'(!ready);

      // Beats of each context, the buffer in the lanes the live contexts leave
      beat = '0;
      drive_lanes = MRG_BYTES;
      taken_buf.push_back(0);
      for (int c = 0; c < 3; c++) begin
        int b;
        logic [183:0] r;
        int top_lane;
        if (next_pos[c] >= ctx_beat_list[c].size()) continue;
        b = ctx_beat_list[c][next_pos[c]];
        r = beats[b];
        if (wait_left[c] > 0) begin
          wait_left[c]--;
          continue;
        end
        if (r[166] && cycle < hold_until[c]) continue;
        top_lane = 0;
        for (int l = 0; l < MRG_BYTES; l++) if (r[128+l]) top_lane = l + 1;
        if (c == CTX_BUF && top_lane > drive_lanes && !buffer_full_rate) continue;
        beat[c].valid = 1'b1;
        beat[c].open = r[167];
        beat[c].sof = r[166];
        beat[c].eof = r[165];
        beat[c].replay = r[164];
        beat[c].channel = r[163:162];
        beat[c].epoch = r[161:160];
        beat[c].offset = r[159:144];
        beat[c].keep = r[143:128];
        beat[c].data = r[127:0];
        if (c != CTX_BUF) drive_lanes -= 8;
        if (c != CTX_BUF || ready) begin
          accept_cycle[b] = cycle;
          if (c == CTX_BUF) taken_buf[$] = 1;
          for (int k = 0; k < beat_tokens[b]; k++) begin
            inflight.push_back(beat_first_token[b] + k);
            tok_open[beat_first_token[b]+k] = r[167];
          end
          for (int k = 0; k < beat_sizes[b]; k++) begin
            size_inflight.push_back(beat_first_size[b] + k);
            size_open[beat_first_size[b]+k] = r[167];
          end
          if (beat_verdict[b] >= 0) begin
            logic [31:0] w;
            int at;
            w  = verdicts[beat_verdict[b]];
            at = cycle + int'(w[15:8]);
            verdict_at[at] = (verdict_at.exists(at) ? verdict_at[at] : 0) | int'(w[7:0]);
            hold_until[c] = at + 1;
          end
          next_pos[c]++;
          if (next_pos[c] < ctx_beat_list[c].size()) begin
            wait_left[c] = int'(beats[ctx_beat_list[c][next_pos[c]]][177:170]);
          end
        end
      end

      // Verdict of this cycle
      v = '0;
      if (verdict_at.exists(cycle)) begin
        v = tbt_verdict_t'(verdict_at[cycle]);
        verdict_at.delete(cycle);
      end
      verdict = v;

      // Price tokens decided now, in context and message order
      for (int n = 0; n < inflight.size(); n++) begin
        int i;
        i = inflight[n];
        if (tok_decide(i) == cycle) begin
          if (tok_alive[i]) decided[tok_ctx(i)].push_back(i);
          inflight.delete(n);
          n--;
        end
      end
      for (int c = 0; c < 2; c++) begin
        live[c] = (decided[c].size() > 0) && tok_qualify(decided[c][0]) && (pending[c].size() == 0);
      end
      early = live[0] && live[1];
      for (int c = 0; c < 2; c++) if (live[c]) tok_live[decided[c][0]] = 1;
      expect_token = early ? decided[0][0] : m_slot;

      // Shown now
      if (expect_token < 0) begin
        if (token.valid) begin
          $display("FAIL cycle %0d unexpected token (ctx %0d instrument %0d)", cycle, token.ctx,
                   token.instrument);
          errors++;
        end
      end else begin
        int lat;
        if (!token_matches(expect_token, token, early)) begin
          $display(
              "FAIL cycle %0d token %0d: valid %0d kind %0d side %0d early %0d ctx %0d tpl %0d inst %0d epoch %0d open %0d prices %08x %08x stamp %0d",
              cycle, expect_token, token.valid, token.kind, token.side, token.early, token.ctx,
              token.template_id, token.instrument, token.epoch, token.open, token.bid_price,
              token.ask_price, token.stamp);
          $display("     expected %032x open %0d early %0d beat taken in %0d", tokens[expect_token],
                   tok_open[expect_token], early, accept_cycle[tok_beat(expect_token)]);
          errors++;
        end
        lat = cycle - accept_cycle[tok_beat(expect_token)];
        // A hold can keep a qualifying token behind a waiting one, but never moves a live one
        if ((tokens[expect_token][88] && hold_rate == 0) || tok_live[expect_token]) begin
          if (lat != (early ? 2 : 3)) begin
            $display("FAIL cycle %0d token %0d of a qualifying template shown %0d cycles after its beat",
                     cycle, expect_token, lat);
            errors++;
          end
          on_time_tokens++;
        end
        if (lat > 3) late_tokens++;
        early_tokens += int'(early);
        if (kept_before) begin
          if (early) early_after_hold++;
          else live_after_hold++;
        end
        if (host_before && !tok_live[expect_token]) waiting_after_host++;
        shown_tokens++;
        tok_shown[expect_token] = 1;
        if (!early) void'(pending[tok_ctx(expect_token)].pop_front());
      end

      // A stretch of waiting tokens ends when the queues are empty
      begin
        int queued;
        queued = 0;
        for (int c = 0; c < 3; c++) queued += pending[c].size();
        if (queued == 0) lost_count = 0;
      end

      // Decided tokens wait until shown, then the token for the next cycle
      for (int c = 0; c < 3; c++) begin
        for (int k = 0; k < decided[c].size(); k++) begin
          if (!(early && c == 0 && k == 0)) pending[c].push_back(decided[c][k]);
          if (!(c < 2 && k == 0 && live[c])) waited_tokens++;
        end
      end
      next_token = -1;
      next_live = 0;
      if (live[1]) begin
        next_token = decided[1][0];
        next_live  = 1;
      end else if (live[0]) begin
        next_token = decided[0][0];
        next_live  = 1;
      end else begin
        bit early_next;
        early_next = 1;
        for (int c = 0; c < 2; c++) begin
          int first;
          bit empty_next;
          first = -1;
          foreach (inflight[n]) begin
            int i;
            i = inflight[n];
            if (first < 0 && tok_ctx(i) == c && tok_decide(i) == cycle + 1
                && tok_alive[i] && !dropped_by(1, tok_open[i], int'(tokens[i][79:78]), v)) begin
              first = i;
            end
          end
          empty_next = 1;
          foreach (pending[c][n]) begin
            int i;
            i = pending[c][n];
            if (!dropped_by(1, tok_open[i], int'(tokens[i][79:78]), v)) empty_next = 0;
          end
          if (!(first >= 0 && tok_qualify(first) && empty_next)) early_next = 0;
        end
        if (!early_next) begin
          for (int c = 0; c < 3; c++) begin
            if (pending[c].size() > 0) begin
              int i;
              i = pending[c][0];
              if (next_token < 0 || tok_decide(i) < tok_decide(next_token)) next_token = i;
            end
          end
        end
      end

      // A token shown under the hold keeps the merge register for a live token
      if (hold_q && expect_token >= 0 && next_token >= 0 && !next_live) begin
        if (tok_ctx(next_token) == CTX_BUF) held_buffer++;
        else held_live_ctx++;
        next_token = -1;
        lost_count++;
        if (lost_count > HOLD_LOST_LIMIT) begin
          $display("FAIL cycle %0d holds took %0d cycles from one stretch of waiting tokens", cycle,
                   lost_count);
          errors++;
        end
      end

      // Verdict on every token held
      foreach (inflight[n]) begin
        int i;
        i = inflight[n];
        if (dropped_by(tok_alive[i], tok_open[i], int'(tokens[i][79:78]), v)) begin
          tok_alive[i] = 0;
          dropped_tokens++;
        end
        if (v.good[tokens[i][79:78]]) tok_open[i] = 0;
      end
      for (int c = 0; c < 3; c++) begin
        for (int n = 0; n < pending[c].size(); n++) begin
          int i;
          i = pending[c][n];
          if (dropped_by(1, tok_open[i], int'(tokens[i][79:78]), v)) begin
            tok_alive[i] = 0;
            dropped_tokens++;
            pending[c].delete(n);
            n--;
          end else if (v.good[tokens[i][79:78]]) begin
            tok_open[i] = 0;
          end
        end
      end
      m_slot = (next_token >= 0 && tok_alive[next_token]) ? next_token : -1;

      // Size tokens: shown now, decided now, then one leaves the skid
      if (size_slot < 0) begin
        if (size.valid) begin
          $display("FAIL cycle %0d unexpected size token (instrument %0d)", cycle, size.instrument);
          errors++;
        end
      end else begin
        if (!size_matches(size_slot, size)) begin
          $display(
              "FAIL cycle %0d size token %0d: valid %0d bid %0d %08x ask %0d %08x inst %0d epoch %0d open %0d",
              cycle, size_slot, size.valid, size.bid_valid, size.bid_size, size.ask_valid,
              size.ask_size, size.instrument, size.epoch, size.open);
          $display("     expected %032x open %0d", sizes[size_slot], size_open[size_slot]);
          errors++;
        end
        shown_sizes++;
      end
      for (int ctx = 0; ctx < 3; ctx++) begin
        for (int n = 0; n < size_inflight.size(); n++) begin
          int i;
          i = size_inflight[n];
          if (size_ctx(i) == ctx && accept_cycle[size_beat(i)] + 2 == cycle) begin
            if (size_alive[i]) size_list.push_back(i);
            size_inflight.delete(n);
            n--;
          end
        end
      end
      size_slot = (size_list.size() > 0) ? size_list.pop_front() : -1;
      foreach (size_inflight[n]) begin
        int i;
        i = size_inflight[n];
        if (dropped_by(size_alive[i], size_open[i], int'(sizes[i][79:78]), v)) begin
          size_alive[i] = 0;
          dropped_sizes++;
        end
        if (v.good[sizes[i][79:78]]) size_open[i] = 0;
      end
      foreach (size_list[n]) begin
        int i;
        i = size_list[n];
        if (dropped_by(size_alive[i], size_open[i], int'(sizes[i][79:78]), v)) begin
          size_alive[i] = 0;
          dropped_sizes++;
        end
        if (v.good[sizes[i][79:78]]) size_open[i] = 0;
      end
      if (size_slot >= 0) begin
        if (dropped_by(size_alive[size_slot], size_open[size_slot], int'(sizes[size_slot][79:78]), v)) begin
          size_alive[size_slot] = 0;
          dropped_sizes++;
        end
        if (v.good[sizes[size_slot][79:78]]) size_open[size_slot] = 0;
        if (!size_alive[size_slot]) size_slot = -1;
      end

      // Events: one record per context, the lowest context shown first
      if (!evt_stall) begin
        int pick;
        pick = -1;
        for (int c = 2; c >= 0; c--) if (evt_rec_valid[c]) pick = c;
        if (evt_valid !== (pick >= 0)) begin
          $display("FAIL cycle %0d event valid %0d, expected %0d", cycle, evt_valid, pick >= 0);
          errors++;
        end
        if (pick >= 0) begin
          logic [95:0] e;
          e = events[evt_rec[pick]];
          if (evt.code != tbt_evt_code_e'(e[71:64]) || evt.unit != UNIT_EXTRACT
              || evt.id != e[63:48] || evt.aux != e[47:16] || evt.data0 != 64'(e[15:0])) begin
            $display("FAIL cycle %0d event %0d: code %02x id %04x aux %08x data0 %0h", cycle,
                     evt_rec[pick], evt.code, evt.id, evt.aux, evt.data0);
            $display("     expected %024x", e);
            errors++;
          end
          evt_rec_valid[pick] = 0;
          events_done++;
        end
      end
      for (int n = 0; n < num_events; n++) begin
        int c;
        c = int'(events[n][89:88]);
        if (accept_cycle[int'(events[n][87:72])] == cycle - 1 && accept_cycle[int'(events[n][87:72])] >= 0) begin
          if (evt_rec_valid[c]) begin
            model_evt_drops++;
            events_done++;
          end else begin
            evt_rec[c] = n;
            evt_rec_valid[c] = 1;
          end
        end
      end

      // The book's budget. A cycle is lost when the host takes it after a cycle that showed a
      // token under the hold. A stretch ends in a cycle without a token that was not kept and
      // follows an empty bad mask.
      begin
        bit shown;
        bit stretch_end;
        int lost_now;
        shown = expect_token >= 0;
        stretch_end = !shown && !book_kept && !book_bad_last;
        lost_now = stretch_end ? 0 : book_lost + int'(book_kept && !shown);
        if (lost_now > HOLD_LOST_LIMIT) begin
          $display("FAIL cycle %0d the modelled book lost %0d cycles in a stretch", cycle, lost_now);
          errors++;
        end
        if (lost_now == HOLD_LOST_LIMIT && book_lost < HOLD_LOST_LIMIT) stretches_at_limit++;
        kept_before = hold_q && shown;
        host_before = hold_q && !shown;

        // The waiting access takes a cycle without a token, under its hold or at the stretch's
        // end, then the refresh of a commit or the next access may come
        if (host_waiting && !shown && (host_hold || stretch_end)) begin
          host_waiting = 0;
          host_served++;
          if (host_commit) begin
            host_commit = 0;
            refresh_at = cycle + pair_gap;
          end else begin
            host_after = cycle + hold_gap;
          end
        end
        if (!host_waiting && refresh_at >= 0 && cycle >= refresh_at) begin
          host_waiting = 1;
          host_hold = lost_now < HOLD_LOST_LIMIT;
          host_without_hold += int'(!host_hold);
          refresh_at = -1;
        end else if (!host_waiting && refresh_at < 0 && hold_rate > 0 && cycle >= host_after
                     && $urandom_range(99) < hold_rate
                     && (!hold_when_live || (expect_token >= 0 && tok_ctx(expect_token) != CTX_BUF))) begin
          host_waiting = 1;
          host_commit = hold_pairs;
          host_hold = hold_pairs ? (lost_now == 0) : (lost_now < HOLD_LOST_LIMIT);
          host_without_hold += int'(!host_hold);
        end
        book_kept = hold_q && shown;
        book_bad_last = v.bad != '0;
        book_lost = lost_now;
      end
      hold_q = host_waiting && host_hold;

      busy = int'(inflight.size() > 0) + int'(m_slot >= 0) + int'(size_inflight.size() > 0)
          + int'(size_list.size() > 0) + int'(size_slot >= 0) + int'(verdict_at.num() > 0);
      for (int c = 0; c < 3; c++) begin
        busy += int'(pending[c].size() > 0) + int'(next_pos[c] < ctx_beat_list[c].size());
        if (!evt_stall) busy += int'(evt_rec_valid[c]);
      end
      if (!evt_stall && events_done < num_events) busy++;
      idle_cycles = (busy == 0) ? idle_cycles + 1 : 0;
      cycle++;
    end
    @(negedge clk);
    beat = '0;
    verdict = '0;
    book_hold = 1'b0;
    repeat (DRAIN) begin
      @(negedge clk);
      if (token.valid || size.valid || (evt_valid && !evt_stall)) begin
        $display("FAIL output after the last expected token");
        errors++;
      end
    end
  endtask

  // Reset with beats in flight: the unit must come back empty, ready and quiet, and take a host
  // access in the first cycle after reset
  task automatic reset_in_traffic();
    logic [31:0] rdata;
    logic error;
    rst_n = 1'b0;
    beat = '0;
    verdict = '0;
    book_hold = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    host_access(1'b0, 16'h0000, 32'd0, rdata, error);
    if (error || rdata != 32'd0) begin
      $display("FAIL first access after reset read 0x%08x (error %0d)", rdata, error);
      errors++;
    end
    host_expect(16'h0100, 32'd0, "template after reset");
    host_expect(16'h0040, 32'd0, "tokens after reset");
    repeat (20) begin
      @(negedge clk);
      if (token.valid || size.valid || evt_valid || !ready) begin
        $display("FAIL output or backpressure after reset");
        errors++;
      end
    end
  endtask

  initial begin
    int reset_at;

    errors = 0;
    host_req = '0;
    beat = '0;
    verdict = '0;
    book_hold = 1'b0;
    evt_stall = $test$plusargs("evt_stall");
    // Beyond the arbiter's lane sharing, so that only ext_arb_ready holds the buffer back
    buffer_full_rate = $test$plusargs("buffer_full_rate");
    fields_last = $test$plusargs("fields_last");
    if (!$value$plusargs("hold_rate=%d", hold_rate)) hold_rate = 0;
    if (!$value$plusargs("hold_gap=%d", hold_gap)) hold_gap = 1;
    if (!$value$plusargs("hold_need=%d", hold_need)) hold_need = 0;
    // Host accesses that come only while a live context's token is shown, to meet long runs
    hold_when_live = $test$plusargs("hold_when_live");
    hold_pairs = $test$plusargs("hold_pairs");
    if (!$value$plusargs("pair_gap=%d", pair_gap)) pair_gap = 0;
    evt_ready = !evt_stall;
    drops_seen = 0;
    model_evt_drops = 0;
    time_all_cycle = '0;
    rst_n = 1'b0;
    if (!$value$plusargs("case=%s", case_name)) begin
      $fatal(1, "FAIL no +case given");
    end
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = 0;
    end
    $readmemh({case_name, ".beats"}, beats);
    $readmemh({case_name, ".tokens"}, tokens);
    $readmemh({case_name, ".sizes"}, sizes);
    $readmemh({case_name, ".verdicts"}, verdicts);
    $readmemh({case_name, ".events"}, events);
    $readmemh({case_name, ".cfg"}, config_words);
    num_beats = int'(config_words[67]);
    num_tokens = int'(config_words[68]);
    num_sizes = int'(config_words[69]);
    num_verdicts = int'(config_words[70]);
    num_events = int'(config_words[71]);
    if (num_beats == 0 || num_beats > MAX_BEATS || num_tokens > MAX_TOKENS || num_sizes > MAX_TOKENS
        || num_verdicts > MAX_VERDICTS || num_events > MAX_EVENTS) begin
      $fatal(1, "FAIL case %s cannot run: %0d beats, %0d tokens, %0d sizes", case_name, num_beats,
             num_tokens, num_sizes);
    end

    // Index the records by beat and context
    for (int b = 0; b < num_beats; b++) begin
      beat_first_token[b] = 0;
      beat_tokens[b] = 0;
      beat_first_size[b] = 0;
      beat_sizes[b] = 0;
      beat_verdict[b] = -1;
      ctx_beat_list[int'(beats[b][169:168])].push_back(b);
    end
    for (int i = num_tokens - 1; i >= 0; i--) begin
      beat_first_token[tok_beat(i)] = i;
      beat_tokens[tok_beat(i)]++;
    end
    for (int i = num_sizes - 1; i >= 0; i--) begin
      beat_first_size[size_beat(i)] = i;
      beat_sizes[size_beat(i)]++;
    end
    for (int n = 0; n < num_verdicts; n++) beat_verdict[int'(verdicts[n][31:16])] = n;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (reset_at > 0) begin
      configure();
      run_stream(reset_at);
      reset_in_traffic();
      drops_seen = 0;
      model_evt_drops = 0;
    end

    shown_tokens = 0;
    shown_sizes = 0;
    dropped_tokens = 0;
    dropped_sizes = 0;
    waited_tokens = 0;
    early_tokens = 0;
    on_time_tokens = 0;
    late_tokens = 0;
    ready_low = 0;
    host_served = 0;
    held_live_ctx = 0;
    held_buffer = 0;
    live_after_hold = 0;
    early_after_hold = 0;
    longest_hold = 0;
    waiting_after_host = 0;
    host_without_hold = 0;
    stretches_at_limit = 0;
    deepest_queue = '{0, 0, 0};
    configure();
    run_stream(0);

    // What the hold must have met: bit 0 a waiting token of a live context, bit 1 a buffer
    // token, bit 2 a live token and bit 3 an early one shown after a kept cycle, bit 4 a hold
    // of 16 cycles or more, bit 5 a waiting token shown after the host's cycle, bit 6 an
    // access that found the budget spent, bit 7 a stretch that lost two cycles
    if (((hold_need & 1) != 0 && held_live_ctx == 0) || ((hold_need & 2) != 0 && held_buffer == 0)
        || ((hold_need & 4) != 0 && live_after_hold == 0)
        || ((hold_need & 8) != 0 && early_after_hold == 0)
        || ((hold_need & 16) != 0 && longest_hold < 16)
        || ((hold_need & 32) != 0 && waiting_after_host == 0)
        || ((hold_need & 64) != 0 && host_without_hold == 0)
        || ((hold_need & 128) != 0 && stretches_at_limit == 0)) begin
      $display("FAIL the holds met too little: %0d and %0d tokens held back, %0d live and %0d early shown after a kept cycle, longest hold %0d",
               held_live_ctx, held_buffer, live_after_hold, early_after_hold, longest_hold);
      $display("     %0d waiting tokens after the host's cycle, %0d accesses without the budget, %0d stretches at the limit",
               waiting_after_host, host_without_hold, stretches_at_limit);
      errors++;
    end

    if (shown_tokens + dropped_tokens != num_tokens || shown_sizes + dropped_sizes != num_sizes) begin
      $display("FAIL %0d of %0d price tokens and %0d of %0d size tokens accounted for",
               shown_tokens + dropped_tokens, num_tokens, shown_sizes + dropped_sizes, num_sizes);
      errors++;
    end

    // Counters
    host_expect(16'h0040, 32'(shown_tokens), "TOKENS");
    for (int n = 0; n < 5; n++) begin
      host_expect(16'h0044 + 16'(4 * n), config_words[72+n], $sformatf("counter %0d", n + 1));
    end
    host_expect(16'h005C, 32'(shown_sizes), "SIZE_TOKENS");
    host_expect(16'h0060, 32'(waited_tokens), "WAITED_TOKENS");

    // With the event port held, each context's first event waits and every later one is dropped
    if (evt_stall) begin
      int held;
      int first[3];
      held = 0;
      for (int c = 0; c < 3; c++) first[c] = -1;
      for (int n = 0; n < num_events; n++) begin
        if (first[events[n][89:88]] < 0) begin
          first[events[n][89:88]] = n;
          held++;
        end
      end
      // The record shown first stays shown, so the held events leave in any context order
      repeat (held) begin
        bit found;
        found = 0;
        for (int c = 0; c < 3; c++) begin
          if (first[c] >= 0 && evt_valid && evt.id == events[first[c]][63:48]
              && evt.aux == events[first[c]][47:16]) begin
            found = 1;
            first[c] = -1;
            break;
          end
        end
        if (!found) begin
          $display("FAIL held event %04x %08x is no context's first one", evt.id, evt.aux);
          errors++;
        end
        evt_ready = 1'b1;
        @(negedge clk);
        evt_ready = 1'b0;
      end
      @(negedge clk);
      if (evt_valid) begin
        $display("FAIL event still valid after every held one was taken");
        errors++;
      end
      if (drops_seen != num_events - held) begin
        $display("FAIL %0d drop pulses for %0d events, %0d held", drops_seen, num_events, held);
        errors++;
      end
      host_expect(16'h0058, 32'(num_events - held), "event drops");
    end else begin
      host_expect(16'h0058, 32'd0, "event drops");
    end

    if (errors == 0) begin
      $display("PASS %s: %0d beats, %0d price and %0d size tokens shown, %0d and %0d dropped",
               case_name, num_beats, shown_tokens, shown_sizes, dropped_tokens, dropped_sizes);
      $display("PASS %s: %0d tokens on time, %0d early, %0d waited, %0d later than 3 cycles",
               case_name, on_time_tokens, early_tokens, waited_tokens, late_tokens);
      $display("PASS %s: %0d events, ready low in %0d cycles, wait queues %0d, %0d and %0d deep at most",
               case_name, num_events, ready_low, deepest_queue[0], deepest_queue[1], deepest_queue[2]);
      if (hold_rate > 0) begin
        $display("PASS %s: %0d host accesses, %0d live-context and %0d buffer tokens held back, %0d live and %0d early tokens after a kept cycle, longest hold %0d",
                 case_name, host_served, held_live_ctx, held_buffer, live_after_hold,
                 early_after_hold, longest_hold);
        $display("PASS %s: %0d waiting tokens after the host's cycle, %0d accesses without the budget, %0d stretches at the limit",
                 case_name, waiting_after_host, host_without_hold, stretches_at_limit);
      end
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d mismatches", case_name, errors);
    end
  end

endmodule
