// Unit testbench of tbt_book; +test=NAME picks the sequence
module tb_book #(
    parameter int unsigned BOOK_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS
);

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

  // Width of the route copy at the bottom of an instrument table word
  localparam int unsigned ROUTE_W = $bits(tbt_book_pkg::tbt_book_route_t);

  logic                           clk;
  logic                           rst_n;
  tbt_host_req_t                  host_req;
  tbt_host_rsp_t                  host_rsp;
  tbt_event_t                     evt;
  logic                           evt_valid;
  logic                           evt_ready;
  tbt_unit_drop_t                 evt_drop;
  tbt_msg_token_t                 ext_book_token;
  tbt_size_token_t                ext_book_size;
  logic                           book_ext_hold;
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
      .NUM_INSTRUMENTS(BOOK_INSTRUMENTS),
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
      .ext_book_size  (ext_book_size),
      .book_ext_hold  (book_ext_hold),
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
  tbt_size_token_t     pending_size;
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
  bit            seq_answered;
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

  // Table reads and refreshes waiting for a cycle without a token, whether
  // they wait under the hold, the first cycle of the current wait and the
  // longest wait under the hold
  bit            table_read_pending;
  bit            table_read_hold;
  bit            refresh_hold;
  bit            host_request_seen;
  bit            host_request_waiting;
  longint        host_request_start;
  longint        table_read_start;
  longint        host_wait_start;
  longint        host_wait_max;
  int            host_waits_behind_live;

  // Budget of cycles lost to the hold in the current stretch, as the spec
  // states it: last cycle kept, last bad mask not empty, lost so far
  localparam int unsigned HOLD_LOST_LIMIT = 2;
  bit            budget_kept;
  bit            budget_bad_last;
  int            budget_lost;
  int            host_lost_cycles;
  int            host_stretch_max;
  int            host_without_hold;
  longint        host_unheld_wait_max;

  // Commits without the slots, applied to the model in their write cycle
  typedef struct {
    int          instrument;
    model_inst_t entry;
  } expected_commit_t;

  expected_commit_t commit_queue[$];

  // Model of the risk gate's answer to a slot copy
  int            gate_delay;
  longint        gate_done_cycle;

  // Error counts from the statistics output: parity, crossed, band, foreign
  model_counts_t stat_count;

  // Event queues of the price path (0) and the size path (1): events held at
  // the start of the cycle, model events already seen, drops due on evt_drop
  // in the next cycle, and totals
  localparam int unsigned EVENT_QUEUE_DEPTH[2] = '{4, 2};
  int            queued[2];
  int            raised_seen[2];
  int            drops_due;
  int            drops_expected;
  int            drops_seen;
  int            double_drops;
  int            events_taken;

  function automatic void seq_reset();
    seq_queue = {};
    seq_active = 0;
    seq_answered = 0;
    seq_refresh_pending = 0;
    marks_by_cycle.delete();
    refresh_due = -1;
    seq_refresh_read = -1;
    seq_done_cycle = -1;
    gate_done_cycle = -1;
    table_read_pending = 0;
    table_read_hold = 0;
    refresh_hold = 0;
    host_request_seen = 0;
    host_request_waiting = 0;
    host_wait_start = -1;
    budget_kept = 0;
    budget_bad_last = 0;
    budget_lost = 0;
    commit_queue = {};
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
          seq_answered = 0;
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
        seq_answer_due = cycle + 1;
      end

      // Host answer of a slot commit, in the cycle after the gate's answer.
      // The sequence ends with it, or with its refresh record.
      if (host_rsp.ready && seq_active && !seq_answered) begin
        checks++;
        if (cycle != seq_answer_due) begin
          fail($sformatf("slot commit answered in cycle %0d, expected %0d", cycle, seq_answer_due));
        end
        seq_answered = 1;
      end
      if (seq_active && seq_answered && !seq_refresh_pending
          && (seq_lanes == '0 || refresh_due == cycle)) begin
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

      // Drops of last cycle's events
      checks++;
      if (evt_drop !== tbt_unit_drop_t'(drops_due)) begin
        fail($sformatf("evt_drop %0d, expected %0d", evt_drop, drops_due));
      end
      drops_seen += int'(evt_drop);

      // An event the model raised last cycle meets its queue in this one. A
      // pop in the same cycle makes no room for it, because the queue's ready
      // comes from a flop.
      drops_due = 0;
      for (int path = 0; path < 2; path++) begin
        int raised_now;
        raised_now = model.raised[path] - raised_seen[path];
        raised_seen[path] = model.raised[path];
        if (raised_now > 1) begin
          fail($sformatf("%0d events raised on path %0d in one cycle", raised_now, path));
        end
        if (raised_now != 0 && queued[path] == int'(EVENT_QUEUE_DEPTH[path])) begin
          drops_due++;
          if (path == 0) void'(model.evts.pop_back());
          else void'(model.size_evts.pop_back());
        end else begin
          queued[path] += raised_now;
        end
      end
      drops_expected += drops_due;
      if (drops_due == 2) double_drops++;

      // Events: the price path's and the size path's each keep their order
      if (evt_valid && evt_ready) begin
        expected_evt_t e;
        bit            size_path;
        size_path = evt.flags[3];
        events_taken++;
        if (queued[size_path] > 0) queued[size_path]--;
        if ((size_path ? model.size_evts.size() : model.evts.size()) == 0) begin
          fail($sformatf("unexpected event %s id %0d flags %b", evt.code.name(), evt.id, evt.flags));
        end else begin
          e = size_path ? model.size_evts.pop_front() : model.evts.pop_front();
          checks++;
          if (evt.code !== e.code || evt.unit !== UNIT_BOOK || evt.id !== e.id || evt.flags !== e.flags
              || evt.data0 !== e.data0 || evt.data1 !== e.data1) begin
            fail($sformatf("event %s id %0d flags %b data %h %h, expected %s id %0d flags %b data %h %h",
                           evt.code.name(), evt.id, evt.flags, evt.data0, evt.data1, e.code.name(), e.id,
                           e.flags, e.data0, e.data1));
          end
        end
      end

      if (book_time_stat.parity) stat_count[0]++;
      if (book_time_stat.crossed) stat_count[1]++;
      if (book_time_stat.band) stat_count[2]++;
      if (book_time_stat.foreign) stat_count[3]++;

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

      // Model steps: this cycle's verdict and writes, then last cycle's tokens
      model.step(arb_all_verdict);
      model.token(pending_token, arb_all_verdict, cycle);
      model.size(pending_size, arb_all_verdict);

      // A refresh read last cycle sees what a token read then would see
      if (seq_refresh_read == cycle - 1) begin
        refresh_want = model.refresh(seq.instrument, seq.entry);
        refresh_due = cycle + 1;
      end

      // A commit without the slots reaches the model in its write cycle,
      // after the size token read in the cycle before
      if (dut.host_inst_we && commit_queue.size() != 0) begin
        expected_commit_t item;
        item = commit_queue.pop_front();
        model.commit(item.instrument, item.entry);
      end

      // The instrument table read of INST_COMMIT or INST_READ, and the
      // refresh after the limits, wait from the cycle after the request (or
      // after the gate's answer). With a lost cycle left in the stretch (two
      // for a commit's table read) the hold is set in every cycle they wait,
      // their own included, and they take the first cycle without a token.
      // Otherwise they wait with the hold clear and take the stretch's end.
      // The book takes a request once the refresh of a slot commit has sent
      // its record, and an access without its cycle in HOST_WAIT_CYCLES - 1
      // cycles from the request's first cycle gives up.
      begin
        bit book_busy;
        bit free_now;
        bit stretch_end;
        int lost_now;
        bit table_now;
        bit refresh_wait;
        bit refresh_now;
        bit wait_now;
        bit hold_now;
        free_now = !ext_book_token.valid;
        stretch_end = free_now && !budget_kept && !budget_bad_last;
        lost_now = stretch_end ? 0 : budget_lost + int'(budget_kept && free_now);
        if (budget_kept && free_now) host_lost_cycles++;
        if (lost_now > host_stretch_max) host_stretch_max = lost_now;
        checks++;
        if (lost_now > HOLD_LOST_LIMIT) fail($sformatf("a stretch lost %0d cycles", lost_now));
        refresh_wait = seq_active && seq_refresh_pending && seq_done_cycle >= 0
            && cycle > seq_done_cycle;
        if (seq_done_cycle == cycle - 1 && seq_refresh_pending) refresh_hold = budget_lost < 2;
        refresh_now = refresh_wait && free_now && (refresh_hold || stretch_end);
        table_now = table_read_pending && free_now && (table_read_hold || stretch_end);
        wait_now = table_read_pending || refresh_wait;
        hold_now = (table_read_pending && table_read_hold) || (refresh_wait && refresh_hold);
        if (wait_now && host_wait_start < 0) begin
          host_wait_start = cycle;
          if (!hold_now) host_without_hold++;
        end
        if (book_ext_hold !== hold_now) begin
          fail($sformatf("hold %0d while a host access %s", book_ext_hold,
                         !wait_now ? "does not wait" : hold_now ? "waits with the budget"
                                                                : "waits without the budget"));
        end
        if (dut.host_inst_re !== table_now || dut.host_refresh !== refresh_now) begin
          fail($sformatf("table read %0d refresh %0d, expected %0d %0d", dut.host_inst_re,
                         dut.host_refresh, table_now, refresh_now));
        end
        if (table_now || refresh_now) begin
          if (!hold_now) begin
            if (cycle - host_wait_start > host_unheld_wait_max) begin
              host_unheld_wait_max = cycle - host_wait_start;
            end
          end else begin
            if (cycle - host_wait_start > host_wait_max) host_wait_max = cycle - host_wait_start;
            if (cycle - host_wait_start > 1) host_waits_behind_live++;
          end
          host_wait_start = -1;
        end
        if (table_now) table_read_pending = 0;
        if (table_read_pending && cycle - table_read_start >= HOST_WAIT_CYCLES - 1) begin
          table_read_pending = 0;
          host_wait_start = -1;
        end
        if (host_req.valid && !host_request_seen) begin
          host_request_waiting = 1;
          host_request_start = cycle;
        end
        book_busy = refresh_wait
            || (seq_refresh_read >= 0 && cycle > seq_refresh_read && cycle <= seq_refresh_read + 2);
        if (host_request_waiting && !book_busy) begin
          host_request_waiting = 0;
          if (host_req.write && (host_req.addr == INST_COMMIT || host_req.addr == INST_READ)
              && int'(host_req.wdata[INST_W-1:0]) < int'(BOOK_INSTRUMENTS)
              && cycle - host_request_start < HOST_WAIT_CYCLES - 1) begin
            table_read_pending = 1;
            table_read_start = host_request_start;
            table_read_hold = (host_req.addr == INST_COMMIT) ? lost_now == 0 : lost_now < 2;
          end
        end else if (host_request_waiting && cycle - host_request_start >= HOST_WAIT_CYCLES - 1) begin
          host_request_waiting = 0;
        end
        host_request_seen = host_req.valid && !host_rsp.ready;
        if (refresh_now) begin
          seq_refresh_pending = 0;
          seq_refresh_read = cycle;
        end
        budget_kept = book_ext_hold && !free_now;
        budget_bad_last = arb_all_verdict.bad != '0;
        budget_lost = lost_now;
        pending_token = ext_book_token;
      end
      pending_size = ext_book_size;
      model.finish_cycle(arb_all_verdict);
    end else begin
      queued = '{0, 0};
      raised_seen = model.raised;
      drops_due = 0;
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
  // are zero when the entry was never written or both copies of its slots
  // fail parity.
  function automatic void expect_slot_commit(input int instrument, input model_inst_t entry,
                                             input int corrupt = 0);
    expected_seq_t item;
    item.instrument = instrument;
    item.old_entry = (model.inst.exists(instrument) && !model.route_lost(instrument))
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

  task automatic send_size(input tbt_size_token_t tok);
    @(negedge clk);
    ext_book_size = tok;
    @(negedge clk);
    ext_book_size = '0;
  endtask

  // Tokens carry their instrument's channel unless a test says otherwise
  function automatic logic [CHANNEL_W-1:0] channel_of(input int instrument);
    return model.inst.exists(instrument) ? model.inst[instrument].channel : '0;
  endfunction

  function automatic tbt_msg_token_t make_token(int instrument, logic [EPOCH_W-1:0] epoch, bit open,
                                                tbt_token_kind_e kind, tbt_side_e side, int bid,
                                                int ask);
    tbt_msg_token_t tok;
    tok = '0;
    tok.valid = 1'b1;
    tok.kind = kind;
    tok.side = side;
    tok.epoch = epoch;
    tok.open = open;
    tok.channel = channel_of(instrument);
    tok.ctx = CTX_W'($urandom_range(0, 2));
    tok.replay = 1'($urandom);
    tok.template_id = TEMPLATE_W'($urandom);
    tok.stamp = STAMP_W'($urandom);
    tok.instrument = INST_W'(instrument);
    tok.bid_price = bid;
    tok.ask_price = ask;
    return tok;
  endfunction

  // Size tokens carry a price inside their instrument's band on every side
  // they carry, unless a test sets the prices itself
  function automatic int band_price(input int instrument);
    if (!model.inst.exists(instrument)) return 5000;
    return int'(model.inst[instrument].band_low
                + (model.inst[instrument].band_high - model.inst[instrument].band_low) / 2);
  endfunction

  function automatic tbt_size_token_t make_size(int instrument, logic [EPOCH_W-1:0] epoch, bit open,
                                                bit bid_valid, int bid_size, bit ask_valid,
                                                int ask_size);
    tbt_size_token_t tok;
    tok = '0;
    tok.bid_price = bid_valid ? band_price(instrument) : 0;
    tok.ask_price = ask_valid ? band_price(instrument) : 0;
    tok.valid = 1'b1;
    tok.bid_valid = bid_valid;
    tok.ask_valid = ask_valid;
    tok.epoch = epoch;
    tok.open = open;
    tok.channel = channel_of(instrument);
    tok.instrument = INST_W'(instrument);
    tok.bid_size = bid_size;
    tok.ask_size = ask_size;
    return tok;
  endfunction

  function automatic tbt_verdict_t one_verdict(input logic [EPOCH_W-1:0] epoch, input bit good);
    tbt_verdict_t v;
    v = '0;
    if (good) v.good[epoch] = 1'b1;
    else v.bad[epoch] = 1'b1;
    return v;
  endfunction

  task automatic verdict(input logic [EPOCH_W-1:0] epoch, input bit good);
    @(negedge clk);
    arb_all_verdict = one_verdict(epoch, good);
    @(negedge clk);
    arb_all_verdict = '0;
  endtask

  task automatic verdict_masks(input tbt_emask_t good, input tbt_emask_t bad);
    @(negedge clk);
    arb_all_verdict = '{good: good, bad: bad};
    @(negedge clk);
    arb_all_verdict = '0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Host read of a row, against the model
  task automatic check_row(input int instrument, input bit expect_error = 0);
    host_write(BOOK_READ, 32'(instrument), expect_error);
    check_row_words(instrument);
  endtask

  // Row words and flags loaded by the last BOOK_READ, against the model. The
  // committed slot and the size array's parity inhibit are not modelled.
  task automatic check_row_words(input int instrument);
    logic [31:0] data;
    logic [31:0] want_flags;
    tbt_top_t    want_committed;
    tbt_top_t    want_view;
    model_row_t  price_row;
    model_row_t  size_row;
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
    price_row = model.prices.get(instrument);
    size_row = model.sizes.get(instrument);
    want_flags = '0;
    want_flags[0] = model.prices.rows.exists(instrument);
    want_flags[1] = price_row.flagged;
    want_flags[3] = model.parity_inhibit.exists(instrument);
    want_flags[4] = model.sizes.rows.exists(instrument);
    want_flags[5] = size_row.flagged;
    if (price_row.flagged) want_flags[9:8] = price_row.epoch;
    if (size_row.flagged) want_flags[11:10] = size_row.epoch;
    host_read(BOOK_FLAGS, data);
    checks++;
    if ((data & 32'h0000_0F3B & ~{20'd0, !price_row.flagged, !price_row.flagged, 8'd0}
         & ~{20'd0, !size_row.flagged, !size_row.flagged, 10'd0}) !== want_flags) begin
      fail($sformatf("row %0d flags %h, expected %h", instrument, data, want_flags));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequences

  logic [EPOCH_W-1:0] epoch;

  // Instruments 0 to count-1, on channel instrument % 4 unless random
  task automatic setup_instruments(input int count, input bit channel_by_number = 1);
    for (int i = 0; i < count; i++) begin
      model_inst_t entry;
      entry = random_entry();
      if (channel_by_number) entry.channel = CHANNEL_W'(i % NUM_CHANNELS);
      commit_instrument(i, entry);
    end
  endtask

  // Tokens on one instrument in consecutive cycles, every kind, with size
  // tokens beside them
  task automatic test_forward_back_to_back();
    tbt_msg_token_t  tokens[$];
    tbt_size_token_t sizes[$];
    setup_instruments(4);
    epoch = 2;
    for (int round = 0; round < 20; round++) begin
      tokens = {};
      sizes = {};
      tokens.push_back(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2000 + round, 0));
      tokens.push_back(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 3000 + round));
      tokens.push_back(make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2100 + round, 2200 + round));
      tokens.push_back(make_token(2, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 1500, 1600));
      tokens.push_back(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2050 + round, 0));
      tokens.push_back(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2900 + round));
      sizes.push_back(make_size(1, epoch, 1, 1, 10 + round, 0, 0));
      sizes.push_back(make_size(1, epoch, 1, 0, 0, 1, 20 + round));
      sizes.push_back(make_size(2, epoch, 1, 1, 5, 1, 6));
      sizes.push_back(make_size(1, epoch, 1, 1, 7, 1, 8 + round));
      sizes.push_back(make_size(1, epoch, 1, 0, 0, 1, 9));
      @(negedge clk);
      foreach (tokens[t]) begin
        ext_book_token = tokens[t];
        ext_book_size = (t < sizes.size()) ? sizes[t] : '0;
        @(negedge clk);
      end
      ext_book_token = '0;
      ext_book_size = '0;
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
    epoch = 1;
    for (int gap = 0; gap < 6; gap++) begin
      for (int good = 0; good < 2; good++) begin
        send(make_token(0, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 3000 + gap, 3500 + good));
        send_size(make_size(0, epoch, 1, 1, gap, 1, good));
        @(negedge clk);
        ext_book_token = make_token(0, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 3600 + gap);
        ext_book_size = make_size(0, epoch, 1, 0, 0, 1, 50 + gap);
        @(negedge clk);
        ext_book_token = '0;
        ext_book_size = '0;
        idle(gap);
        arb_all_verdict = one_verdict(epoch, good);
        @(negedge clk);
        arb_all_verdict = '0;
        // A token of the next frame reads in F+2 and must see the committed row
        ext_book_token = make_token(0, epoch + 1, 1, TOK_ONE_SIDED, SIDE_BID, 3100 + gap, 0);
        ext_book_size = make_size(0, epoch + 1, 1, 1, 70 + gap, 0, 0);
        @(negedge clk);
        ext_book_token = '0;
        ext_book_size = '0;
        epoch++;
        verdict(epoch, 1'b1);
        epoch++;
        idle(3);
        check_row(0);
      end
    end
    // Rows read by the host while an epoch is open show both copies
    send(make_token(3, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 4000, 4100));
    send_size(make_size(3, epoch, 1, 1, 40, 1, 41));
    idle(3);
    check_row(3);
    verdict(epoch, 1'b0);
    idle(2);
    check_row(3);
  endtask

  // A second token on the row 1 to 5 cycles behind the first, with the first
  // one's verdict in each cycle around it, so every write in flight meets a
  // verdict. A second token after the verdict is a new frame's, or a late one
  // of the first frame with open clear.
  task automatic test_forward_verdict_window();
    logic [EPOCH_W-1:0] second_epoch;
    bit                 second_open;
    setup_instruments(2);
    epoch = 0;
    for (int distance = 1; distance <= 5; distance++) begin
      for (int offset = 0; offset <= distance + 2; offset++) begin
        for (int good = 0; good < 2; good++) begin
          for (int late = 0; late < 2; late++) begin
            second_epoch = epoch;
            second_open = 1;
            if (distance > offset) begin
              if (good && late) second_open = 0;
              else second_epoch = epoch + 1;
            end
            for (int step = 0; step <= distance + 2; step++) begin
              ext_book_token  = '0;
              ext_book_size   = '0;
              arb_all_verdict = '0;
              if (step == 0) begin
                ext_book_token = make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000 + distance,
                                            2500 + offset);
                ext_book_size = make_size(1, epoch, 1, 1, 1 + good, 1, 1);
              end
              if (step == distance) begin
                ext_book_token = make_token(1, second_epoch, second_open, TOK_ONE_SIDED, SIDE_BID,
                                            2100 + offset, 0);
                ext_book_size = make_size(1, second_epoch, second_open, 1, 10 + distance, 0, 0);
                // The row read waits behind the writes in flight
                fork
                  host_write(BOOK_READ, 32'd1);
                join_none
              end
              if (step == offset) begin
                arb_all_verdict = one_verdict(epoch, good);
              end
              @(negedge clk);
            end
            ext_book_token  = '0;
            ext_book_size   = '0;
            arb_all_verdict = '0;

            wait fork;
            check_row_words(1);
            if (second_epoch != epoch || offset > distance + 2) verdict(second_epoch, 1'b1);
            epoch = epoch + 2;
          end
        end
      end
    end
  endtask

  // Sizes of a frame that has closed good, and of a replay, go to the committed copy
  task automatic test_late_size();
    setup_instruments(4);
    epoch = 3;
    for (int round = 0; round < 8; round++) begin
      send(make_token(2, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 5000, 5100 + round));
      fork
        verdict(epoch, 1'b1);
        begin
          idle(round % 3);
          @(negedge clk);
          ext_book_size = make_size(2, epoch, 1, 1, 100 + round, 1, 200);
          @(negedge clk);
          ext_book_size = make_size(2, epoch, 0, 0, 0, 1, 300 + round);
          @(negedge clk);
          ext_book_size = '0;
        end
      join
      epoch++;
      idle(3);
      check_row(2);
      // Replayed frame: no epoch, every token closed
      send(make_token(2, 0, 0, TOK_ONE_SIDED, SIDE_ASK, 0, 5200 + round));
      send_size(make_size(2, 0, 0, 0, 0, 1, 7 + round));
      idle(3);
      check_row(2);
    end
  endtask

  // Late tokens of frame K, closed good, land behind the first tokens of frame
  // K+1 on the same rows. They update both copies, so they survive K+1's
  // rollback, and K+1's good verdict keeps them on top of its own.
  task automatic test_late_rollback();
    setup_instruments(4);
    epoch = 0;
    for (int gap = 0; gap < 4; gap++) begin
      for (int delay = 0; delay < 3; delay++) begin
        for (int good = 0; good < 2; good++) begin
          // Frame K
          @(negedge clk);
          ext_book_token = make_token(3, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 6000 + gap, 6500 + delay);
          ext_book_size = make_size(3, epoch, 1, 1, 11, 1, 12);
          @(negedge clk);
          ext_book_token = '0;
          ext_book_size = '0;
          arb_all_verdict = one_verdict(epoch, 1'b1);
          @(negedge clk);
          arb_all_verdict = '0;
          idle(gap);
          // Frame K+1 on the same rows, then K's late tokens
          @(negedge clk);
          ext_book_token = make_token(3, epoch + 1, 1, TOK_TWO_SIDED, SIDE_BID, 6001 + gap, 6501);
          ext_book_size = make_size(3, epoch + 1, 1, 1, 77, 1, 78);
          @(negedge clk);
          ext_book_token = make_token(3, epoch, 0, TOK_ONE_SIDED, SIDE_ASK, 0, 6600 + gap);
          ext_book_size = make_size(3, epoch, 0, 0, 0, 1, 400 + 10 * gap + delay);
          @(negedge clk);
          ext_book_token = '0;
          ext_book_size = '0;
          idle(delay);
          verdict(epoch + 1, good);
          epoch += 2;
          idle(3);
          check_row(3);
        end
      end
    end
  endtask

  task automatic test_band();
    logic [31:0] count;
    setup_instruments(4);
    epoch = 1;
    send(make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 999, 0));
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 9001));
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 1000, 0));
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 9000));
    send(make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 90000));
    // A side the token does not carry is not checked
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 1500, 1));
    send_size(make_size(1, epoch, 1, 1, 1, 1, 99999));
    verdict(epoch, 1'b1);
    idle(4);
    check_row(1);
    host_read(BAND_COUNT, count);
    if (count != 3) fail($sformatf("band count %0d", count));
  endtask

  task automatic test_crossed();
    logic [31:0] count;
    setup_instruments(4);
    epoch = 2;
    send(make_token(0, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    send(make_token(0, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2100, 0));
    send(make_token(0, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2150, 0));
    send(make_token(0, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2200));
    send(make_token(0, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 3000, 2000));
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
    epoch = 0;
    send(make_token(3, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    send_size(make_size(3, epoch, 1, 1, 30, 1, 31));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    dut.u_price.u_ram.g_flops.mem[3][17] = !dut.u_price.u_ram.g_flops.mem[3][17];
    model.prices.corrupt[3] = 1;
    send(make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2050, 0));
    send(make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2070));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    check_row(3);
    host_write(BOOK_READ, 32'd3);
    host_read(BOOK_FLAGS, data);
    if (data[3] !== 1'b1) fail("parity inhibit not set");
    host_write(BOOK_CLEAR, 32'd3);
    model.clear_row(3);
    send(make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2080));
    idle(3);

    // Size row: the host read answers an error and the sizes read as zero,
    // then a size token finds the error, merges into zeros and repairs it
    send_size(make_size(2, epoch, 1, 1, 20, 1, 21));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    dut.u_sizes.u_array.u_ram.g_flops.mem[2][40] = !dut.u_sizes.u_array.u_ram.g_flops.mem[2][40];
    model.sizes.corrupt[2] = 1;
    check_row(2, 1'b1);
    send_size(make_size(2, epoch, 1, 0, 0, 1, 22));
    idle(3);
    check_row(2);

    // Instrument table, a bit of the limits above the route copy
    dut.u_inst_ram.g_flops.mem[2][ROUTE_W+6] = !dut.u_inst_ram.g_flops.mem[2][ROUTE_W+6];
    model.inst_corrupt[2] = 1;
    send(make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2000, 0));
    idle(3);
    host_write(INST_READ, 32'd2, 1'b1);
    entry = random_entry();
    entry.channel = 2'd2;
    commit_instrument(2, entry, 1'b1);
    send(make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2000, 0));
    verdict(epoch, 1'b1);
    idle(3);
    host_read(PARITY_COUNT, data);
    if (data != 3) fail($sformatf("parity count %0d", data));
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
    send(make_token(5, 1, 1, TOK_TWO_SIDED, SIDE_BID, 20, 30));
    verdict(1, 1'b1);
    idle(4);
  endtask

  task automatic reset_testbench();
    model = new();
    expected_limit = {};
    seq_reset();
    stat_count = '{0, 0, 0, 0};
    pending_token = '0;
    pending_size = '0;
  endtask

  // Reset with tokens in flight, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    setup_instruments(4);
    epoch = 1;
    for (int round = 0; round < 3; round++) begin
      @(negedge clk);
      for (int t = 0; t < 5 + round; t++) begin
        ext_book_token = make_token(t % 4, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000 + t, 2100 + t);
        ext_book_size = make_size((t + 1) % 4, epoch, 1, 1, t, 1, t);
        @(negedge clk);
      end
      // Reset lands with the last tokens in cycles 7 and 8, in an open or a closing epoch
      if (round == 1) begin
        arb_all_verdict = one_verdict(epoch, 1'b1);
        @(negedge clk);
      end
      rst_n = 1'b0;
      ext_book_token = '0;
      ext_book_size = '0;
      arb_all_verdict = '0;
      reset_testbench();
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
      send(make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
      send_size(make_size(1, epoch, 1, 1, 3, 1, 4));
      idle(3);
      setup_instruments(4);
      for (int i = 0; i < 4; i++) check_row(i);
      send(make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 3000));
      send_size(make_size(2, epoch, 1, 1, 5, 0, 0));
      verdict(epoch, 1'b1);
      epoch++;
      idle(3);
      check_row(2);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Frames of several channels at once, as the merged stream makes them: at
  // most one open frame per channel and three open in all, the lowest free id
  // first, an id free again in the cycle after its verdict, late tokens of a
  // frame that closed good with open clear, and replays with no id.

  typedef struct {
    bit                 active;
    bit                 open;
    logic [EPOCH_W-1:0] epoch;
    int                 late_left;
  } frame_t;

  frame_t     frames[NUM_CHANNELS];
  tbt_emask_t ids_in_use;
  int         random_instruments;

  function automatic int pick_instrument(int channel);
    return channel + NUM_CHANNELS * $urandom_range(0, random_instruments / NUM_CHANNELS - 1);
  endfunction

  // One cycle of frame traffic; verdicts end frames with the given odds
  task automatic frame_cycle(input int token_odds, input int verdict_odds, input int bad_odds,
                             input bit early_tokens);
    tbt_verdict_t v;
    int           open_count;
    int           channel;
    int           instrument;
    v = '0;
    ext_book_token = '0;
    ext_book_size = '0;

    // Tokens of the active frames
    channel = $urandom_range(0, NUM_CHANNELS - 1);
    if (frames[channel].active && $urandom_range(0, 99) < token_odds) begin
      instrument = pick_instrument(channel);
      ext_book_token = make_token(instrument, frames[channel].epoch, frames[channel].open,
                                  tbt_token_kind_e'($urandom_range(0, 1)), tbt_side_e'($urandom),
                                  $urandom_range(900, 9100), $urandom_range(900, 9100));
      ext_book_token.early = early_tokens && 1'($urandom);
    end
    channel = $urandom_range(0, NUM_CHANNELS - 1);
    if (frames[channel].active && $urandom_range(0, 99) < token_odds) begin
      instrument = pick_instrument(channel);
      ext_book_size = make_size(instrument, frames[channel].epoch, frames[channel].open,
                                1'($urandom), $urandom_range(1, 99), 1'($urandom),
                                $urandom_range(1, 99));
    end

    // Verdicts, several in one cycle at times
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (frames[c].active && frames[c].open && $urandom_range(0, 99) < verdict_odds) begin
        if ($urandom_range(0, 99) < bad_odds) begin
          v.bad[frames[c].epoch] = 1'b1;
          frames[c].active = 0;
        end else begin
          v.good[frames[c].epoch] = 1'b1;
          frames[c].open = 0;
          frames[c].late_left = $urandom_range(0, 4);
        end
      end else if (frames[c].active && !frames[c].open) begin
        if (frames[c].late_left == 0) frames[c].active = 0;
        else frames[c].late_left--;
      end
    end
    arb_all_verdict = v;

    // New frames take the lowest free id from the next cycle on. A frame of
    // a channel whose last frame still sends late tokens replaces it, so
    // those late tokens stop.
    open_count = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (frames[c].active && frames[c].open) open_count++;
    end
    ids_in_use = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (frames[c].active && frames[c].open) ids_in_use[frames[c].epoch] = 1'b1;
    end
    ids_in_use |= v.good | v.bad;
    @(negedge clk);
    channel = $urandom_range(0, NUM_CHANNELS - 1);
    if (!(frames[channel].active && frames[channel].open) && $urandom_range(0, 3) == 0) begin
      if ($urandom_range(0, 5) == 0) begin
        frames[channel] = '{active: 1, open: 0, epoch: '0, late_left: $urandom_range(2, 10)};
      end else if (open_count < 3 && ids_in_use != '1) begin
        for (int id = NUM_EPOCHS - 1; id >= 0; id--) begin
          if (!ids_in_use[id]) frames[channel].epoch = EPOCH_W'(id);
        end
        frames[channel].active = 1;
        frames[channel].open = 1;
      end
    end
  endtask

  // Ends every open frame good, then lets the pipelines drain
  task automatic frames_close();
    tbt_verdict_t v;
    v = '0;
    ext_book_token = '0;
    ext_book_size = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (frames[c].active && frames[c].open) v.good[frames[c].epoch] = 1'b1;
      frames[c].active = 0;
    end
    arb_all_verdict = v;
    @(negedge clk);
    arb_all_verdict = '0;
    idle(4);
  endtask

  task automatic test_random();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 300;
    random_instruments = 8;
    setup_instruments(random_instruments);
    foreach (frames[c]) frames[c] = '{active: 0, open: 0, epoch: '0, late_left: 0};
    for (int round = 0; round < rounds; round++) begin
      repeat ($urandom_range(5, 30)) frame_cycle(70, 8, 30, 1);
      if (round % 10 == 0) begin
        frames_close();
        check_row($urandom_range(0, random_instruments - 1));
      end
    end
    frames_close();
    for (int i = 0; i < random_instruments; i++) check_row(i);
  endtask

  // Two open frames of different channels write rows in interleaved cycles,
  // and both verdicts come in one cycle, each order of good and bad, 0 to 4
  // cycles after the last token
  task automatic test_two_channels();
    setup_instruments(8);
    for (int order = 0; order < 2; order++) begin
      for (int delay = 0; delay < 5; delay++) begin
        logic [EPOCH_W-1:0] first;
        logic [EPOCH_W-1:0] second;
        tbt_emask_t         good;
        tbt_emask_t         bad;
        first = EPOCH_W'(delay % 2);
        second = EPOCH_W'(2 + delay % 2);
        @(negedge clk);
        for (int step = 0; step < 8; step++) begin
          // Channel 0 has instruments 0 and 4, channel 1 has 1 and 5
          if (step % 2 == 0) begin
            ext_book_token = make_token(4 * (step / 4), first, 1, TOK_TWO_SIDED, SIDE_BID,
                                        2000 + 10 * delay + step, 3000 + step);
            ext_book_size = make_size(1 + 4 * (step / 4), second, 1, 1, 100 + step, 1, 200 + delay);
          end else begin
            ext_book_token = make_token(1 + 4 * (step / 4), second, 1, TOK_ONE_SIDED,
                                        tbt_side_e'(step % 4 == 1), 2500 + step, 2600 + step);
            ext_book_size = make_size(4 * (step / 4), first, 1, step % 4 == 1, 300 + step, 1,
                                      400 + delay);
          end
          @(negedge clk);
        end
        ext_book_token = '0;
        ext_book_size = '0;
        idle(delay);
        good = '0;
        bad = '0;
        good[order ? second : first] = 1'b1;
        bad[order ? first : second] = 1'b1;
        verdict_masks(good, bad);
        idle(3);
        for (int i = 0; i < 2; i++) begin
          check_row(i);
          check_row(i + 4);
        end
      end
    end
  endtask

  // A price or size token whose channel is not its instrument's is dropped,
  // counted and reported, alone or both in one cycle
  task automatic test_foreign();
    logic [31:0] data;
    tbt_msg_token_t  tok;
    tbt_size_token_t size;
    setup_instruments(4);
    epoch = 1;
    send(make_token(2, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    send_size(make_size(2, epoch, 1, 1, 5, 1, 6));
    for (int round = 0; round < 4; round++) begin
      tok = make_token(2, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2200 + round, 2300);
      tok.channel = (round % 2) ? 2'd0 : 2'd3;
      size = make_size(2, epoch, 1, 1, 50 + round, 1, 60);
      size.channel = (round % 2) ? 2'd1 : 2'd3;
      @(negedge clk);
      if (round != 1) ext_book_token = tok;
      if (round != 0) ext_book_size = size;
      @(negedge clk);
      ext_book_token = '0;
      ext_book_size = '0;
      // The next token of the right channel still merges
      send(make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2150 + round));
    end
    verdict(epoch, 1'b1);
    idle(4);
    check_row(2);
    if (stat_count[3] != model.counts[3] || stat_count[3] != 6) begin
      fail($sformatf("foreign pulses %0d, model %0d", stat_count[3], model.counts[3]));
    end

    // A price and a size mismatch shown in one cycle pulse foreign in that
    // token's cycles 9 and 10
    begin
      logic [7:0] pulses;
      epoch++;
      tok = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2400, 0);
      tok.channel = 2'd2;
      size = make_size(1, epoch, 1, 1, 70, 0, 0);
      size.channel = 2'd3;
      pulses = '0;
      @(negedge clk);
      ext_book_token = tok;
      ext_book_size = size;
      for (int offset = 1; offset <= 8; offset++) begin
        @(negedge clk);
        ext_book_token = '0;
        ext_book_size = '0;
        pulses[offset-1] = book_time_stat.foreign;
      end
      checks++;
      if (pulses !== 8'b0000_1100) begin
        fail($sformatf("foreign pulses %b after a price and a size mismatch, expected 00001100",
                       pulses));
      end
      verdict(epoch, 1'b1);
    end
  endtask

  // Sizes land before and after their message's price, the frame goes good
  // or bad, and the host reads the row back
  task automatic test_sizes();
    setup_instruments(4);
    epoch = 0;
    for (int round = 0; round < 12; round++) begin
      int lead;
      bit good;
      lead = round % 3;
      good = round % 2;
      send(make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 4000 + round, 4100));
      @(negedge clk);
      // lead 0: sizes first, 1: same cycle, 2: after the price
      if (lead == 0) begin
        ext_book_size = make_size(1, epoch, 1, 1, 10 + round, 1, 20 + round);
        @(negedge clk);
        ext_book_size = '0;
      end
      ext_book_token = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 4050 + round, 0);
      if (lead == 1) ext_book_size = make_size(1, epoch, 1, 1, 10 + round, 1, 20 + round);
      @(negedge clk);
      ext_book_token = '0;
      ext_book_size = '0;
      if (lead == 2) begin
        idle(round % 4);
        ext_book_size = make_size(1, epoch, 1, 1, 10 + round, 0, 0);
        @(negedge clk);
        ext_book_size = make_size(1, epoch, 1, 0, 0, 1, 20 + round);
        @(negedge clk);
        ext_book_size = '0;
      end
      idle(2);
      check_row(1);
      verdict(epoch, good);
      idle(2);
      check_row(1);
      epoch++;
    end
  endtask

  // Early tokens are shown one cycle ahead and keep the two-cycle budget.
  // Line B's token of the same cycle follows through the merge register, or
  // the same frame's next token on the same row.
  task automatic test_early();
    tbt_msg_token_t tok;
    bit             same_row;
    setup_instruments(4);
    epoch = 0;
    for (int round = 0; round < 8; round++) begin
      same_row = round < 4 && round % 2 == 1;
      @(negedge clk);
      tok = make_token(0, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000 + round, 2500);
      tok.early = 1'b1;
      ext_book_token = tok;
      if (round >= 4) arb_all_verdict = one_verdict(epoch, round % 2);
      @(negedge clk);
      arb_all_verdict = '0;
      if (same_row) begin
        ext_book_token = make_token(0, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2600 + round);
      end else begin
        ext_book_token = make_token(1, epoch + 1, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2600 + round);
      end
      @(negedge clk);
      ext_book_token = '0;
      if (round < 4) verdict(epoch, 1'b1);
      if (!same_row) verdict(epoch + 1, 1'b1);
      idle(3);
      check_row(0);
      check_row(1);
      epoch += 2;
    end
  endtask

  // The verdict of a token's own epoch while the token is in the book: in
  // its input cycle (cycle 6), in the merge cycle (7), in the message cycle
  // (8) and one cycle later, good and bad, with a size token beside it
  task automatic test_verdict_pipeline();
    setup_instruments(4);
    epoch = 0;
    for (int offset = 0; offset < 4; offset++) begin
      for (int good = 0; good < 2; good++) begin
        for (int flagged = 0; flagged < 2; flagged++) begin
          // Half the cases start from a row the frame already flagged
          if (flagged) begin
            send(make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 3900 + offset));
            send_size(make_size(3, epoch, 1, 0, 0, 1, 90 + offset));
          end
          @(negedge clk);
          for (int step = 0; step < 5; step++) begin
            ext_book_token = '0;
            ext_book_size = '0;
            arb_all_verdict = '0;
            if (step == 0) begin
              ext_book_token = make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 3000 + 10 * offset + good,
                                          0);
              ext_book_size = make_size(3, epoch, 1, 1, 40 + offset, 0, 0);
            end
            if (step == offset) arb_all_verdict = one_verdict(epoch, good);
            @(negedge clk);
          end
          arb_all_verdict = '0;
          idle(3);
          check_row(3);
          epoch++;
        end
      end
    end
  endtask


  // BOOK_CLEAR against the datapath on its own row. The request goes out on
  // a falling edge, the next cycle is the free one the clear waits for, and
  // the answer comes in the cycle after. A good verdict in the free cycle
  // still reaches both rows and swaps their committed slots, one in the
  // answer cycle loses to the clear, and a token in the answer cycle merges
  // into empty rows.
  task automatic test_clear_timing();
    logic [31:0] data;
    bit          swapped;
    setup_instruments(4);
    epoch = 0;
    for (int offset = 0; offset < 2; offset++) begin
      for (int with_token = 0; with_token < 2; with_token++) begin
        send(make_token(2, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000 + offset, 2100 + with_token));
        send_size(make_size(2, epoch, 1, 1, 50 + offset, 1, 60 + with_token));
        idle(4);
        fork
          host_write(BOOK_CLEAR, 32'd2);
          begin
            @(negedge clk);
            @(negedge clk);
            if (offset == 1) @(negedge clk);
            arb_all_verdict = one_verdict(epoch, 1'b1);
            if (offset == 0) begin
              @(negedge clk);
              arb_all_verdict = '0;
            end
            if (with_token) begin
              ext_book_token = make_token(2, epoch + 1, 0, TOK_ONE_SIDED, SIDE_ASK, 0, 2500 + offset);
              ext_book_size = make_size(2, epoch + 1, 0, 0, 0, 1, 70 + offset);
            end
            @(negedge clk);
            arb_all_verdict = '0;
            ext_book_token = '0;
            ext_book_size = '0;
          end
        join
        model.clear_row(2);
        idle(3);
        check_row(2);

        // A token write clears the pointer again
        swapped = offset == 0 && !with_token;
        host_read(BOOK_FLAGS, data);
        checks++;
        if (data[2] !== swapped || data[6] !== swapped) begin
          fail($sformatf("clear with verdict offset %0d token %0d: flags %h", offset, with_token, data));
        end
        epoch++;
      end
    end
  endtask

  // A book smaller than the instrument field: tokens past the last
  // instrument are dropped, even where their low bits name a real row, and
  // host commands on them answer an error
  task automatic test_out_of_range();
    logic [31:0] data;
    bit          error;
    setup_instruments(BOOK_INSTRUMENTS);
    epoch = 1;
    for (int i = 0; i < int'(BOOK_INSTRUMENTS); i++) begin
      send(make_token(i, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000 + i, 2100));
      send_size(make_size(i, epoch, 1, 1, 10 + i, 1, 20));
    end
    for (int round = 0; round < 16; round++) begin
      int             instrument;
      tbt_msg_token_t tok;
      tbt_size_token_t size;
      instrument = (round < 8) ? int'(BOOK_INSTRUMENTS) + round : $urandom_range(BOOK_INSTRUMENTS, 1023);
      tok = make_token(instrument, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 3000 + round, 3100);
      tok.channel = channel_of(instrument % BOOK_INSTRUMENTS);
      size = make_size(instrument, epoch, 1, 1, 50 + round, 1, 60);
      size.channel = tok.channel;
      @(negedge clk);
      ext_book_token = tok;
      ext_book_size = size;
      @(negedge clk);
      ext_book_token = '0;
      ext_book_size = '0;
    end
    verdict(epoch, 1'b1);
    idle(4);
    for (int i = 0; i < int'(BOOK_INSTRUMENTS); i++) check_row(i);
    host_write(BOOK_READ, 32'(BOOK_INSTRUMENTS), 1'b1);
    host_write(BOOK_CLEAR, 32'(BOOK_INSTRUMENTS), 1'b1);
    host_write(INST_READ, 32'(BOOK_INSTRUMENTS), 1'b1);
    host_write(INST_COMMIT, 32'h007F_0000 | 32'(BOOK_INSTRUMENTS), 1'b1);
    host_access(1'b0, BAND_COUNT, '0, data, error);
    if (error || data != 0) fail($sformatf("band count %0d error %0d", data, error));
  endtask

  // A quote outside the band leaves both rows as they were, whether its size
  // token lands before, with or after its price token, and a quote inside
  // the band writes both. The size path raises no event for the sizes it
  // drops, so only the price tokens count.
  function automatic tbt_size_token_t quote_size(int instrument, logic [EPOCH_W-1:0] token_epoch,
                                                 tbt_msg_token_t price, int bid_size, int ask_size);
    bit bid_carried;
    bit ask_carried;
    tbt_size_token_t size;
    bid_carried = price.kind == TOK_TWO_SIDED || price.side == SIDE_BID;
    ask_carried = price.kind == TOK_TWO_SIDED || price.side == SIDE_ASK;
    size = make_size(instrument, token_epoch, 1, bid_carried, bid_size, ask_carried, ask_size);
    size.bid_price = bid_carried ? price.bid_price : 0;
    size.ask_price = ask_carried ? price.ask_price : 0;
    return size;
  endfunction

  task automatic send_quote(input tbt_msg_token_t price, input tbt_size_token_t size,
                            input int lead);
    // lead 0: size two cycles ahead, 1: same cycle, 2: three cycles behind
    @(negedge clk);
    if (lead == 0) begin
      ext_book_size = size;
      @(negedge clk);
      ext_book_size = '0;
      @(negedge clk);
    end
    ext_book_token = price;
    if (lead == 1) ext_book_size = size;
    @(negedge clk);
    ext_book_token = '0;
    ext_book_size  = '0;
    if (lead == 2) begin
      idle(2);
      ext_book_size = size;
      @(negedge clk);
      ext_book_size = '0;
    end
  endtask

  task automatic test_band_sizes();
    logic [31:0]     count;
    tbt_msg_token_t  price;
    int              drops;
    setup_instruments(4);
    epoch = 1;
    drops = 0;
    price = make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100);
    send_quote(price, quote_size(1, epoch, price, 100, 200), 1);
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    check_row(1);
    for (int lead = 0; lead < 3; lead++) begin
      for (int open = 0; open < 2; open++) begin
        // Two-sided with the bid below the band, then with the ask above it
        price = make_token(1, epoch, open, TOK_TWO_SIDED, SIDE_BID, 999, 2100);
        send_quote(price, quote_size(1, epoch, price, 555, 556), lead);
        price = make_token(1, epoch, open, TOK_TWO_SIDED, SIDE_BID, 2000, 9001);
        send_quote(price, quote_size(1, epoch, price, 557, 558), lead);
        // One-sided bid and ask outside the band
        price = make_token(1, epoch, open, TOK_ONE_SIDED, SIDE_BID, 9500, 0);
        send_quote(price, quote_size(1, epoch, price, 777, 0), lead);
        price = make_token(1, epoch, open, TOK_ONE_SIDED, SIDE_ASK, 3000, 500);
        send_quote(price, quote_size(1, epoch, price, 0, 778), lead);
        drops += 4;
        idle(3);
        check_row(1);
        // Inside the band, at both edges, with the side not carried out of it
        price = make_token(1, epoch, open, TOK_TWO_SIDED, SIDE_BID, 1000, 9000);
        send_quote(price, quote_size(1, epoch, price, 10 + lead, 20 + open), lead);
        price = make_token(1, epoch, open, TOK_ONE_SIDED, SIDE_ASK, 12, 8000);
        send_quote(price, quote_size(1, epoch, price, 0, 30 + lead), lead);
        idle(3);
        check_row(1);
        verdict(epoch, 1'b1);
        epoch++;
        idle(3);
        check_row(1);
      end
    end
    host_read(BAND_COUNT, count);
    checks++;
    if (count != drops || stat_count[2] != drops) begin
      fail($sformatf("band count %0d and %0d pulses, expected %0d", count, stat_count[2], drops));
    end
  endtask

  // A band commit between size tokens: a token read before the write cycle
  // checks the old band, one read in it or later the new one
  task automatic test_band_commit();
    model_inst_t entry;
    setup_instruments(4);
    epoch = 0;
    for (int offset = 0; offset < 8; offset++) begin
      entry = model.inst[2];
      entry.band_low = (offset % 2) ? 32'd1000 : 32'd3000;
      entry.band_high = (offset % 2) ? 32'd9000 : 32'd4000;
      host_write(INST_BAND_LOW, entry.band_low);
      host_write(INST_BAND_HIGH, entry.band_high);
      fork
        begin
          idle(offset / 2);
          commit_queue.push_back('{instrument: 2, entry: entry});
          host_write(INST_COMMIT, 32'h0004_0002);
        end
        begin
          // Prices inside the wide band only, sizes of every step apart
          for (int step = 0; step < 10; step++) begin
            tbt_msg_token_t price;
            price = make_token(2, epoch, 0, TOK_ONE_SIDED, SIDE_BID, 2000 + step, 0);
            ext_book_size = quote_size(2, epoch, price, 100 * offset + step, 0);
            ext_book_size.open = 1'b0;
            @(negedge clk);
          end
          ext_book_size = '0;
        end
      join
      idle(3);
      check_row(2);
    end
  endtask

  // The size path's band copy with bad parity: size tokens on the entry are
  // dropped with EVT_PARITY (bits 3 and 1) after the channel check and
  // before the band check, its price tokens are not affected, and the next
  // commit repairs it. The limits bit of PARITY_INJECT reaches the copy too,
  // so a quote on an entry with bad limits parity writes neither row.
  task automatic test_band_copy_parity();
    logic [31:0]     data;
    model_inst_t     entry;
    tbt_msg_token_t  price;
    tbt_size_token_t size;
    setup_instruments(4);
    epoch = 2;
    for (int i = 1; i < 4; i++) begin
      price = make_token(i, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000 + i, 2100);
      send_quote(price, quote_size(i, epoch, price, 40 + i, 50 + i), 1);
    end
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // Copy alone, through bit 5
    host_write(PARITY_INJECT, 32'h20);
    host_read(PARITY_INJECT, data);
    if (data !== 32'h20) fail($sformatf("parity inject reads %h before the commit", data));
    entry = model.inst[1];
    commit_instrument(1, entry, 1'b0, 8);
    host_read(PARITY_INJECT, data);
    if (data !== 32'd0) fail($sformatf("parity inject reads %h after the commit", data));
    for (int lead = 0; lead < 3; lead++) begin
      price = make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2200 + lead, 2300);
      send_quote(price, quote_size(1, epoch, price, 60 + lead, 70), lead);
    end
    // Outside the band it is still the parity that is reported, and a token
    // of another channel is a mismatch first
    price = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 9999, 0);
    send_quote(price, quote_size(1, epoch, price, 80, 0), 1);
    size = quote_size(1, epoch, make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2400, 0), 81, 0);
    size.channel = CHANNEL_W'(model.inst[1].channel + 1);
    send_size(size);
    price = make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2500);
    send_quote(price, quote_size(2, epoch, price, 0, 90), 1);
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    check_row(1);
    check_row(2);
    host_write(INST_READ, 32'd1);
    commit_instrument(1, entry);
    price = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2600);
    send_quote(price, quote_size(1, epoch, price, 0, 91), 2);
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    check_row(1);

    // Band and limits through bit 1: the price token is sent unmerged with
    // inhibit, and its sizes are dropped by the copy
    host_write(PARITY_INJECT, 32'h02);
    entry = model.inst[3];
    commit_instrument(3, entry, 1'b0, 9);
    for (int lead = 0; lead < 3; lead++) begin
      price = make_token(3, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2700 + lead, 2800);
      send_quote(price, quote_size(3, epoch, price, 92 + lead, 95), lead);
    end
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    check_row(3);
    commit_instrument(3, entry, 1'b1);

    // A fault stored in the copy itself
    dut.u_sizes.u_band_ram.g_flops.mem[3][7] = !dut.u_sizes.u_band_ram.g_flops.mem[3][7];
    model.inst_corrupt[3] = 8;
    price = make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2900, 0);
    send_quote(price, quote_size(3, epoch, price, 99, 0), 0);
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    check_row(3);
    commit_instrument(3, entry);
    price = make_token(3, epoch, 0, TOK_ONE_SIDED, SIDE_BID, 2950, 0);
    send_quote(price, quote_size(3, epoch, price, 98, 0), 1);
    idle(4);
    check_row(3);
    host_read(PARITY_COUNT, data);
    if (data != model.counts[0]) begin
      fail($sformatf("parity count %0d, model %0d", data, model.counts[0]));
    end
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

  task automatic commit_slots(input int instrument, input model_inst_t entry, input int corrupt = 0,
                              input bit expect_error = 0);
    host_write(INST_SLOTS, slot_bits(entry));
    expect_slot_commit(instrument, entry, corrupt);
    host_write(INST_COMMIT, 32'h0002_0000 | 32'(instrument), expect_error);
  endtask

  // Slot commits while tokens on the instrument and on others run, with a
  // verdict somewhere in the sequence and the gate's answer 1 to 6 cycles late
  task automatic test_remap();
    int rounds;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 60;
    setup_instruments(6);
    epoch = EPOCH_W'($urandom);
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
            arb_all_verdict = (step == verdict_step) ? one_verdict(epoch, good) : '0;
            if ($urandom_range(0, 2) != 0 || (step >= burst_start && step < burst_start + burst_length)) begin
              ext_book_token = make_token(target, token_epoch, 1, tbt_token_kind_e'($urandom_range(0, 1)),
                                          tbt_side_e'($urandom), $urandom_range(900, 9100),
                                          $urandom_range(900, 9100));
            end else begin
              ext_book_token = '0;
            end
            ext_book_size = $urandom_range(0, 1) ? make_size(target, token_epoch, 1, 1'($urandom),
                                                              $urandom_range(1, 99), 1'($urandom),
                                                              $urandom_range(1, 99)) : '0;
            @(negedge clk);
          end
          ext_book_token  = '0;
          ext_book_size   = '0;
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
    epoch = 2;
    send(make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    send_size(make_size(1, epoch, 1, 1, 5, 1, 6));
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
          ext_book_token = make_token(step % 3, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2000 + step, 0);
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
    send(make_token(3, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 3000, 3100));
    send_size(make_size(3, epoch, 1, 1, 7, 1, 8));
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
          ext_book_token = make_token(step % 2, 1, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 3000 + step);
          @(negedge clk);
        end
      end
      rst_n = 1'b0;
      host_req = '0;
      ext_book_token = '0;
      reset_testbench();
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
      send(make_token(2, 2, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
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
    epoch = 3;
    for (int i = 0; i < 4; i++) begin
      send(make_token(i, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000 + i, 2100));
      send_size(make_size(i, epoch, 1, 1, 3, 1, 4));
    end
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // Book row 3: the next row write stores bad parity
    host_write(PARITY_INJECT, 32'd1);
    host_read(PARITY_INJECT, data);
    if (data !== 32'd1) fail($sformatf("parity inject reads %0d before the write", data));
    send(make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2030, 0));
    idle(3);
    model.prices.corrupt[3] = 1;
    host_read(PARITY_INJECT, data);
    if (data !== 32'd0) fail($sformatf("parity inject reads %0d after the write", data));
    // Only instrument 3 is inhibited, from its next read until BOOK_CLEAR
    send(make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2200));
    idle(3);
    // The token right behind the one that finds the error is inhibited too
    @(negedge clk);
    ext_book_token = make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2200);
    @(negedge clk);
    ext_book_token = make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2005, 0);
    @(negedge clk);
    ext_book_token = '0;
    idle(3);
    send(make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2010, 0));
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2010, 0));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    host_write(BOOK_READ, 32'd3);
    host_read(BOOK_FLAGS, data);
    if (data[3] !== 1'b1) fail("parity inhibit not set");
    host_write(BOOK_CLEAR, 32'd3);
    model.clear_row(3);
    send(make_token(3, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2040, 2140));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // A refresh that reads a corrupted row finds the error itself
    host_write(PARITY_INJECT, 32'd1);
    send(make_token(0, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2050, 0));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    model.prices.corrupt[0] = 1;
    entry = model.inst[0];
    entry.slot[2] = '{valid: 1'b1, row: 6'd21, leg: LEG_B};
    entry.slot[1].valid = 1'b0;
    commit_slots(0, entry);
    send(make_token(0, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2060, 0));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // Instrument table, band and limits: tokens on the instrument are not
    // merged but still inhibit its pairs, until the next commit
    host_write(PARITY_INJECT, 32'd2);
    entry = model.inst[1];
    entry.slot[3] = '{valid: 1'b1, row: 6'd50, leg: LEG_A};
    commit_instrument(1, entry, 1'b0, 9);
    host_read(PARITY_INJECT, data);
    if (data !== 32'd0) fail($sformatf("parity inject reads %0d after the commit", data));
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2070, 0));
    send(make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2070, 0));
    idle(3);
    @(negedge clk);
    ext_book_token = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2170);
    @(negedge clk);
    ext_book_token = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2090, 0);
    @(negedge clk);
    ext_book_token = '0;
    idle(3);
    host_write(INST_READ, 32'd1, 1'b1);
    // The slots are still good, so the commit marks the old slot it moves
    entry.slot[3] = '{valid: 1'b1, row: 6'd53, leg: LEG_B};
    commit_instrument(1, entry, 1'b1);
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 2180));
    idle(3);

    // Both copies of channel, session and slots: tokens are dropped,
    // because the lanes cannot be found
    host_write(PARITY_INJECT, 32'h14);
    entry.slot[0] = '{valid: 1'b1, row: 6'd51, leg: LEG_B};
    commit_instrument(1, entry, 1'b0, 6);
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2075, 0));
    send(make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2075, 0));
    idle(3);
    // The host's next commit finds the slots bad and marks no old slot
    entry.slot[0] = '{valid: 1'b1, row: 6'd52, leg: LEG_B};
    commit_instrument(1, entry, 1'b1);
    send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2085, 0));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);

    // Size row 2: the next size write stores bad parity, the host read finds
    // it, and the next size token merges into zeros and writes good parity
    host_write(PARITY_INJECT, 32'd8);
    send_size(make_size(2, epoch, 1, 1, 70, 0, 0));
    idle(3);
    model.sizes.corrupt[2] = 1;
    host_read(PARITY_INJECT, data);
    if (data !== 32'd0) fail($sformatf("parity inject reads %0d after the size write", data));
    check_row(2, 1'b1);
    send(make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 2090, 0));
    send_size(make_size(2, epoch, 1, 0, 0, 1, 71));
    verdict(epoch, 1'b1);
    idle(3);
    check_row(2);
    host_read(PARITY_COUNT, data);
    if (data != model.counts[0]) begin
      fail($sformatf("parity count %0d, model %0d", data, model.counts[0]));
    end
  endtask

  // One copy of an entry's channel, session and slots fails parity. Tokens
  // on the instrument still merge, reach its own pairs with inhibit set and
  // raise EVT_PARITY, other instruments trade on, and the next commit trusts
  // the good copy's slots and clears the fault.
  task automatic test_route_copy();
    logic [31:0] data;
    model_inst_t entry;
    tbt_msg_token_t tok;
    tbt_size_token_t size;
    setup_instruments(4);
    epoch = 2;
    for (int copy = 0; copy < 2; copy++) begin
      host_write(PARITY_INJECT, copy == 0 ? 32'h04 : 32'h10);
      entry = model.inst[1];
      entry.slot[1] = '{valid: 1'b1, row: 6'(20 + copy), leg: LEG_A};
      entry.slot[2] = '{valid: 1'b1, row: 6'(30 + copy), leg: LEG_B};
      commit_instrument(1, entry, 1'b0, copy == 0 ? 2 : 4);
      host_read(PARITY_INJECT, data);
      if (data !== 32'd0) fail($sformatf("parity inject reads %0d after the commit", data));

      // Inhibited messages on instrument 1, normal ones on 2, back to back
      send(make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 3000 + copy, 3100));
      @(negedge clk);
      ext_book_token = make_token(2, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 3000, 0);
      @(negedge clk);
      ext_book_token = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 3050);
      @(negedge clk);
      ext_book_token = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 3010, 0);
      @(negedge clk);
      ext_book_token = '0;

      // A band failure still raises the parity event, and the channel is
      // trusted, so a token of another channel is a mismatch
      send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 9500, 0));
      tok = make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 3020, 0);
      tok.channel = CHANNEL_W'(model.inst[1].channel + 1);
      send(tok);

      // Sizes check the same channel
      send_size(make_size(1, epoch, 1, 1, 40 + copy, 1, 41));
      size = make_size(1, epoch, 1, 1, 45, 1, 46);
      size.channel = CHANNEL_W'(model.inst[1].channel + 1);
      send_size(size);
      verdict(epoch, 1'b1);
      epoch++;
      idle(3);
      check_row(1);
      host_write(INST_READ, 32'd1, 1'b1);

      // The next commit marks the old slots it moves and clears the fault
      entry.slot[1].valid = 1'b0;
      entry.slot[2].row = 6'(40 + copy);
      commit_instrument(1, entry, 1'b1);
      send(make_token(1, epoch, 1, TOK_ONE_SIDED, SIDE_BID, 3030, 0));
      verdict(epoch, 1'b1);
      epoch++;
      idle(3);
    end

    // A slots-only commit keeps the good copy's channel and session
    host_write(PARITY_INJECT, 32'h04);
    entry = model.inst[3];
    commit_instrument(3, entry, 1'b0, 2);
    entry.slot[0] = '{valid: 1'b1, row: 6'd7, leg: LEG_B};
    commit_slots(3, entry, 0, 1'b1);
    send(make_token(3, epoch, 1, TOK_ONE_SIDED, SIDE_ASK, 0, 3200));
    verdict(epoch, 1'b1);
    idle(3);
    host_read(PARITY_COUNT, data);
    if (data != model.counts[0]) begin
      fail($sformatf("parity count %0d, model %0d", data, model.counts[0]));
    end
  endtask

  // Host accesses under the merged stream of an extractor at full rate. Line
  // A (channel 0) and line B (channel 1) show live tokens in turn in runs of
  // up to 12 cycles, line A now and then decides a token that waits (its
  // later tokens then wait behind it), and a replay on channel 2 keeps
  // buffer tokens waiting. Waiting tokens are shown oldest first in cycles
  // without a live token, never in the cycle after one that showed a token
  // with book_ext_hold set. Table reads, band commits and slot commits run
  // against it, and the monitor checks the cycle each table read and refresh
  // takes.
  logic           hold_last;
  logic           shown_last;
  tbt_msg_token_t waiting_tokens[$];
  longint         waiting_decided[$];
  int             host_ahead_of_waiting;

  always @(posedge clk) begin
    hold_last  <= book_ext_hold;
    shown_last <= ext_book_token.valid;
    if (rst_n && (dut.host_inst_re || dut.host_refresh) && waiting_tokens.size() != 0) begin
      host_ahead_of_waiting++;
    end
  end

  function automatic tbt_msg_token_t stream_token(input int channel, input int context_id);
    tbt_msg_token_t tok;
    tok = make_token(channel + 4 * $urandom_range(0, 1), EPOCH_W'(channel), 1,
                     tbt_token_kind_e'($urandom_range(0, 1)), tbt_side_e'($urandom),
                     $urandom_range(1000, 9000), $urandom_range(1000, 9000));
    tok.ctx = CTX_W'(context_id);
    tok.early = 1'b0;
    tok.replay = context_id == CTX_BUF;
    return tok;
  endfunction

  // A waiting token takes a cycle without a live token, one cycle after its
  // decision at the earliest, unless the cycle before showed a token under
  // the hold
  task automatic show_waiting(inout tbt_msg_token_t tok);
    if (!tok.valid && !(hold_last && shown_last) && waiting_tokens.size() != 0
        && waiting_decided[0] < cycle) begin
      tok = waiting_tokens.pop_front();
      void'(waiting_decided.pop_front());
    end
  endtask

  // One cycle of the stream; live tokens stop once the host is done
  task automatic stream_cycle(input bit live_on, inout int run_left, inout int gap_left,
                              inout int step);
    tbt_msg_token_t tok;
    bit             line_a_waits;
    tok = '0;
    line_a_waits = 0;
    foreach (waiting_tokens[place]) begin
      if (waiting_tokens[place].ctx == CTX_W'(CTX_LIVE_A)) line_a_waits = 1;
    end
    if (live_on && run_left > 0) begin
      if (step % 2 == 0) begin
        // Line A's token waits behind A's waiting ones, or when it does not qualify
        tok = stream_token(0, CTX_LIVE_A);
        tok.early = 1'($urandom);
        if (line_a_waits || $urandom_range(0, 9) == 0) begin
          tok.early = 1'b0;
          waiting_tokens.push_back(tok);
          waiting_decided.push_back(cycle);
          tok = '0;
        end
      end else begin
        tok = stream_token(1, CTX_LIVE_B);
      end
      run_left--;
      if (run_left == 0) gap_left = $urandom_range(1, 3);
    end else if (live_on) begin
      gap_left--;
      if (gap_left <= 0) run_left = $urandom_range(1, 12);
    end
    if (live_on && $urandom_range(0, 3) == 0) begin
      waiting_tokens.push_back(stream_token(2, CTX_BUF));
      waiting_decided.push_back(cycle);
    end
    show_waiting(tok);
    ext_book_token = tok;
    ext_book_size = $urandom_range(0, 3) == 0 ? make_size(tok.valid ? int'(tok.instrument) : 2,
                                                          EPOCH_W'(tok.valid ? tok.epoch : 2), 1,
                                                          1'($urandom), $urandom_range(1, 99), 1'b1,
                                                          $urandom_range(1, 99)) : '0;
    step++;
    @(negedge clk);
  endtask

  task automatic test_host_bound();
    int rounds;
    int run_left;
    int gap_left;
    int step;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    setup_instruments(8);
    host_wait_max = 0;
    host_waits_behind_live = 0;
    host_ahead_of_waiting = 0;
    run_left = $urandom_range(1, 12);
    gap_left = 0;
    step = 0;
    @(negedge clk);
    for (int round = 0; round < rounds; round++) begin
      bit          done;
      int          instrument;
      int          kind;
      model_inst_t entry;
      instrument = $urandom_range(0, 7);
      kind = $urandom_range(0, 2);
      gate_delay = $urandom_range(1, 6);
      done = 0;
      fork
        begin
          idle($urandom_range(0, 3));
          case (kind)
            0: host_write(INST_READ, 32'(instrument));
            1: begin
              // A band commit: the price and size tokens read from its
              // write cycle on check the new band
              entry = model.inst[instrument];
              entry.band_low = 32'($urandom_range(1000, 3000));
              entry.band_high = 32'($urandom_range(6000, 9000));
              host_write(INST_BAND_LOW, entry.band_low);
              host_write(INST_BAND_HIGH, entry.band_high);
              commit_queue.push_back('{instrument: instrument, entry: entry});
              host_write(INST_COMMIT, 32'h0004_0000 | 32'(instrument));
            end
            default: commit_slots(instrument, moved_entry(model.inst[instrument]));
          endcase
          done = 1;
        end
        begin
          while (!done) stream_cycle(1'b1, run_left, gap_left, step);
        end
      join
      // Live tokens stop with the host write, and the waiting ones drain
      while (waiting_tokens.size() != 0) stream_cycle(1'b0, run_left, gap_left, step);
      ext_book_token = '0;
      ext_book_size = '0;
      idle(3);
    end
    verdict_masks(4'b0111, '0);
    idle(3);
    for (int i = 0; i < 8; i++) check_row(i);
    if (host_waits_behind_live == 0) fail("no host access waited behind live tokens");
    if (host_ahead_of_waiting == 0) fail("no host access went ahead of waiting tokens");
    if (host_wait_max > 13) begin
      fail($sformatf("a host access waited %0d cycles behind runs of at most 12", host_wait_max));
    end
    $display("host wait at most %0d cycles, %0d behind live tokens, %0d ahead of waiting ones",
             host_wait_max, host_waits_behind_live, host_ahead_of_waiting);
  endtask

  // A saturated stretch: line B shows a live token in every other cycle and
  // line A decides a token that does not qualify in each cycle between, so
  // every cycle shows a token. A slot commit's table read and refresh each
  // take the first cycle no live token takes, and lose it, and an INST_READ
  // in the same stretch then finds the budget spent and waits with the hold
  // clear until line A stops and its queue drains. In the second stretch an
  // INST_READ loses a cycle first, so the commit's table read, with one
  // cycle left, waits for the stretch to end in the same way.
  localparam int unsigned BUDGET_SPENT_CYCLES = 40;

  task automatic saturated_cycle(input bit line_a_on, inout int step);
    tbt_msg_token_t tok;
    tok = '0;
    if (step % 2 == 1) begin
      tok = stream_token(1, CTX_LIVE_B);
    end else if (line_a_on) begin
      waiting_tokens.push_back(stream_token(0, CTX_LIVE_A));
      waiting_decided.push_back(cycle);
    end
    show_waiting(tok);
    ext_book_token = tok;
    ext_book_size = '0;
    step++;
    @(negedge clk);
  endtask

  task automatic budget_stretch(input bit commit_first);
    int step;
    int spent_cycles;
    bit done;
    host_wait_max = 0;
    host_lost_cycles = 0;
    host_stretch_max = 0;
    host_without_hold = 0;
    host_unheld_wait_max = 0;
    step = 0;
    spent_cycles = 0;
    repeat (12) saturated_cycle(1'b1, step);
    done = 0;
    fork
      begin
        if (commit_first) begin
          model_inst_t entry;
          // Lane 0 moves to a valid slot, so the commit has a refresh
          entry = moved_entry(model.inst[3]);
          entry.slot[0] = '{valid: 1'b1, row: model.inst[3].slot[0].row + 1'b1, leg: LEG_A};
          commit_slots(3, entry);
          while (seq_active) @(negedge clk);
          if (host_lost_cycles != 2) begin
            fail($sformatf("the slot commit lost %0d cycles, expected 2", host_lost_cycles));
          end
          host_write(INST_READ, 32'd5);
        end else begin
          host_write(INST_READ, 32'd5);
          commit_slots(4, moved_entry(model.inst[4]));
        end
        done = 1;
      end
      begin
        while (!done) begin
          if ((table_read_pending && !table_read_hold) || (seq_refresh_pending && !refresh_hold)) begin
            spent_cycles++;
          end
          saturated_cycle(spent_cycles < BUDGET_SPENT_CYCLES, step);
        end
      end
    join
    while (waiting_tokens.size() != 0) saturated_cycle(1'b0, step);
    ext_book_token = '0;
    idle(3);
    if (host_wait_max > 2) begin
      fail($sformatf("an access waited %0d cycles under the hold", host_wait_max));
    end
    // The refresh of the second commit comes in a new stretch, which may lose a cycle more
    if (host_stretch_max != (commit_first ? 2 : 1) || host_lost_cycles < host_stretch_max) begin
      fail($sformatf("%0d cycles lost, at most %0d in a stretch", host_lost_cycles,
                     host_stretch_max));
    end
    if (host_without_hold != 1 || host_unheld_wait_max < BUDGET_SPENT_CYCLES) begin
      fail($sformatf("%0d accesses without the budget, the longest waited %0d cycles",
                     host_without_hold, host_unheld_wait_max));
    end
    $display("%0d cycles lost, an access without the budget waited %0d cycles for the stretch to end",
             host_lost_cycles, host_unheld_wait_max);
  endtask

  task automatic test_host_budget();
    setup_instruments(8);
    @(negedge clk);
    budget_stretch(1'b1);
    budget_stretch(1'b0);
    verdict_masks(4'b0111, '0);
    idle(3);
    for (int i = 0; i < 8; i++) check_row(i);
  endtask

  // A token every cycle from the stream below, or none: mode 1 leaves a kept
  // cycle free, so every access under the hold takes the cycle after its
  // first and loses it, and mode 2 shows a live token in every cycle. No
  // token is shown from cycle stream_stop on, nor in cycle stream_gap.
  localparam longint STREAM_ENDLESS = 64'h7FFF_FFFF_FFFF_FFFF;

  int     stream_mode = 0;
  longint stream_stop = STREAM_ENDLESS;
  longint stream_gap = -1;
  int     stream_count = 0;

  task automatic stream_run();
    forever begin
      tbt_msg_token_t tok;
      tok = '0;
      if (stream_mode != 0 && cycle < stream_stop && cycle != stream_gap
          && !(stream_mode == 1 && hold_last && shown_last)) begin
        tok = make_token(2 + stream_count % 2, epoch, 1, TOK_ONE_SIDED, SIDE_BID,
                         2000 + stream_count % 4000, 0);
        stream_count++;
      end
      ext_book_token = tok;
      @(negedge clk);
    end
  endtask

  task automatic stream_start(input int mode);
    stream_mode = mode;
    stream_stop = STREAM_ENDLESS;
    stream_gap  = -1;
    idle(4);
  endtask

  task automatic stream_end();
    stream_mode = 0;
    idle(6);
  endtask

  // One host access; start is its first cycle on the port. The stream stops
  // at start + stop_offset and leaves start + gap_offset free, when these are
  // not negative.
  task automatic host_timed(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input longint stop_offset, input longint gap_offset,
                            output longint start, output longint answer,
                            output logic [31:0] rdata, output bit error);
    @(negedge clk);
    host_req = '{valid: 1'b1, write: write, addr: addr, wdata: wdata};
    start = cycle;
    if (stop_offset >= 0) stream_stop = start + stop_offset;
    if (gap_offset >= 0) stream_gap = start + gap_offset;
    do begin
      @(posedge clk);
    end while (!host_rsp.ready);
    answer = cycle;
    rdata  = host_rsp.rdata;
    error  = host_rsp.error;
    @(negedge clk);
    host_req = '0;
  endtask

  task automatic expect_answer(input string what, input longint start, input longint answer,
                               input bit error, input longint want_answer, input bit want_error);
    checks++;
    if (answer != want_answer || error != want_error) begin
      fail($sformatf("%s answered in s+%0d with error %0d, expected s+%0d with error %0d", what,
                     answer - start, error, want_answer - start, want_error));
    end
  endtask

  task automatic expect_staging(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    host_read(addr, data);
    checks++;
    if (data !== want) fail($sformatf("staging %h reads %h, expected %h", addr, data, want));
  endtask

  // BOOK_READ and BOOK_CLEAR under a token in every cycle. Each needs the
  // port and both pipelines empty, which a token keeps busy for three cycles
  // after its own, so the stream stops at s+252 for a first free cycle in
  // s+255, the last one the access may take, and at s+253 for one too late.
  task automatic test_give_up_rows();
    longint      start;
    longint      answer;
    logic [31:0] data;
    bit          error;
    setup_instruments(4);
    epoch = 1;
    send(make_token(0, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 2000, 2100));
    send_size(make_size(0, epoch, 1, 1, 5, 1, 6));
    send(make_token(1, epoch, 1, TOK_TWO_SIDED, SIDE_BID, 3000, 3100));
    send_size(make_size(1, epoch, 1, 1, 7, 1, 8));
    verdict(epoch, 1'b1);
    epoch++;
    idle(3);
    check_row(0);
    fork
      stream_run();
    join_none
    for (int round = 0; round < 6; round++) begin
      bit     clear;
      int     window;
      longint stop_offset;
      clear = round >= 3;
      window = round % 3;
      stop_offset = (window == 0) ? -1 : HOST_WAIT_CYCLES - 3 - (window - 1);
      stream_start(2);
      host_timed(1'b1, clear ? BOOK_CLEAR : BOOK_READ, clear ? 32'd0 : 32'd1, stop_offset, -1,
                 start, answer, data, error);
      stream_end();
      if (window < 2) begin
        expect_answer(clear ? "BOOK_CLEAR" : "BOOK_READ", start, answer, error,
                      start + HOST_WAIT_CYCLES, 1'b1);
        // Nothing changed: the read-back registers still hold row 0, and row 0 is whole
        if (clear) check_row(0);
        else check_row_words(0);
      end else if (!clear) begin
        expect_answer("BOOK_READ", start, answer, error, start + HOST_WAIT_CYCLES + 3, 1'b0);
        check_row_words(1);
      end else begin
        expect_answer("BOOK_CLEAR", start, answer, error, start + HOST_WAIT_CYCLES, 1'b0);
        model.clear_row(0);
        check_row(0);
      end
    end
    verdict(epoch, 1'b1);
    idle(3);
    check_row(2);
    check_row(3);
  endtask

  // INST_READ and INST_COMMIT's table read, with the stretch's budget spent
  // by two reads under the hold, so they wait with the hold clear for the
  // stretch to end. The stream stops at s+255 (their last cycle) or at s+256,
  // or never. The gate answers a slot copy five cycles after it, as it does
  // with an order done in its way, so the commit that finds its last cycle
  // answers at the bound.
  task automatic test_give_up_table();
    longint      start;
    longint      answer;
    logic [31:0] data;
    bit          error;
    setup_instruments(4);
    epoch = 1;
    fork
      stream_run();
    join_none
    for (int round = 0; round < 6; round++) begin
      bit          commit;
      int          window;
      int          marks;
      int          limits;
      longint      stop_offset;
      model_inst_t entry;
      commit = round >= 3;
      window = round % 3;
      stop_offset = (window == 0) ? -1 : HOST_WAIT_CYCLES - (window == 2);
      stream_start(1);
      host_write(INST_READ, 32'd2);
      host_write(INST_READ, 32'd3);
      checks++;
      if (budget_lost != 2) fail($sformatf("%0d cycles lost before the access, expected 2", budget_lost));

      entry = model.inst[1];
      entry.slot[round % NUM_LANES] = '{valid: 1'b1, row: ROW_W'(20 + round), leg: LEG_B};
      entry.limits.max_qty = 32'(1000 + round);
      entry.band_low = 32'(1100 + round);
      host_write(INST_SLOTS, slot_bits(entry));
      host_write(INST_BAND_LOW, entry.band_low);
      host_write(INST_BAND_HIGH, entry.band_high);
      host_write(INST_MAX_QTY, entry.limits.max_qty);
      marks = remap_seen;
      limits = limit_seen;
      gate_delay = 5;
      if (commit && window == 2) expect_slot_commit(1, entry);
      host_timed(1'b1, commit ? INST_COMMIT : INST_READ, commit ? 32'h000E_0001 : 32'd1,
                 stop_offset, -1, start, answer, data, error);
      if (commit && window == 2) begin
        expect_answer("INST_COMMIT", start, answer, error, start + HOST_WAIT_CYCLES + 10, 1'b0);
        while (seq_active) @(negedge clk);
      end
      stream_end();
      gate_delay = 1;

      if (window < 2) begin
        expect_answer(commit ? "INST_COMMIT" : "INST_READ", start, answer, error,
                      start + HOST_WAIT_CYCLES, 1'b1);
        // Staging as written, and for a commit no mark, slot copy or limits
        expect_staging(INST_SLOTS, slot_bits(entry));
        expect_staging(INST_BAND_LOW, entry.band_low);
        expect_staging(INST_MAX_QTY, entry.limits.max_qty);
        checks++;
        if (remap_seen != marks || limit_seen != limits) begin
          fail("marks or limits after an access that gave up");
        end
      end else if (!commit) begin
        expect_answer("INST_READ", start, answer, error, start + HOST_WAIT_CYCLES + 1, 1'b0);
      end

      // The entry as the model holds it, read in a quiet port
      host_write(INST_READ, 32'd1);
      expect_staging(INST_SLOTS, slot_bits(model.inst[1]));
      expect_staging(INST_BAND_LOW, model.inst[1].band_low);
      expect_staging(INST_MAX_QTY, model.inst[1].limits.max_qty);
    end
    verdict(epoch, 1'b1);
    idle(3);
    for (int i = 0; i < 4; i++) check_row(i);
  endtask

  // A slot commit answers in the cycle after the gate's answer while its
  // refresh waits under the hold behind live tokens in every cycle. A staging
  // write shown then is taken once the refresh record is out, or gives up
  // when the tokens last past its limit.
  task automatic test_commit_refresh_owed();
    longint      start;
    longint      answer;
    logic [31:0] data;
    bit          error;
    setup_instruments(4);
    epoch = 1;
    fork
      stream_run();
    join_none
    for (int round = 0; round < 2; round++) begin
      model_inst_t entry;
      longint      refresh_cycle;
      int          refreshes;
      entry = model.inst[1];
      entry.slot[round] = '{valid: 1'b1, row: ROW_W'(30 + round), leg: LEG_A};
      gate_delay = 4;
      host_write(INST_SLOTS, slot_bits(entry));
      expect_slot_commit(1, entry);
      refreshes = refresh_seen;
      fork
        host_timed(1'b1, INST_COMMIT, 32'h0002_0001, -1, -1, start, answer, data, error);
        begin
          while (!seq_active) @(negedge clk);
          stream_stop = STREAM_ENDLESS;
          stream_mode = 2;
        end
      join
      checks++;
      if (error || answer != seq_done_cycle + 1 || !seq_refresh_pending || refresh_seen != refreshes) begin
        fail($sformatf("slot commit answered in %0d with error %0d, gate answered in %0d, refresh %s",
                       answer, error, seq_done_cycle, seq_refresh_pending ? "owed" : "done"));
      end

      host_timed(1'b1, INST_BAND_LOW, 32'h0000_4321 + round, round == 0 ? 40 : HOST_WAIT_CYCLES + 60,
                 -1, start, answer, data, error);
      refresh_cycle = refresh_due;
      if (round == 0) begin
        // Taken in the cycle after the refresh record, answered in the next
        expect_answer("INST_BAND_LOW", start, answer, error, start + 44, 1'b0);
        checks++;
        if (refresh_seen == refreshes || refresh_cycle != start + 42) begin
          fail($sformatf("refresh record in s+%0d", refresh_cycle - start));
        end
        expect_staging(INST_BAND_LOW, 32'h0000_4321);
      end else begin
        expect_answer("INST_BAND_LOW", start, answer, error, start + HOST_WAIT_CYCLES, 1'b1);
        checks++;
        if (refresh_seen != refreshes || !seq_active) fail("refresh record before the tokens stopped");
        while (seq_active) @(negedge clk);
        expect_staging(INST_BAND_LOW, 32'h0000_4321);
      end
      stream_end();
      gate_delay = 1;
    end
    verdict(epoch, 1'b1);
    idle(3);
    for (int i = 0; i < 4; i++) check_row(i);
  endtask

  // Give-ups under the hold. An INST_READ takes the stretch's first lost
  // cycle, then one waits under the hold behind live tokens in every cycle
  // and gives up, and the kept cycle after its last held one shows no token,
  // so the stretch has lost its two cycles. A slot commit then waits with
  // the hold clear for the stretch to end. In a new stretch a slot commit's
  // table read gives up under the hold in the same way and loses one cycle,
  // and an INST_READ takes the other.
  task automatic test_give_up_budget();
    longint      start;
    longint      answer;
    logic [31:0] data;
    bit          error;
    model_inst_t entry;
    setup_instruments(4);
    epoch = 1;
    host_stretch_max = 0;
    host_lost_cycles = 0;
    fork
      stream_run();
    join_none
    stream_start(1);
    host_write(INST_READ, 32'd2);
    stream_mode = 2;
    host_timed(1'b1, INST_READ, 32'd3, -1, HOST_WAIT_CYCLES, start, answer, data, error);
    stream_mode = 1;
    expect_answer("INST_READ", start, answer, error, start + HOST_WAIT_CYCLES, 1'b1);
    checks++;
    if (budget_lost != 2) fail($sformatf("%0d cycles lost after the read gave up", budget_lost));

    entry = moved_entry(model.inst[1]);
    entry.slot[0] = '{valid: 1'b1, row: 6'd50, leg: LEG_A};
    host_write(INST_SLOTS, slot_bits(entry));
    expect_slot_commit(1, entry);
    host_timed(1'b1, INST_COMMIT, 32'h0002_0001, 30, -1, start, answer, data, error);
    while (seq_active) @(negedge clk);
    stream_end();
    checks++;
    if (host_stretch_max != 2) fail($sformatf("at most %0d cycles lost in a stretch", host_stretch_max));

    stream_start(2);
    entry.slot[1] = '{valid: 1'b1, row: 6'd51, leg: LEG_B};
    host_write(INST_SLOTS, slot_bits(entry));
    host_timed(1'b1, INST_COMMIT, 32'h0002_0001, -1, HOST_WAIT_CYCLES, start, answer, data, error);
    stream_mode = 1;
    expect_answer("INST_COMMIT", start, answer, error, start + HOST_WAIT_CYCLES, 1'b1);
    checks++;
    if (budget_lost != 1) fail($sformatf("%0d cycles lost after the commit gave up", budget_lost));
    host_write(INST_READ, 32'd1);
    checks++;
    if (budget_lost != 2) fail($sformatf("%0d cycles lost after the read", budget_lost));
    expect_staging(INST_SLOTS, slot_bits(model.inst[1]));
    stream_end();
    $display("%0d cycles lost, at most %0d in a stretch", host_lost_cycles, host_stretch_max);
    verdict(epoch, 1'b1);
    idle(3);
    for (int i = 0; i < 4; i++) check_row(i);
  endtask

  // ---------------------------------------------------------------------------
  // Dropped events

  // Instruments 1 (channel 0) and 2 (channel 1), each committed with
  // PARITY_INJECT bit 1, so every price token on them raises EVT_PARITY and
  // every size token with their channel does too
  task automatic setup_parity_pair();
    for (int i = 1; i <= 2; i++) begin
      model_inst_t entry;
      entry = random_entry();
      entry.channel = CHANNEL_W'(i - 1);
      host_write(PARITY_INJECT, 32'd2);
      commit_instrument(i, entry, 1'b0, 9);
    end
  endtask

  // Raised, taken and dropped events must add up once the queues are empty
  task automatic check_event_totals();
    int raised;
    raised = model.raised[0] + model.raised[1];
    checks++;
    if (drops_seen != drops_expected || raised != events_taken + drops_expected) begin
      fail($sformatf("%0d events raised, %0d taken, %0d dropped, evt_drop total %0d", raised,
                     events_taken, drops_expected, drops_seen));
    end
    $display("%0d events raised, %0d taken, %0d dropped, evt_drop total %0d, %0d cycles of two drops",
             raised, events_taken, drops_expected, drops_seen, double_drops);
  endtask

  // With evt_ready low both queues fill, and from then on the price event
  // and the size event of a cycle are both dropped
  task automatic test_drop_both_paths();
    localparam int STEPS = 12;
    setup_parity_pair();
    @(negedge clk);
    evt_ready = 1'b0;
    for (int step = 0; step < STEPS; step++) begin
      ext_book_token = make_token(1 + step % 2, EPOCH_W'(step % 2), 1, TOK_ONE_SIDED, SIDE_BID,
                                  2000 + step, 0);
      ext_book_size = make_size(2 - step % 2, EPOCH_W'(1 - step % 2), 1, 1, 10 + step, 0, 0);
      @(negedge clk);
    end
    ext_book_token = '0;
    ext_book_size = '0;
    idle(4);

    // Four price and two size events wait, the rest are gone
    checks++;
    if (drops_expected != 2 * STEPS - 6 || double_drops != STEPS - 4) begin
      fail($sformatf("%0d drops in %0d cycles of two, expected %0d in %0d", drops_expected,
                     double_drops, 2 * STEPS - 6, STEPS - 4));
    end
    evt_ready = 1'b1;
    idle(10);
    verdict_masks(tbt_emask_t'(3), '0);
    idle(3);
    check_event_totals();
  endtask

  // More than 255 cycles of two drops, with the book served one pop in five.
  // Size tokens carry the other instrument's channel, so the size path raises
  // EVT_CHANNEL_MISMATCH. Each statistics bit then gets one event a cycle at
  // most and its backlog stays empty.
  task automatic test_drop_sustained();
    localparam int STEPS = 1000;
    setup_parity_pair();
    @(negedge clk);
    for (int step = 0; step < STEPS; step++) begin
      tbt_size_token_t size;
      ext_book_token = make_token(1 + step % 2, EPOCH_W'(step % 2), 1, TOK_ONE_SIDED, SIDE_BID,
                                  2000 + step % 500, 0);
      size = make_size(2 - step % 2, EPOCH_W'(1 - step % 2), 1, 1, step, 0, 0);
      size.channel = CHANNEL_W'(step % 2);
      ext_book_size = size;
      evt_ready = step % 5 == 0;
      @(negedge clk);
    end
    ext_book_token = '0;
    ext_book_size = '0;
    evt_ready = 1'b1;
    idle(12);
    verdict_masks(tbt_emask_t'(3), '0);
    idle(3);
    checks++;
    if (double_drops <= 255) fail($sformatf("only %0d cycles of two drops", double_drops));
    check_event_totals();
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
    host_wait_max = 0;
    host_waits_behind_live = 0;
    host_ahead_of_waiting = 0;
    host_lost_cycles = 0;
    host_stretch_max = 0;
    host_without_hold = 0;
    host_unheld_wait_max = 0;
    seq_reset();
    stat_count = '{0, 0, 0, 0};
    queued = '{0, 0};
    raised_seen = '{0, 0};
    drops_due = 0;
    drops_expected = 0;
    drops_seen = 0;
    double_drops = 0;
    events_taken = 0;
    cycle = 0;
    pending_token = '0;
    pending_size = '0;
    host_req = '0;
    ext_book_token = '0;
    ext_book_size = '0;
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
      "late_rollback": test_late_rollback();
      "two_channels": test_two_channels();
      "foreign": test_foreign();
      "sizes": test_sizes();
      "early": test_early();
      "verdict_pipeline": test_verdict_pipeline();
      "out_of_range": test_out_of_range();
      "band": test_band();
      "band_sizes": test_band_sizes();
      "band_commit": test_band_commit();
      "band_copy_parity": test_band_copy_parity();
      "crossed": test_crossed();
      "parity": test_parity();
      "limit_fanout": test_limit_fanout();
      "random": test_random();
      "reset_mid_traffic": test_reset_mid_traffic();
      "remap": test_remap();
      "remap_directed": test_remap_directed();
      "remap_reset": test_remap_reset();
      "parity_inject": test_parity_inject();
      "route_copy": test_route_copy();
      "host_bound": test_host_bound();
      "host_budget": test_host_budget();
      "give_up_rows": test_give_up_rows();
      "give_up_table": test_give_up_table();
      "commit_refresh_owed": test_commit_refresh_owed();
      "give_up_budget": test_give_up_budget();
      "clear_timing": test_clear_timing();
      "drop_both_paths": test_drop_both_paths();
      "drop_sustained": test_drop_sustained();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    idle(8);
    if (model.msgs.size() != 0) fail($sformatf("%0d messages never came", model.msgs.size()));
    if (model.evts.size() != 0) fail($sformatf("%0d events never came", model.evts.size()));
    if (expected_limit.size() != 0) fail($sformatf("%0d limit updates never came", expected_limit.size()));
    if (seq_queue.size() != 0 || seq_active) fail("slot commit never finished");
    if (model.size_evts.size() != 0) begin
      fail($sformatf("%0d size events never came", model.size_evts.size()));
    end
    if (drops_seen != drops_expected) begin
      fail($sformatf("evt_drop total %0d, expected %0d", drops_seen, drops_expected));
    end
    if (stat_count != model.counts) begin
      fail($sformatf("statistics parity %0d crossed %0d band %0d foreign %0d, events %0d %0d %0d %0d",
                     stat_count[0], stat_count[1], stat_count[2], stat_count[3], model.counts[0],
                     model.counts[1], model.counts[2], model.counts[3]));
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
