// Unit testbench of tbt_book; +test=NAME picks the sequence
module tb_book;

  import tbt_pkg::*;
  import tb_book_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Host window offsets
  localparam logic [15:0] INST_CHANNEL = 16'h0000;
  localparam logic [15:0] INST_SLOTS = 16'h0004;
  localparam logic [15:0] INST_BAND_LOW = 16'h0008;
  localparam logic [15:0] INST_BAND_HIGH = 16'h000C;
  localparam logic [15:0] INST_MAX_QTY = 16'h0010;
  localparam logic [15:0] INST_MAX_POSITION = 16'h0014;
  localparam logic [15:0] INST_MAX_NOTIONAL_LO = 16'h0018;
  localparam logic [15:0] INST_MAX_NOTIONAL_HI = 16'h001C;
  localparam logic [15:0] INST_COLLAR_LO = 16'h0020;
  localparam logic [15:0] INST_COLLAR_HI = 16'h0024;
  localparam logic [15:0] INST_COMMIT = 16'h0030;
  localparam logic [15:0] INST_READ = 16'h0034;
  localparam logic [15:0] BOOK_READ = 16'h0040;
  localparam logic [15:0] BOOK_CLEAR = 16'h0044;
  localparam logic [15:0] BOOK_FLAGS = 16'h0048;
  localparam logic [15:0] PARITY_INJECT = 16'h004C;
  localparam logic [15:0] BOOK_BID_PRICE = 16'h0050;
  localparam logic [15:0] SPEC_BID_PRICE = 16'h0060;
  localparam logic [15:0] BAND_COUNT = 16'h0080;
  localparam logic [15:0] CROSSED_COUNT = 16'h0084;
  localparam logic [15:0] PARITY_COUNT = 16'h0088;

  logic                           clk;
  logic                           rst_n;
  tbt_host_req_t                  host_req;
  tbt_host_rsp_t                  host_rsp;
  tbt_event_t                     evt;
  logic                           evt_valid;
  logic                           evt_ready;
  logic                           evt_drop;
  tbt_msg_token_t                 ext_book_token;
  tbt_verdict_t                   arb_all_verdict;
  tbt_book_lane_t [NUM_LANES-1:0] book_lane_msg;
  tbt_limit_upd_t [NUM_LANES-1:0] book_lane_limit;
  tbt_remap_t     [NUM_LANES-1:0] book_lane_remap;
  tbt_slot_upd_t                  book_risk_slot_upd;
  logic                           risk_book_slot_done;
  tbt_book_stat_t                 book_time_stat;

  longint cycle;
  int     errors;
  int     checks;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  tbt_book #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_LANES      (NUM_LANES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .host_req       (host_req),
      .host_rsp       (host_rsp),
      .evt            (evt),
      .evt_valid      (evt_valid),
      .evt_ready      (evt_ready),
      .evt_drop       (evt_drop),
      .ext_book_token (ext_book_token),
      .arb_all_verdict(arb_all_verdict),
      .book_lane_msg      (book_lane_msg),
      .book_lane_limit    (book_lane_limit),
      .book_lane_remap    (book_lane_remap),
      .book_risk_slot_upd (book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .book_time_stat     (book_time_stat)
  );

  book_model model;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor: messages, limits and events against the model

  tbt_msg_token_t      pending_token;
  tbt_limit_upd_t      expected_limit[$];
  int                  limit_seen;

  // Slot commits the host has started, oldest first
  typedef struct {
    int          instrument;
    model_inst_t old_entry;
    model_inst_t entry;
    int          corrupt;
  } expected_seq_t;

  expected_seq_t seq_queue[$];
  expected_seq_t seq;
  bit            seq_active;
  longint        seq_update_cycle;
  longint        seq_done_cycle;
  longint        seq_refresh_read;
  longint        seq_answer_due;
  bit            seq_refresh_pending;
  logic [NUM_LANES-1:0] seq_lanes;
  tbt_remap_t [NUM_LANES-1:0] marks_by_cycle[longint];
  tbt_book_lane_t refresh_want;
  longint        refresh_due;
  int            refresh_seen;
  int            refresh_speculative;
  int            remap_seen;

  // Model of the risk gate's answer to a slot copy
  int            gate_delay;
  longint        gate_done_cycle;

  // Error counts, from the statistics output and from the model's events
  int            stat_count[3];
  int            model_event_count[3];

  function automatic void seq_reset();
    seq_queue = {};
    seq_active = 0;
    seq_refresh_pending = 0;
    marks_by_cycle.delete();
    refresh_due = -1;
    seq_refresh_read = -1;
    seq_done_cycle = -1;
    gate_done_cycle = -1;
  endfunction

  always @(negedge clk) begin
    risk_book_slot_done = rst_n && (cycle == gate_done_cycle);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Refresh records of this cycle
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (book_lane_msg[lane].valid && book_lane_msg[lane].refresh) begin
          refresh_seen++;
          if (book_lane_msg[lane].speculative) refresh_speculative++;
          if (refresh_due != cycle || !seq_lanes[lane]) begin
            fail($sformatf("unexpected refresh on lane %0d", lane));
          end else begin
            tbt_book_lane_t want;
            want = refresh_want;
            want.slot = seq.entry.slot[lane];
            // The epoch means something only while the slot is speculative
            if (!want.speculative) want.epoch = book_lane_msg[lane].epoch;
            checks++;
            if (book_lane_msg[lane] !== want) begin
              fail($sformatf("lane %0d refresh %h, expected %h", lane, book_lane_msg[lane], want));
            end
          end
        end else if (refresh_due == cycle && seq_lanes[lane]) begin
          fail($sformatf("missing refresh on lane %0d", lane));
        end
      end

      // Marks, checked against the slot copy that follows them
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (book_lane_remap[lane].valid) begin
          remap_seen++;
          if (!marks_by_cycle.exists(cycle)) marks_by_cycle[cycle] = '0;
          marks_by_cycle[cycle][lane] = book_lane_remap[lane];
        end
      end

      if (book_risk_slot_upd.valid) begin
        if (seq_active || seq_queue.size() == 0) begin
          fail("unexpected slot update");
        end else begin
          tbt_remap_t [NUM_LANES-1:0] want_old;
          tbt_remap_t [NUM_LANES-1:0] want_new;
          tbt_remap_t [NUM_LANES-1:0] got_old;
          tbt_remap_t [NUM_LANES-1:0] got_new;
          seq = seq_queue.pop_front();
          seq_active = 1;
          seq_update_cycle = cycle;
          seq_done_cycle = -1;
          gate_done_cycle = cycle + gate_delay;
          checks++;
          if (book_risk_slot_upd.instrument !== INST_W'(seq.instrument)
              || book_risk_slot_upd.slots !== seq.entry.slot) begin
            fail($sformatf("slot update %h, expected instrument %0d slots %h", book_risk_slot_upd,
                           seq.instrument, seq.entry.slot));
          end
          want_old = '0;
          want_new = '0;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            seq_lanes[lane] = 1'b0;
            if (model.slot_moved(seq.old_entry.slot[lane], seq.entry.slot[lane])) begin
              if (seq.old_entry.slot[lane].valid) begin
                want_old[lane] = '{valid: 1'b1, row: seq.old_entry.slot[lane].row,
                                   leg: seq.old_entry.slot[lane].leg};
              end
              if (seq.entry.slot[lane].valid) begin
                want_new[lane] = '{valid: 1'b1, row: seq.entry.slot[lane].row,
                                   leg: seq.entry.slot[lane].leg};
                seq_lanes[lane] = 1'b1;
              end
            end
          end
          got_old = marks_by_cycle.exists(cycle - 2) ? marks_by_cycle[cycle-2] : '0;
          got_new = marks_by_cycle.exists(cycle - 1) ? marks_by_cycle[cycle-1] : '0;
          marks_by_cycle.delete(cycle - 2);
          marks_by_cycle.delete(cycle - 1);
          checks++;
          if (got_old !== want_old || got_new !== want_new) begin
            fail($sformatf("marks %h then %h, expected %h then %h", got_old, got_new, want_old,
                           want_new));
          end
          if (marks_by_cycle.size() != 0) begin
            fail($sformatf("%0d cycles of marks outside a slot commit", marks_by_cycle.size()));
            marks_by_cycle.delete();
          end
          // The entry is written in the cycle before the slot copy
          model.commit(seq.instrument, seq.entry);
        end
      end
      if (seq.corrupt != 0 && seq_active && cycle == seq_update_cycle + 1) begin
        model.inst_corrupt[seq.instrument] = seq.corrupt;
      end

      if (risk_book_slot_done) begin
        seq_done_cycle = cycle;
        seq_refresh_pending = seq_lanes != '0;
        seq_answer_due = seq_refresh_pending ? -1 : cycle + 1;
      end

      // Host answer of a slot commit
      if (host_rsp.ready && seq_active) begin
        checks++;
        if (cycle != seq_answer_due) begin
          fail($sformatf("slot commit answered in cycle %0d, expected %0d", cycle, seq_answer_due));
        end
        seq_active = 0;
      end

      // Lane messages of this cycle
      if (book_lane_msg[0].valid && !book_lane_msg[0].refresh) begin
        expected_msg_t m;
        if (model.msgs.size() == 0) begin
          fail($sformatf("unexpected message for instrument %0d", book_lane_msg[0].instrument));
        end else begin
          m = model.msgs.pop_front();
          checks++;
          if (m.cycle != cycle) begin
            fail($sformatf("message for %0d in cycle %0d, expected %0d", m.msg.instrument, cycle,
                           m.cycle));
          end
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            tbt_book_lane_t want;
            want = m.msg;
            want.slot = m.slots[lane];
            if (book_lane_msg[lane] !== want) begin
              fail($sformatf("lane %0d message %h, expected %h", lane, book_lane_msg[lane], want));
            end
          end
        end
      end else if (model.msgs.size() != 0 && model.msgs[0].cycle <= cycle) begin
        fail($sformatf("missing message for instrument %0d", model.msgs[0].msg.instrument));
        void'(model.msgs.pop_front());
      end

      // Events
      if (evt_valid && evt_ready) begin
        expected_evt_t e;
        if (model.evts.size() == 0) begin
          fail($sformatf("unexpected event %s", evt.code.name()));
        end else begin
          e = model.evts.pop_front();
          checks++;
          if (e.code == EVT_PARITY) model_event_count[0]++;
          if (e.code == EVT_CROSSED) model_event_count[1]++;
          if (e.code == EVT_BAND) model_event_count[2]++;
          if (evt.code !== e.code || evt.unit !== UNIT_BOOK || evt.id !== e.id || evt.flags !== e.flags
              || evt.data0 !== e.data0 || evt.data1 !== e.data1) begin
            fail($sformatf("event %s id %0d flags %b data %h %h, expected %s id %0d flags %b data %h %h",
                           evt.code.name(), evt.id, evt.flags, evt.data0, evt.data1, e.code.name(), e.id,
                           e.flags, e.data0, e.data1));
          end
        end
      end
      if (evt_drop) begin
        fail("event dropped");
      end

      if (book_time_stat.parity) stat_count[0]++;
      if (book_time_stat.crossed) stat_count[1]++;
      if (book_time_stat.band) stat_count[2]++;

      // Limit fan-out, in the cycle after the gate's answer for a slot commit
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (seq_active && book_lane_limit[lane].valid != (cycle == seq_done_cycle + 1
                                                          && seq.entry.slot[lane].valid)) begin
          fail($sformatf("limit update on lane %0d is %0d, slot commit answered in cycle %0d",
                         lane, book_lane_limit[lane].valid, seq_done_cycle));
        end
        if (book_lane_limit[lane].valid) begin
          limit_seen++;
          if (expected_limit.size() == 0) begin
            fail($sformatf("unexpected limit update on lane %0d", lane));
          end else begin
            tbt_limit_upd_t want;
            want = expected_limit.pop_front();
            checks++;
            if (book_lane_limit[lane] !== want) begin
              fail($sformatf("lane %0d limit %h, expected %h", lane, book_lane_limit[lane], want));
            end
          end
        end
      end

      // Model steps: this cycle's verdict, then last cycle's token
      model.verdict(arb_all_verdict);
      model.token(pending_token, cycle);

      // A refresh read last cycle sees what a token read then would see
      if (seq_refresh_read == cycle - 1) begin
        refresh_want = model.refresh(seq.instrument, seq.entry);
        refresh_due = cycle + 1;
        seq_answer_due = cycle + 2;
      end

      // The refresh reads in the first cycle without a token after the limits
      if (seq_active && seq_refresh_pending && seq_done_cycle >= 0 && cycle > seq_done_cycle
          && !ext_book_token.valid) begin
        seq_refresh_pending = 0;
        seq_refresh_read = cycle;
      end
      pending_token = ext_book_token;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Drivers

  task automatic host_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output bit error);
    @(negedge clk);
    host_req.valid = 1'b1;
    host_req.write = write;
    host_req.addr  = addr;
    host_req.wdata = wdata;
    do begin
      @(posedge clk);
    end while (!host_rsp.ready);
    rdata = host_rsp.rdata;
    error = host_rsp.error;
    @(negedge clk);
    host_req = '0;
  endtask

  task automatic host_write(input logic [15:0] addr, input logic [31:0] wdata, input bit expect_error = 0);
    logic [31:0] rdata;
    bit          error;
    host_access(1'b1, addr, wdata, rdata, error);
    if (error != expect_error) begin
      fail($sformatf("write %h error %0d", addr, error));
    end
  endtask

  task automatic host_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    host_access(1'b0, addr, '0, rdata, error);
    if (error) begin
      fail($sformatf("read %h error", addr));
    end
  endtask

  function automatic logic [31:0] slot_bits(model_inst_t entry);
    logic [31:0] bits;
    for (int lane = 0; lane < 4; lane++) begin
      bits[8*lane+:8] = {entry.slot[lane].valid, entry.slot[lane].row, entry.slot[lane].leg};
    end
    return bits;
  endfunction

  // A commit that selects the slots runs the remap sequence. The old slots
  // are zero when the entry was never written or fails parity.
  function automatic void expect_slot_commit(input int instrument, input model_inst_t entry,
                                             input int corrupt = 0);
    expected_seq_t item;
    item.instrument = instrument;
    item.old_entry = (model.inst.exists(instrument)
                      && !(model.inst_corrupt.exists(instrument) && model.inst_corrupt[instrument] == 2))
        ? model.inst[instrument] : '0;
    item.entry = entry;
    item.corrupt = corrupt;
    seq_queue.push_back(item);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (entry.slot[lane].valid) begin
        expected_limit.push_back('{valid: 1'b1, row: entry.slot[lane].row, leg: entry.slot[lane].leg,
                                   limits: entry.limits});
      end
    end
  endfunction

  // Full commit of an instrument entry; the fan-out goes to every valid slot
  task automatic commit_instrument(input int instrument, input model_inst_t entry,
                                   input bit expect_error = 0, input int corrupt = 0);
    host_write(INST_CHANNEL, 32'({entry.session, 2'b00, entry.channel}));
    host_write(INST_SLOTS, slot_bits(entry));
    host_write(INST_BAND_LOW, entry.band_low);
    host_write(INST_BAND_HIGH, entry.band_high);
    host_write(INST_MAX_QTY, entry.limits.max_qty);
    host_write(INST_MAX_POSITION, entry.limits.max_position);
    host_write(INST_MAX_NOTIONAL_LO, entry.limits.max_notional[31:0]);
    host_write(INST_MAX_NOTIONAL_HI, entry.limits.max_notional[63:32]);
    host_write(INST_COLLAR_LO, entry.limits.collar[31:0]);
    host_write(INST_COLLAR_HI, 32'(entry.limits.collar[32]));
    expect_slot_commit(instrument, entry, corrupt);
    host_write(INST_COMMIT, 32'h007F_0000 | 32'(instrument), expect_error);
  endtask

  function automatic model_inst_t random_entry();
    model_inst_t entry;
    entry.channel = CHANNEL_W'($urandom);
    entry.session = SESSION_W'($urandom);
    for (int lane = 0; lane < 4; lane++) begin
      entry.slot[lane].valid = 1'($urandom);
      entry.slot[lane].row = ROW_W'($urandom);
      entry.slot[lane].leg = tbt_leg_e'($urandom);
    end
    entry.band_low = 32'd1000;
    entry.band_high = 32'd9000;
    entry.limits.max_qty = $urandom;
    entry.limits.max_position = $urandom;
    entry.limits.max_notional = {$urandom, $urandom};
    entry.limits.collar = {1'($urandom), $urandom};
    return entry;
  endfunction

  // One token in the next cycle
  task automatic send(input tbt_msg_token_t tok);
    @(negedge clk);
    ext_book_token = tok;
    @(negedge clk);
    ext_book_token = '0;
  endtask

  function automatic tbt_msg_token_t make_token(int instrument, logic [EPOCH_W-1:0] epoch,
                                                tbt_token_kind_e kind, tbt_side_e side,
                                                int bid, int ask, bit bid_size_valid = 0,
                                                int bid_size = 0, bit ask_size_valid = 0,
                                                int ask_size = 0);
    tbt_msg_token_t tok;
    tok = '0;
    tok.valid = 1'b1;
    tok.kind = kind;
    tok.side = side;
    tok.epoch = epoch;
    tok.channel = CHANNEL_W'($urandom);
    tok.replay = 1'($urandom);
    tok.template_id = TEMPLATE_W'($urandom);
    tok.stamp = STAMP_W'($urandom);
    tok.instrument = INST_W'(instrument);
    tok.bid_price = bid;
    tok.ask_price = ask;
    tok.bid_size_valid = bid_size_valid;
    tok.bid_size = bid_size;
    tok.ask_size_valid = ask_size_valid;
    tok.ask_size = ask_size;
    return tok;
  endfunction

  task automatic verdict(input logic [EPOCH_W-1:0] epoch, input bit good);
    @(negedge clk);
    arb_all_verdict = '{valid: 1'b1, good: good, epoch: epoch};
    @(negedge clk);
    arb_all_verdict = '0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Host read of a row, against the model
  task automatic check_row(input int instrument);
    host_write(BOOK_READ, 32'(instrument));
    check_row_words(instrument);
  endtask

  // Row words loaded by the last BOOK_READ, against the model
  task automatic check_row_words(input int instrument);
    logic [31:0] data;
    tbt_top_t    want_committed;
    tbt_top_t    want_view;
    want_committed = model.get_committed(instrument);
    want_view = model.get_view(instrument);
    for (int word = 0; word < 4; word++) begin
      host_read(BOOK_BID_PRICE + 16'(4 * word), data);
      checks++;
      if (data !== want_committed[127-32*word-:32]) begin
        fail($sformatf("row %0d committed word %0d = %0d, expected %0d", instrument, word, data,
                       want_committed[127-32*word-:32]));
      end
      host_read(SPEC_BID_PRICE + 16'(4 * word), data);
      checks++;
      if (data !== want_view[127-32*word-:32]) begin
        fail($sformatf("row %0d view word %0d = %0d, expected %0d", instrument, word, data,
                       want_view[127-32*word-:32]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequences

  logic [EPOCH_W-1:0] epoch;

  task automatic setup_instruments(input int count);
    for (int i = 0; i < count; i++) begin
      commit_instrument(i, random_entry());
    end
  endtask

  // Tokens on one instrument in consecutive cycles, every kind
  task automatic test_forward_back_to_back();
    tbt_msg_token_t tokens[$];
    setup_instruments(4);
    epoch = 8'd10;
    for (int round = 0; round < 20; round++) begin
      tokens = {};
      tokens.push_back(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 2000 + round, 0));
      tokens.push_back(make_token(1, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 3000 + round));
      tokens.push_back(make_token(1, epoch, TOK_SIZE_ONLY, SIDE_BID, 0, 0, 1, 10 + round, 0, 0));
      tokens.push_back(make_token(1, epoch, TOK_SIZE_ONLY, SIDE_ASK, 0, 0, 0, 0, 1, 20 + round));
      tokens.push_back(make_token(2, epoch, TOK_TWO_SIDED, SIDE_BID, 1500, 1600, 1, 5, 1, 6));
      tokens.push_back(make_token(1, epoch, TOK_TWO_SIDED, SIDE_BID, 2100 + round, 2200 + round));
      tokens.push_back(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 2050 + round, 0, 1, 7, 0, 0));
      @(negedge clk);
      foreach (tokens[t]) begin
        ext_book_token = tokens[t];
        @(negedge clk);
      end
      ext_book_token = '0;
      idle(round % 3);
      verdict(epoch, (round % 4) != 3);
      epoch++;
      idle(3);
      check_row(1);
      check_row(2);
    end
  endtask

  // Open epoch writes the speculative slot; verdicts in every cycle after the last token
  task automatic test_speculative_verdicts();
    setup_instruments(4);
    epoch = 8'd40;
    for (int gap = 0; gap < 6; gap++) begin
      for (int good = 0; good < 2; good++) begin
        send(make_token(0, epoch, TOK_TWO_SIDED, SIDE_BID, 3000 + gap, 3500 + good, 1, gap, 1, good));
        @(negedge clk);
        ext_book_token = make_token(0, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 3600 + gap);
        @(negedge clk);
        ext_book_token = '0;
        idle(gap);
        arb_all_verdict = '{valid: 1'b1, good: 1'(good), epoch: epoch};
        @(negedge clk);
        arb_all_verdict = '0;
        // A token of the next epoch reads in F+2 and must see the committed row
        ext_book_token = make_token(0, epoch + 1, TOK_ONE_SIDED, SIDE_BID, 3100 + gap, 0);
        @(negedge clk);
        ext_book_token = '0;
        epoch++;
        verdict(epoch, 1'b1);
        epoch++;
        idle(3);
        check_row(0);
      end
    end
    // Rows read by the host while an epoch is open show both slots
    send(make_token(3, epoch, TOK_TWO_SIDED, SIDE_BID, 4000, 4100));
    idle(3);
    check_row(3);
    verdict(epoch, 1'b0);
    idle(2);
    check_row(3);
  endtask

  // A second token on the row 1 to 5 cycles behind the first, with the first
  // one's verdict in each cycle around it, so every write in flight meets a
  // verdict. The second token is of the next epoch from the verdict's own
  // cycle on (one cycle earlier than the arbiter allows) and of the same epoch
  // before.
  task automatic test_forward_verdict_window();
    logic [EPOCH_W-1:0] previous;
    logic [EPOCH_W-1:0] second_epoch;
    setup_instruments(2);
    epoch = 8'd70;
    for (int distance = 1; distance <= 5; distance++) begin
      for (int offset = 0; offset <= distance + 2; offset++) begin
        for (int good = 0; good < 2; good++) begin
          previous = epoch;
          model.epoch_status.delete(previous);
          model.epoch_status.delete(previous + 1);
          model.epoch_status.delete(previous + 2);
          verdict(previous, 1'b1);
          epoch = previous + 1;
          if (offset <= distance) second_epoch = epoch + 1;
          else second_epoch = epoch;

          for (int step = 0; step <= distance + 2; step++) begin
            ext_book_token  = '0;
            arb_all_verdict = '0;
            if (step == 0) begin
              ext_book_token = make_token(1, epoch, TOK_TWO_SIDED, SIDE_BID, 2000 + distance,
                                          2500 + offset, 1, 1 + good, 1, 1);
            end
            if (step == distance) begin
              ext_book_token = make_token(1, second_epoch, TOK_ONE_SIDED, SIDE_BID, 2100 + offset,
                                          0, 1, 10 + distance, 0, 0);
              // The row read waits behind the writes in flight
              fork
                host_write(BOOK_READ, 32'd1);
              join_none
            end
            if (step == offset) begin
              arb_all_verdict = '{valid: 1'b1, good: 1'(good), epoch: epoch};
            end
            @(negedge clk);
          end
          ext_book_token  = '0;
          arb_all_verdict = '0;

          wait fork;
          check_row_words(1);
          verdict(epoch + 1, 1'b1);
          epoch = epoch + 2;
        end
      end
    end
  endtask

  // Size tokens of an epoch that has already closed good go to the committed slot
  task automatic test_late_size();
    setup_instruments(4);
    epoch = 8'd70;
    for (int round = 0; round < 8; round++) begin
      send(make_token(2, epoch, TOK_TWO_SIDED, SIDE_BID, 5000, 5100 + round));
      fork
        verdict(epoch, 1'b1);
        begin
          idle(round % 3);
          @(negedge clk);
          ext_book_token = make_token(2, epoch, TOK_SIZE_ONLY, SIDE_BID, 0, 0, 1, 100 + round, 1, 200);
          @(negedge clk);
          ext_book_token = make_token(2, epoch, TOK_SIZE_ONLY, SIDE_BID, 0, 0, 0, 0, 1, 300 + round);
          @(negedge clk);
          ext_book_token = '0;
        end
      join
      epoch++;
      idle(3);
      check_row(2);
      // Replayed frame: verdict first, every token late
      verdict(epoch, 1'b1);
      send(make_token(2, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 5200 + round, 0, 0, 1, 7));
      epoch++;
      idle(3);
      check_row(2);
    end
  endtask

  // Late size of a closed frame K lands behind the first token of frame K+1 on the same row, then
  // K+1 turns out bad. K's size must survive the rollback, because the late write goes to the
  // committed slot even though the row already holds K+1's speculative copy.
  task automatic test_late_size_rollback();
    logic [31:0] data;
    logic [31:0] want[4];
    setup_instruments(4);
    epoch = 8'd90;
    for (int gap = 0; gap < 4; gap++) begin
      for (int delay = 0; delay < 3; delay++) begin
        for (int order = 0; order < 3; order++) begin
          int bid;
          int ask;
          int late_bid_size;
          int late_ask_size;
          bid = 6000 + 10 * gap + delay;
          ask = 6500 + order;
          late_bid_size = 400 + 10 * gap + delay;
          late_ask_size = 500 + order;

          // Frame K: its price, then its size. Order 0 is a replay whose verdict came first,
          // order 1 closes K in the cycle of the size token, order 2 between the two tokens.
          if (order == 0) verdict(epoch, 1'b1);
          @(negedge clk);
          ext_book_token = make_token(3, epoch, TOK_TWO_SIDED, SIDE_BID, bid, ask, 1, 11, 1, 12);
          @(negedge clk);
          ext_book_token = '0;
          if (order == 2) begin
            arb_all_verdict = '{valid: 1'b1, good: 1'b1, epoch: epoch};
            @(negedge clk);
            arb_all_verdict = '0;
          end
          ext_book_token = make_token(3, epoch, TOK_SIZE_ONLY, SIDE_BID, 0, 0, 1, late_bid_size, 1,
                                      late_ask_size);
          if (order == 1) arb_all_verdict = '{valid: 1'b1, good: 1'b1, epoch: epoch};
          @(negedge clk);
          ext_book_token  = '0;
          arb_all_verdict = '0;
          idle(gap);

          // Frame K+1 on the same row, with new prices and sizes, then bad
          ext_book_token = make_token(3, epoch + 1, TOK_TWO_SIDED, SIDE_BID, bid + 1, ask + 1, 1, 77, 1,
                                      78);
          @(negedge clk);
          ext_book_token = '0;
          idle(delay);
          verdict(epoch + 1, 1'b0);
          epoch += 2;
          idle(3);

          want = '{bid, ask, late_bid_size, late_ask_size};
          host_write(BOOK_READ, 32'd3);
          for (int word = 0; word < 4; word++) begin
            host_read(BOOK_BID_PRICE + 16'(4 * word), data);
            checks++;
            if (data !== want[word]) begin
              fail($sformatf("gap %0d delay %0d order %0d: committed word %0d = %0d, expected %0d",
                             gap, delay, order, word, data, want[word]));
            end
            host_read(SPEC_BID_PRICE + 16'(4 * word), data);
            checks++;
            if (data !== want[word]) begin
              fail($sformatf("gap %0d delay %0d order %0d: view word %0d = %0d, expected %0d", gap,
                             delay, order, word, data, want[word]));
            end
          end
          check_row(3);
        end
      end
    end
  endtask

  task automatic test_band();
    logic [31:0] count;
    setup_instruments(4);
    epoch = 8'd90;
    send(make_token(1, epoch, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 999, 0));
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 9001));
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 1000, 0));
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 9000));
    send(make_token(1, epoch, TOK_TWO_SIDED, SIDE_BID, 2000, 90000));
    // A side the token does not carry is not checked
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 1500, 1));
    verdict(epoch, 1'b1);
    idle(4);
    check_row(1);
    host_read(BAND_COUNT, count);
    if (count != 3) fail($sformatf("band count %0d", count));
  endtask

  task automatic test_crossed();
    logic [31:0] count;
    setup_instruments(4);
    epoch = 8'd100;
    send(make_token(0, epoch, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    send(make_token(0, epoch, TOK_ONE_SIDED, SIDE_BID, 2100, 0));
    send(make_token(0, epoch, TOK_ONE_SIDED, SIDE_BID, 2150, 0));
    send(make_token(0, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 2200));
    send(make_token(0, epoch, TOK_TWO_SIDED, SIDE_BID, 3000, 2000));
    verdict(epoch, 1'b1);
    idle(4);
    host_read(CROSSED_COUNT, count);
    if (count != 2) fail($sformatf("crossed count %0d", count));
  endtask

  // Parity errors are made by flipping a stored bit in the RAM models
  task automatic test_parity();
    logic [31:0] data;
    model_inst_t entry;
    setup_instruments(4);
    epoch = 8'd120;
    send(make_token(3, epoch, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    dut.u_book_ram.g_flops.mem[3][17] = !dut.u_book_ram.g_flops.mem[3][17];
    model.book_corrupt[3] = 1;
    send(make_token(3, epoch, TOK_ONE_SIDED, SIDE_BID, 2050, 0));
    send(make_token(3, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 2070));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    host_read(BOOK_FLAGS, data);
    check_row(3);
    host_write(BOOK_READ, 32'd3);
    host_read(BOOK_FLAGS, data);
    if (data[3] !== 1'b1) fail("parity inhibit not set");
    host_write(BOOK_CLEAR, 32'd3);
    model.clear_row(3);
    send(make_token(3, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 2080));
    idle(3);

    // Instrument table
    dut.u_inst_ram.g_flops.mem[2][5] = !dut.u_inst_ram.g_flops.mem[2][5];
    model.inst_corrupt[2] = 1;
    send(make_token(2, epoch, TOK_ONE_SIDED, SIDE_BID, 2000, 0));
    idle(3);
    host_write(INST_READ, 32'd2, 1'b1);
    entry = random_entry();
    commit_instrument(2, entry, 1'b1);
    send(make_token(2, epoch, TOK_ONE_SIDED, SIDE_BID, 2000, 0));
    verdict(epoch, 1'b1);
    idle(3);
    host_read(PARITY_COUNT, data);
    if (data != 2) fail($sformatf("parity count %0d", data));
  endtask

  // Field-by-field commits, read-back and the fan-out to the lanes
  task automatic test_limit_fanout();
    model_inst_t entry;
    model_inst_t update;
    logic [31:0] data;
    entry = random_entry();
    entry.slot[0].valid = 1;
    entry.slot[2].valid = 1;
    commit_instrument(5, entry);
    idle(2);
    // New max_qty only; everything else stays
    update = entry;
    update.limits.max_qty = 32'd777;
    host_write(INST_MAX_QTY, 32'd777);
    host_write(INST_MAX_POSITION, 32'hDEAD);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (update.slot[lane].valid) begin
        expected_limit.push_back('{valid: 1'b1, row: update.slot[lane].row, leg: update.slot[lane].leg,
                                   limits: update.limits});
      end
    end
    host_write(INST_COMMIT, 32'h0008_0005);
    model.commit(5, update);
    // A pair leg moves: the slots rewrite fans out the limits to the new slot
    update.slot[1] = '{valid: 1'b1, row: 6'd33, leg: LEG_B};
    host_write(INST_SLOTS, slot_bits(update));
    expect_slot_commit(5, update);
    host_write(INST_COMMIT, 32'h0002_0005);
    // Band only: no fan-out
    host_write(INST_BAND_LOW, 32'd10);
    host_write(INST_COMMIT, 32'h0004_0005);
    update.band_low = 32'd10;
    model.commit(5, update);
    host_write(INST_READ, 32'd5);
    host_read(INST_MAX_QTY, data);
    if (data != 777) fail($sformatf("max_qty read back %0d", data));
    host_read(INST_MAX_POSITION, data);
    if (data != entry.limits.max_position) fail($sformatf("max_position read back %h", data));
    host_read(INST_BAND_LOW, data);
    if (data != 10) fail($sformatf("band_low read back %0d", data));
    host_read(INST_SLOTS, data);
    if (data != slot_bits(update)) fail($sformatf("slots read back %h", data));
    // Unknown offset and out-of-range instrument
    host_write(16'h0100, 32'd0, 1'b1);
    send(make_token(5, 8'd1, TOK_TWO_SIDED, SIDE_BID, 20, 30));
    verdict(8'd1, 1'b1);
    idle(4);
  endtask

  // Reset with tokens in flight, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    setup_instruments(4);
    epoch = 8'd30;
    for (int round = 0; round < 3; round++) begin
      @(negedge clk);
      for (int t = 0; t < 5 + round; t++) begin
        ext_book_token = make_token(t % 4, epoch, TOK_TWO_SIDED, SIDE_BID, 2000 + t, 2100 + t, 1, t, 1, t);
        @(negedge clk);
      end
      // Reset lands with the last tokens in cycles 6 and 7, in an open or a closing epoch
      if (round == 1) begin
        arb_all_verdict = '{valid: 1'b1, good: 1'b1, epoch: epoch};
        @(negedge clk);
      end
      rst_n = 1'b0;
      ext_book_token = '0;
      arb_all_verdict = '0;
      model = new();
      expected_limit = {};
      seq_reset();
      stat_count = '{0, 0, 0};
      model_event_count = '{0, 0, 0};
      pending_token = '0;
      idle(3);
      // First cycle out of reset: a register read
      rst_n = 1'b1;
      host_req = '{valid: 1'b1, write: 1'b0, addr: BAND_COUNT, wdata: '0};
      do begin
        @(posedge clk);
      end while (!host_rsp.ready);
      data = host_rsp.rdata;
      @(negedge clk);
      host_req = '0;
      checks++;
      if (data !== 0 || host_rsp.error) fail($sformatf("band count %0d after reset", data));
      // Entries are gone: tokens are dropped until the host commits again
      send(make_token(1, epoch, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
      idle(3);
      setup_instruments(4);
      for (int i = 0; i < 4; i++) check_row(i);
      send(make_token(2, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 3000));
      verdict(epoch, 1'b1);
      epoch++;
      idle(3);
      check_row(2);
    end
  endtask

  // Random traffic on few instruments with good and bad verdicts and late tokens
  task automatic test_random();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    setup_instruments(6);
    epoch = 8'($urandom);
    for (int round = 0; round < rounds; round++) begin
      int tokens;
      bit good;
      tokens = 1 + $urandom_range(0, 12);
      good = $urandom_range(0, 4) != 0;
      model.epoch_status.delete(epoch);
      @(negedge clk);
      for (int t = 0; t < tokens; t++) begin
        int kind;
        int instrument;
        kind = $urandom_range(0, 2);
        instrument = $urandom_range(0, 5);
        ext_book_token = make_token(instrument, epoch, tbt_token_kind_e'(kind), tbt_side_e'($urandom),
                                    $urandom_range(900, 9100), $urandom_range(900, 9100),
                                    1'($urandom), $urandom_range(1, 99), 1'($urandom),
                                    $urandom_range(1, 99));
        if ($urandom_range(0, 3) == 0) begin
          @(negedge clk);
          ext_book_token = '0;
        end
        @(negedge clk);
      end
      ext_book_token = '0;
      arb_all_verdict = '{valid: 1'b1, good: good, epoch: epoch};
      // Tokens of the frame still in flight reach the book after its verdict
      if ($urandom_range(0, 1) == 1) begin
        @(negedge clk);
        arb_all_verdict = '0;
        for (int t = 0; t < $urandom_range(1, 3); t++) begin
          ext_book_token = make_token($urandom_range(0, 5), epoch, TOK_SIZE_ONLY, SIDE_BID, 0, 0,
                                      1'($urandom), $urandom_range(1, 99), 1'($urandom),
                                      $urandom_range(1, 99));
          @(negedge clk);
        end
        ext_book_token = '0;
      end
      @(negedge clk);
      arb_all_verdict = '0;
      epoch++;
      idle($urandom_range(1, 3));
      if (round % 25 == 0) begin
        idle(3);
        check_row($urandom_range(0, 5));
      end
    end
    idle(4);
  endtask

  // ---------------------------------------------------------------------------
  // Leg remaps

  // New slots for an instrument: each lane keeps, clears, moves or flips its slot
  function automatic model_inst_t moved_entry(input model_inst_t entry);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      case ($urandom_range(0, 3))
        0: ;
        1: entry.slot[lane].valid = 1'b0;
        2: entry.slot[lane] = '{valid: 1'b1, row: ROW_W'($urandom), leg: tbt_leg_e'($urandom)};
        default: entry.slot[lane].leg = tbt_leg_e'(!entry.slot[lane].leg);
      endcase
    end
    return entry;
  endfunction

  task automatic commit_slots(input int instrument, input model_inst_t entry, input int corrupt = 0);
    host_write(INST_SLOTS, slot_bits(entry));
    expect_slot_commit(instrument, entry, corrupt);
    host_write(INST_COMMIT, 32'h0002_0000 | 32'(instrument));
  endtask

  // Slot commits while tokens on the instrument and on others run, with a
  // verdict somewhere in the sequence and the gate's answer 1 to 6 cycles late
  task automatic test_remap();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 60;
    setup_instruments(6);
    epoch = 8'($urandom);
    for (int round = 0; round < rounds; round++) begin
      int          instrument;
      int          verdict_step;
      int          burst_start;
      int          burst_length;
      bit          good;
      model_inst_t entry;
      instrument = $urandom_range(0, 5);
      entry = moved_entry(model.inst[instrument]);
      gate_delay = $urandom_range(1, 6);
      good = $urandom_range(0, 3) != 0;
      verdict_step = $urandom_range(0, 50);
      burst_start = $urandom_range(0, 30);
      burst_length = $urandom_range(0, 12);
      model.epoch_status.delete(epoch);
      model.epoch_status.delete(epoch + 1);
      fork
        begin
          idle($urandom_range(0, 6));
          commit_slots(instrument, entry);
        end
        begin
          for (int step = 0; step < 45; step++) begin
            logic [EPOCH_W-1:0] token_epoch;
            int                 target;
            token_epoch = (step > verdict_step) ? epoch + 1 : epoch;
            target = $urandom_range(0, 1) ? instrument : $urandom_range(0, 5);
            arb_all_verdict = (step == verdict_step) ? '{valid: 1'b1, good: good, epoch: epoch} : '0;
            if ($urandom_range(0, 2) != 0 || (step >= burst_start && step < burst_start + burst_length)) begin
              ext_book_token = make_token(target, token_epoch, tbt_token_kind_e'($urandom_range(0, 2)),
                                          tbt_side_e'($urandom), $urandom_range(900, 9100),
                                          $urandom_range(900, 9100), 1'($urandom),
                                          $urandom_range(1, 99), 1'($urandom), $urandom_range(1, 99));
            end else begin
              ext_book_token = '0;
            end
            @(negedge clk);
          end
          ext_book_token  = '0;
          arb_all_verdict = '0;
        end
      join
      if (verdict_step >= 45) verdict(epoch, good);
      verdict(epoch + 1, $urandom_range(0, 3) != 0);
      epoch += 2;
      idle(3);
      if (round % 5 == 0) check_row(instrument);
    end
  endtask

  // Directed cases: a commit that keeps the slots, a refresh held back by a
  // run of tokens, two instruments trading a slot, a slow gate
  task automatic test_remap_directed();
    model_inst_t entry;
    model_inst_t other;
    setup_instruments(4);
    epoch = 8'd20;
    send(make_token(1, epoch, TOK_TWO_SIDED, SIDE_BID, 2000, 2100, 1, 5, 1, 6));
    verdict(epoch, 1'b1);
    epoch++;

    // Same slots: slot copy and limits only
    entry = model.inst[1];
    commit_slots(1, entry);
    idle(2);
    // Band only: no slot copy and no limits
    host_write(INST_BAND_LOW, 32'd900);
    host_write(INST_COMMIT, 32'h0004_0001);
    entry.band_low = 32'd900;
    model.commit(1, entry);

    // Every lane moves; tokens in every cycle from before the gate answers
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      entry.slot[lane] = '{valid: 1'b1, row: ROW_W'(10 + lane), leg: tbt_leg_e'(lane % 2)};
    end
    gate_delay = 1;
    fork
      commit_slots(1, entry);
      begin
        idle(6);
        for (int step = 0; step < 30; step++) begin
          ext_book_token = make_token(step % 3, epoch, TOK_ONE_SIDED, SIDE_BID, 2000 + step, 0);
          @(negedge clk);
        end
        ext_book_token = '0;
      end
    join
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // Instrument 2 gives up its lane 0 slot and instrument 3 takes it, in an open epoch
    other = model.inst[2];
    other.slot[0] = '{valid: 1'b1, row: 6'd40, leg: LEG_A};
    commit_instrument(2, other);
    send(make_token(3, epoch, TOK_TWO_SIDED, SIDE_BID, 3000, 3100, 1, 7, 1, 8));
    other.slot[0].valid = 1'b0;
    commit_slots(2, other);
    entry = model.inst[3];
    entry.slot[0] = '{valid: 1'b1, row: 6'd40, leg: LEG_A};
    commit_slots(3, entry);
    verdict(epoch, 1'b0);
    epoch++;
    idle(3);

    // A slow gate holds the answer
    gate_delay = 40;
    entry.slot[1] = '{valid: 1'b1, row: 6'd41, leg: LEG_B};
    commit_slots(3, entry);
    gate_delay = 1;
    check_row(3);
  endtask

  // Reset while the book waits for the gate, and while a refresh waits for a
  // free cycle, then an access in the first cycle after reset
  task automatic test_remap_reset();
    model_inst_t entry;
    logic [31:0] data;
    for (int round = 0; round < 2; round++) begin
      setup_instruments(4);
      entry = model.inst[2];
      entry.slot[3] = '{valid: 1'b1, row: ROW_W'(round + 3), leg: LEG_B};
      entry.slot[0].valid = !entry.slot[0].valid;
      gate_delay = (round == 0) ? 30 : 1;
      host_write(INST_SLOTS, slot_bits(entry));
      expect_slot_commit(2, entry);
      @(negedge clk);
      host_req = '{valid: 1'b1, write: 1'b1, addr: INST_COMMIT, wdata: 32'h0002_0002};
      if (round == 0) begin
        do @(negedge clk); while (!seq_active);
        idle(4);
      end else begin
        do @(negedge clk); while (seq_done_cycle < 0);
        for (int step = 0; step < 4; step++) begin
          ext_book_token = make_token(step % 2, 8'd5, TOK_ONE_SIDED, SIDE_ASK, 0, 3000 + step);
          @(negedge clk);
        end
      end
      rst_n = 1'b0;
      host_req = '0;
      ext_book_token = '0;
      model = new();
      expected_limit = {};
      seq_reset();
      stat_count = '{0, 0, 0};
      model_event_count = '{0, 0, 0};
      pending_token = '0;
      idle(3);
      rst_n = 1'b1;
      host_req = '{valid: 1'b1, write: 1'b0, addr: PARITY_INJECT, wdata: '0};
      do begin
        @(posedge clk);
      end while (!host_rsp.ready);
      data = host_rsp.rdata;
      @(negedge clk);
      host_req = '0;
      checks++;
      if (data !== 0 || host_rsp.error) fail($sformatf("parity inject %0d after reset", data));
      // Nothing of the sequence comes out after reset
      send(make_token(2, 8'd6, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
      idle(40);
    end
    setup_instruments(4);
    entry = moved_entry(model.inst[2]);
    commit_slots(2, entry);
  endtask

  // PARITY_INJECT: one bad write per set bit, then the bit clears
  task automatic test_parity_inject();
    logic [31:0] data;
    model_inst_t entry;
    setup_instruments(4);
    epoch = 8'd50;
    for (int i = 0; i < 4; i++) send(make_token(i, epoch, TOK_TWO_SIDED, SIDE_BID, 2000 + i, 2100, 1, 3, 1, 4));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // Book row 3: the next row write stores bad parity
    host_write(PARITY_INJECT, 32'd1);
    host_read(PARITY_INJECT, data);
    if (data !== 32'd1) fail($sformatf("parity inject reads %0d before the write", data));
    send(make_token(3, epoch, TOK_ONE_SIDED, SIDE_BID, 2030, 0));
    idle(3);
    model.book_corrupt[3] = 1;
    host_read(PARITY_INJECT, data);
    if (data !== 32'd0) fail($sformatf("parity inject reads %0d after the write", data));
    // Only instrument 3 is inhibited, from its next read until BOOK_CLEAR
    send(make_token(2, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 2200));
    idle(3);
    // The token right behind the one that finds the error is inhibited too
    @(negedge clk);
    ext_book_token = make_token(3, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 2200);
    @(negedge clk);
    ext_book_token = make_token(3, epoch, TOK_ONE_SIDED, SIDE_BID, 2005, 0);
    @(negedge clk);
    ext_book_token = '0;
    idle(3);
    send(make_token(3, epoch, TOK_ONE_SIDED, SIDE_BID, 2010, 0));
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 2010, 0));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    host_write(BOOK_READ, 32'd3);
    host_read(BOOK_FLAGS, data);
    if (data[3] !== 1'b1) fail("parity inhibit not set");
    host_write(BOOK_CLEAR, 32'd3);
    model.clear_row(3);
    send(make_token(3, epoch, TOK_TWO_SIDED, SIDE_BID, 2040, 2140));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // A refresh that reads a corrupted row finds the error itself
    host_write(PARITY_INJECT, 32'd1);
    send(make_token(0, epoch, TOK_ONE_SIDED, SIDE_BID, 2050, 0));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    model.book_corrupt[0] = 1;
    entry = model.inst[0];
    entry.slot[2] = '{valid: 1'b1, row: 6'd21, leg: LEG_B};
    entry.slot[1].valid = 1'b0;
    commit_slots(0, entry);
    send(make_token(0, epoch, TOK_ONE_SIDED, SIDE_BID, 2060, 0));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // Instrument table, band and limits: tokens on the instrument are not
    // merged but still inhibit its pairs, until the next commit
    host_write(PARITY_INJECT, 32'd2);
    entry = model.inst[1];
    entry.slot[3] = '{valid: 1'b1, row: 6'd50, leg: LEG_A};
    commit_instrument(1, entry, 1'b0, 1);
    host_read(PARITY_INJECT, data);
    if (data !== 32'd0) fail($sformatf("parity inject reads %0d after the commit", data));
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 2070, 0));
    send(make_token(2, epoch, TOK_ONE_SIDED, SIDE_BID, 2070, 0));
    idle(3);
    @(negedge clk);
    ext_book_token = make_token(1, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 2170);
    @(negedge clk);
    ext_book_token = make_token(1, epoch, TOK_SIZE_ONLY, SIDE_ASK, 0, 0, 1, 9, 0, 0);
    @(negedge clk);
    ext_book_token = '0;
    idle(3);
    host_write(INST_READ, 32'd1, 1'b1);
    // The slots are still good, so the commit marks the old slot it moves
    entry.slot[3] = '{valid: 1'b1, row: 6'd53, leg: LEG_B};
    commit_instrument(1, entry, 1'b1);
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_ASK, 0, 2180));
    idle(3);

    // Channel, session and slots: tokens are dropped, because the lanes
    // cannot be found
    host_write(PARITY_INJECT, 32'd4);
    entry.slot[0] = '{valid: 1'b1, row: 6'd51, leg: LEG_B};
    commit_instrument(1, entry, 1'b0, 2);
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 2075, 0));
    send(make_token(3, epoch, TOK_ONE_SIDED, SIDE_BID, 2075, 0));
    idle(3);
    // The host's next commit finds the slots bad and marks no old slot
    entry.slot[0] = '{valid: 1'b1, row: 6'd52, leg: LEG_B};
    commit_instrument(1, entry, 1'b1);
    send(make_token(1, epoch, TOK_ONE_SIDED, SIDE_BID, 2085, 0));
    verdict(epoch, 1'b1);
    idle(3);
    host_read(PARITY_COUNT, data);
    if (data != model_event_count[0]) begin
      fail($sformatf("parity count %0d, model %0d", data, model_event_count[0]));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    model = new();
    errors = 0;
    checks = 0;
    limit_seen = 0;
    refresh_seen = 0;
    refresh_speculative = 0;
    remap_seen = 0;
    gate_delay = 1;
    seq_reset();
    stat_count = '{0, 0, 0};
    model_event_count = '{0, 0, 0};
    cycle = 0;
    pending_token = '0;
    host_req = '0;
    ext_book_token = '0;
    arb_all_verdict = '0;
    evt_ready = 1'b1;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "forward_back_to_back": test_forward_back_to_back();
      "speculative_verdicts": test_speculative_verdicts();
      "forward_verdict_window": test_forward_verdict_window();
      "late_size": test_late_size();
      "late_size_rollback": test_late_size_rollback();
      "band": test_band();
      "crossed": test_crossed();
      "parity": test_parity();
      "limit_fanout": test_limit_fanout();
      "random": test_random();
      "reset_mid_traffic": test_reset_mid_traffic();
      "remap": test_remap();
      "remap_directed": test_remap_directed();
      "remap_reset": test_remap_reset();
      "parity_inject": test_parity_inject();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    idle(8);
    if (model.msgs.size() != 0) fail($sformatf("%0d messages never came", model.msgs.size()));
    if (model.evts.size() != 0) fail($sformatf("%0d events never came", model.evts.size()));
    if (expected_limit.size() != 0) fail($sformatf("%0d limit updates never came", expected_limit.size()));
    if (seq_queue.size() != 0 || seq_active) fail("slot commit never finished");
    if (stat_count != model_event_count) begin
      fail($sformatf("statistics parity %0d crossed %0d band %0d, events %0d %0d %0d", stat_count[0],
                     stat_count[1], stat_count[2], model_event_count[0], model_event_count[1],
                     model_event_count[2]));
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors, %0d checks", test_name, errors, checks);
      $fatal(1, "tb_book failed");
    end
    $display("PASS %s: %0d checks, %0d limit updates, %0d marks, %0d refreshes (%0d speculative)",
             test_name, checks, limit_seen, remap_seen, refresh_seen, refresh_speculative);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog expired");
  end

endmodule
