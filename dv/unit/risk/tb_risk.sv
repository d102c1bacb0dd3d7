// Unit testbench of tbt_risk; +test=NAME picks the sequence
module tb_risk #(
    parameter int unsigned TB_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned TB_PAIRS       = tbt_pkg::NUM_PAIRS
);

  import tbt_pkg::*;
  import tb_risk_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  // Lanes that own a pair at row 0, the only ones that can act at the proof sizes
  localparam int unsigned TB_LANES = (TB_PAIRS < NUM_LANES) ? TB_PAIRS : NUM_LANES;

  // Host window offsets
  localparam logic [15:0] CONTROL = 16'h0000;
  localparam logic [15:0] STATUS = 16'h0004;
  localparam logic [15:0] PARITY_FAULT = 16'h0008;
  localparam logic [15:0] HEARTBEAT = 16'h000C;
  localparam logic [15:0] HEARTBEAT_WINDOW = 16'h0010;
  localparam logic [15:0] PARITY_INJECT = 16'h0014;
  localparam logic [15:0] GLOBAL_DEPTH = 16'h0020;
  localparam logic [15:0] GLOBAL_PERIOD = 16'h0024;
  localparam logic [15:0] GLOBAL_LEVEL = 16'h0028;
  localparam logic [15:0] PAIR_TICK = 16'h0030;
  localparam logic [15:0] ADJUST_QTY = 16'h0040;
  localparam logic [15:0] ADJUST_COMMIT = 16'h0044;
  localparam logic [15:0] POS_READ = 16'h0048;
  localparam logic [15:0] POS_DATA = 16'h004C;
  localparam logic [15:0] SLOT_DATA = 16'h0050;
  localparam logic [15:0] POS_SET = 16'h005C;
  localparam logic [15:0] PASS_COUNT = 16'h0060;
  localparam logic [15:0] FAIL_COUNT = 16'h0064;
  localparam logic [15:0] PAIR_LEVEL_BASE = 16'h0400;
  localparam logic [15:0] PAIR_TABLE_BASE = 16'h0800;

  logic                                     clk;
  logic                                     rst_n;
  tbt_host_req_t                            host_req;
  tbt_host_rsp_t                            host_rsp;
  tbt_event_t                               evt;
  logic                                     evt_valid;
  logic                                     evt_ready;
  tbt_unit_drop_t                           evt_drop;
  tbt_verdict_t                             arb_all_verdict;
  tbt_chan_status_t [NUM_CHANNELS-1:0]      arb_all_chan_status;
  tbt_lane_action_t [NUM_LANES-1:0]         lane_risk_action;
  tbt_pos_read_t [NUM_LANES-1:0]            lane_risk_pos_rd;
  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue;
  tbt_order_done_t                          ord_risk_done;
  logic [QUEUE_IDX_W:0]                     ord_risk_free;
  tbt_risk_result_t [NUM_LANES-1:0]         risk_lane_result;
  tbt_pos_pair_t [NUM_LANES-1:0]            risk_lane_pos;
  tbt_order_entry_t [2*NUM_LANES-1:0]       risk_ord_push;
  logic                                     risk_ord_kill;
  tbt_slot_upd_t                            book_risk_slot_upd;
  logic                                     risk_book_slot_done;
  tbt_risk_stat_t                           risk_time_stat;

  longint cycle;
  bit     host_req_taken;
  int     parity_events;
  int     parity_counts;
  int     slot_dones;
  tbt_verdict_t verdict_last;
  tbt_risk_result_t last_result[NUM_LANES];
  tbt_risk_result_t model_result[NUM_LANES];
  longint last_push_cycle;
  longint control_cycle;
  longint kill_cycle;
  longint lapse_cycle;
  longint slot_shown_cycle;
  longint slot_done_cycle;
  bit     control_seen;
  bit     kill_seen;
  bit     lapse_seen;
  int     errors;
  int     checks;
  int     passes;
  int     fails;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  tbt_risk #(
      .NUM_INSTRUMENTS(TB_INSTRUMENTS),
      .NUM_PAIRS      (TB_PAIRS),
      .NUM_LANES      (NUM_LANES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_req        (host_req),
      .host_rsp        (host_rsp),
      .evt             (evt),
      .evt_valid       (evt_valid),
      .evt_ready       (evt_ready),
      .evt_drop        (evt_drop),
      .arb_all_verdict (arb_all_verdict),
      .arb_all_chan_status(arb_all_chan_status),
      .lane_risk_action(lane_risk_action),
      .lane_risk_pos_rd(lane_risk_pos_rd),
      .ord_all_queue   (ord_all_queue),
      .ord_risk_done   (ord_risk_done),
      .ord_risk_free   (ord_risk_free),
      .book_risk_slot_upd(book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .risk_lane_result(risk_lane_result),
      .risk_lane_pos   (risk_lane_pos),
      .risk_ord_push   (risk_ord_push),
      .risk_ord_kill   (risk_ord_kill),
      .risk_time_stat  (risk_time_stat)
  );

  risk_model model;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
  endtask

  // ---------------------------------------------------------------------------
  // Monitor

  // A host adjust lands in a cycle the testbench does not know, so reads may
  // show it from the request until two cycles after the answer
  longint pending_adjust[int];
  // Fail events flood their queues in random traffic, so drops are allowed there
  bit     events_lossy;
  // The model knows every event raised, so the event stream is checked cycle by cycle. Tests
  // with position, mirror or slot parity errors, which the model does not find, turn it off.
  bit     events_exact;
  longint events_out;
  longint drops_seen;
  longint drops_expected[longint];
  longint raise_cycle[tbt_evt_code_e];
  tbt_evt_code_e codes_out[$];
  // Only the kill and heartbeat tests may stop orders
  bit     stop_allowed;

  gate_out_t      expected;
  tbt_risk_reason_t expected_fail[NUM_LANES][$];
  // Position reads: expected value per lane for the next cycle
  bit             read_pending[NUM_LANES];
  longint         read_expect_a[NUM_LANES];
  longint         read_expect_b[NUM_LANES];
  longint         read_alt_a[NUM_LANES];
  longint         read_alt_b[NUM_LANES];

  function automatic longint pending_of(int lane, int row, tbt_leg_e leg);
    foreach (model.slots[i]) begin
      if (model.slots[i][lane].valid && model.slots[i][lane].row == row && model.slots[i][lane].leg == leg) begin
        return pending_adjust.exists(i) ? pending_adjust[i] : 0;
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Reset clears the kill switch and the heartbeat, so orders run from the first cycle
      if (!stop_allowed && risk_ord_kill !== 1'b0) begin
        fail("risk_ord_kill set with no kill switch or heartbeat lapse");
      end

      // Gate outputs of this cycle
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (expected.result[lane].valid) model_result[lane] = expected.result[lane];
        if (risk_lane_result[lane].valid !== expected.result[lane].valid
            || (expected.result[lane].valid && risk_lane_result[lane] !== expected.result[lane])) begin
          fail($sformatf("lane %0d result %h, expected %h", lane, risk_lane_result[lane],
                         expected.result[lane]));
        end else if (expected.result[lane].valid) begin
          checks++;
          if (expected.result[lane].pass) begin
            passes++;
          end else begin
            fails++;
            if (!events_lossy && !events_exact) expected_fail[lane].push_back(expected.result[lane].reason);
          end
        end
      end
      for (int slot = 0; slot < 2 * NUM_LANES; slot++) begin
        if (risk_ord_push[slot].valid !== expected.push[slot].valid
            || (expected.push[slot].valid && risk_ord_push[slot] !== expected.push[slot])) begin
          fail($sformatf("push %0d %h, expected %h", slot, risk_ord_push[slot], expected.push[slot]));
        end
      end

      // Position reads asked for last cycle
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (read_pending[lane]) begin
          checks++;
          if ((risk_lane_pos[lane].leg_a !== POS_W'(read_expect_a[lane])
               && risk_lane_pos[lane].leg_a !== POS_W'(read_alt_a[lane]))
              || (risk_lane_pos[lane].leg_b !== POS_W'(read_expect_b[lane])
                  && risk_lane_pos[lane].leg_b !== POS_W'(read_alt_b[lane]))) begin
            fail($sformatf("lane %0d position %0d %0d, expected %0d %0d", lane,
                           risk_lane_pos[lane].leg_a, risk_lane_pos[lane].leg_b, read_expect_a[lane],
                           read_expect_b[lane]));
          end
        end
      end

      // Events
      if (events_exact) begin
        tbt_event_t want;
        want = model.event_shown();
        if (evt_valid !== model.event_valid()) begin
          fail($sformatf("evt_valid %b, expected %b", evt_valid, model.event_valid()));
        end else if (evt_valid && evt !== want) begin
          fail($sformatf("event %h, expected %h", evt, want));
        end
        if (evt_drop !== tbt_unit_drop_t'(model.drops_due)) begin
          fail($sformatf("evt_drop %0d, expected %0d", evt_drop, model.drops_due));
        end
        drops_expected[cycle] = model.drops_due;
        model.step_events(evt_ready, expected);
      end
      if (evt_valid && evt_ready) begin
        events_out++;
        if (evt.code != EVT_RISK_FAIL) codes_out.push_back(evt.code);
      end
      drops_seen += evt_drop;
      if (evt_valid && evt_ready && !events_lossy && !events_exact) begin
        if (evt.code == EVT_RISK_FAIL) begin
          int lane;
          lane = evt.id % NUM_LANES;
          if (expected_fail[lane].size() == 0) begin
            fail($sformatf("unexpected fail event for pair %0d", evt.id));
          end else begin
            tbt_risk_reason_t want;
            want = expected_fail[lane].pop_front();
            checks++;
            if (evt.data0 !== 64'(want) || evt.unit !== UNIT_RISK) begin
              fail($sformatf("fail event reason %h, expected %h", evt.data0, want));
            end
          end
        end
      end
      if (evt_drop != '0 && !events_lossy && !events_exact) begin
        fail("event dropped");
      end

      // Model: an order done in this cycle is in the position read now
      if (ord_risk_done.valid && !ord_risk_done.aborted) begin
        model.position[ord_risk_done.instrument] =
            (model.position.exists(ord_risk_done.instrument) ? model.position[ord_risk_done.instrument] : 0)
            + longint'(ord_risk_done.qty);
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        read_pending[lane] = lane_risk_pos_rd[lane].valid;
        if (lane_risk_pos_rd[lane].valid) begin
          read_expect_a[lane] = model.mirror(lane, lane_risk_pos_rd[lane].row, LEG_A);
          read_expect_b[lane] = model.mirror(lane, lane_risk_pos_rd[lane].row, LEG_B);
          read_alt_a[lane] = read_expect_a[lane] + pending_of(lane, lane_risk_pos_rd[lane].row, LEG_A);
          read_alt_b[lane] = read_expect_b[lane] + pending_of(lane, lane_risk_pos_rd[lane].row, LEG_B);
        end
      end
      // The lapse the model holds now is the one of this cycle
      if (model.lapse && !lapse_seen) lapse_cycle = cycle;
      lapse_seen = model.lapse;
      expected = model.step(cycle, lane_risk_action, arb_all_verdict, ord_all_queue, int'(ord_risk_free),
                            ord_risk_done, arb_all_chan_status);

      // A host write is taken in the first cycle of its request, and a request shown in the
      // cycle after an answer is a new one
      if (host_req.valid && host_req.write && !host_req_taken) model.host_write(host_req.addr, host_req.wdata);
      host_req_taken = host_req.valid && !host_rsp.ready;
      model.close_events();
      foreach (model.raised[i]) raise_cycle[model.raised[i]] = cycle;

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (risk_lane_result[lane].valid) last_result[lane] = risk_lane_result[lane];
      end
      foreach (risk_ord_push[slot]) if (risk_ord_push[slot].valid) last_push_cycle = cycle;
      if (host_req.valid && host_req.write && host_req.addr == CONTROL && !control_seen) begin
        control_cycle = cycle;
      end
      control_seen = host_req.valid && host_req.write && host_req.addr == CONTROL;
      if (risk_ord_kill && !kill_seen) kill_cycle = cycle;
      kill_seen = risk_ord_kill;
      if (evt_valid && evt_ready && evt.code == EVT_PARITY) parity_events++;
      if (risk_time_stat.parity) parity_counts++;
      if (book_risk_slot_upd.valid) slot_shown_cycle = cycle;
      if (risk_book_slot_done) begin
        slot_dones++;
        slot_done_cycle = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order queue: holds the pushes and finishes the head when asked

  bit               queue_on;
  bit               queue_drain;
  int               queue_abort_percent;
  tbt_order_entry_t order_queue[$];
  tbt_order_entry_t pushed_last[2*NUM_LANES];
  bit               done_last;
  int               finish_requests;
  int               finish_aborted;

  task automatic queue_driver();
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        order_queue = {};
        done_last = 0;
        foreach (pushed_last[slot]) pushed_last[slot] = '0;
        continue;
      end
      if (!queue_on) begin
        done_last = 0;
        continue;
      end
      // The cycle just ended: its done leaves, its pushes enter, its verdict masks apply
      if (done_last) void'(order_queue.pop_front());
      // A push dropped by the verdict of its own cycle never enters, and an
      // entry dropped behind the head leaves at once
      foreach (pushed_last[slot]) begin
        if (pushed_last[slot].valid && (pushed_last[slot].dep & verdict_last.bad) == '0) begin
          order_queue.push_back(pushed_last[slot]);
        end
      end
      if (order_queue.size() > ORDER_QUEUE_DEPTH) fail("order queue overflow");
      foreach (order_queue[entry]) begin
        if ((order_queue[entry].dep & verdict_last.bad) != '0) order_queue[entry].valid = 1'b0;
        order_queue[entry].dep &= ~verdict_last.good;
      end
      for (int entry = order_queue.size() - 1; entry > 0; entry--) begin
        if (!order_queue[entry].valid) order_queue.delete(entry);
      end
      foreach (pushed_last[slot]) pushed_last[slot] = risk_ord_push[slot];
      verdict_last = arb_all_verdict;

      ord_all_queue = '0;
      foreach (order_queue[entry]) begin
        if (entry < ORDER_QUEUE_DEPTH) ord_all_queue[entry] = order_queue[entry];
      end
      ord_risk_free = (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH - order_queue.size());

      ord_risk_done = '0;
      done_last = 0;
      if (order_queue.size() != 0 && (finish_requests != 0 || (queue_drain && $urandom_range(0, 3) == 0))) begin
        ord_risk_done.valid = 1'b1;
        ord_risk_done.aborted = !order_queue[0].valid || (finish_requests != 0 ? finish_aborted != 0
            : $urandom_range(0, 99) < queue_abort_percent);
        ord_risk_done.instrument = order_queue[0].instrument;
        ord_risk_done.qty = order_queue[0].qty;
        ord_risk_done.pair = order_queue[0].pair;
        ord_risk_done.dep = order_queue[0].dep;
        done_last = 1;
        if (finish_requests != 0) finish_requests--;
      end
    end
  endtask

  // The head order's FCS leaves (or it is aborted) in the next cycle
  task automatic finish_head(input bit aborted);
    finish_aborted = aborted;
    finish_requests = 1;
    do begin
      @(negedge clk);
    end while (finish_requests != 0);
    @(negedge clk);
  endtask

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
    if (error != expect_error) fail($sformatf("write %h error %0d", addr, error));
  endtask

  task automatic host_read(input logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    host_access(1'b0, addr, '0, rdata, error);
    if (error) fail($sformatf("read %h error", addr));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Every pair's row written once, then buckets filled to their depth and frozen
  bit table_written;

  task automatic fill_buckets(input int global_depth, input int pair_depth);
    host_write(GLOBAL_DEPTH, global_depth);
    host_write(GLOBAL_PERIOD, 1);
    if (!table_written || model.pair_depth[0] != pair_depth) begin
      for (int pair = 0; pair < TB_PAIRS; pair++) begin
        host_write(PAIR_TABLE_BASE + 16'(4 * pair), {8'd0, 8'(pair_depth), 16'd1});
      end
      table_written = 1;
    end
    host_write(PAIR_TICK, 1);
    idle(global_depth + pair_depth + 20);
    host_write(GLOBAL_PERIOD, 0);
    host_write(PAIR_TICK, 0);
    idle(2);
  endtask

  // The book's copy of an instrument's slots, answered once done
  task automatic map_slots(input int instrument, input tbt_pair_slot_t [NUM_LANES-1:0] slots);
    int dones;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      model.slots[instrument][lane] = slots[lane];
    end
    dones = slot_dones;
    @(negedge clk);
    book_risk_slot_upd = '{valid: 1'b1, instrument: INST_W'(instrument), slots: slots};
    @(negedge clk);
    book_risk_slot_upd = '0;
    while (slot_dones == dones) @(negedge clk);
    if (slot_dones != dones + 1) fail("slot update answered more than once");
  endtask

  function automatic tbt_leg_order_t make_leg(int instrument, tbt_order_side_e side, int qty,
                                              longint headroom);
    tbt_leg_order_t leg;
    leg = '0;
    leg.valid = 1'b1;
    leg.instrument = INST_W'(instrument);
    leg.session = SESSION_W'(instrument);
    leg.side = side;
    leg.qty = QTY_W'(qty);
    leg.price = 32'd5000 + 32'(instrument);
    leg.headroom = (POS_W + 1)'(headroom);
    return leg;
  endfunction

  function automatic tbt_lane_action_t make_action(int lane, int row, logic [EPOCH_W-1:0] epoch,
                                                   tbt_leg_order_t leg_a, tbt_leg_order_t leg_b);
    tbt_lane_action_t act;
    act = '0;
    act.valid = 1'b1;
    act.epoch = epoch;
    act.dep = tbt_emask_t'(1) << epoch;
    act.channel = CHANNEL_W'($urandom);
    act.stamp = STAMP_W'($urandom);
    act.pair = PAIR_W'(row * NUM_LANES + lane);
    act.action = ACT_ENTER_LONG;
    act.leg[0] = leg_a;
    act.leg[1] = leg_b;
    return act;
  endfunction

  // One message: the lanes' actions in one cycle
  task automatic message(input tbt_lane_action_t [NUM_LANES-1:0] actions);
    @(negedge clk);
    lane_risk_action = actions;
    @(negedge clk);
    lane_risk_action = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequences

  // Two to four lanes on one message, sharing an instrument, lower lanes failing
  task automatic test_lanes_one_message();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    fill_buckets(1000, 10);
    for (int round = 0; round < 40; round++) begin
      acts = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane < 2 || $urandom_range(0, 1)) begin
          acts[lane] = make_action(lane, round % 64, 8'd1,
                                   make_leg(7, ORDER_BUY, 10 + lane, 30 + $urandom_range(0, 40)),
                                   make_leg(8 + lane, ORDER_SELL, 5, 100));
          if ($urandom_range(0, 3) == 0) acts[lane].leg[1].valid = 1'b0;
          if ($urandom_range(0, 4) == 0) acts[lane].leg[0].precheck_fail.collar = 1'b1;
        end
      end
      // Lane 0 fails on its own, lane 1 must still pass on time
      if (round % 4 == 0) acts[0].leg[0].precheck_fail.qty = 1'b1;
      message(acts);
      idle($urandom_range(0, 3));
    end
    idle(4);
  endtask

  // Instrument X, limit 100, position 0: M1 buys 60 on lane 0, M2 buys 60 on lane 1 later
  task automatic test_cross_message_position();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    int qtys[2] = '{60, 40};
    fill_buckets(1000, 10);
    foreach (qtys[q]) begin
      for (int gap = 1; gap <= 6; gap++) begin
        tbt_lane_action_t [NUM_LANES-1:0] second;
        acts = '0;
        acts[0] = make_action(0, gap, 8'd2, make_leg(20, ORDER_BUY, 60, 100), '0);
        second = '0;
        // The lane's own sample shows M1's order only when it was pushed by cycle 17
        second[1] = make_action(1, gap, 8'd2, make_leg(20, ORDER_BUY, qtys[q], (gap >= 5) ? 40 : 100),
                                '0);
        @(negedge clk);
        lane_risk_action = acts;
        repeat (gap) begin
          @(negedge clk);
          lane_risk_action = '0;
        end
        lane_risk_action = second;
        @(negedge clk);
        lane_risk_action = '0;
        @(negedge clk);
        if (gap == 3 && qtys[q] == 60 && (risk_lane_result[1].pass || !risk_lane_result[1].reason.position)) begin
          fail("M2 three cycles after M1 passed the position limit");
        end
        idle(8);
      end
    end
    // A newer sell gives a buy no headroom
    acts = '0;
    acts[0] = make_action(0, 9, 8'd2, make_leg(21, ORDER_SELL, 50, 100), '0);
    message(acts);
    acts = '0;
    acts[2] = make_action(2, 9, 8'd2, make_leg(21, ORDER_BUY, 140, 100), '0);
    message(acts);
    idle(8);
  endtask

  // Orders done and host adjusts racing passing orders on one instrument

  task automatic adjust(input int instrument, input int qty);
    pending_adjust[instrument] = qty;
    host_write(ADJUST_QTY, 32'(qty));
    host_write(ADJUST_COMMIT, 32'(instrument));
    idle(2);
    model.position[instrument] = (model.position.exists(instrument) ? model.position[instrument] : 0) + qty;
    pending_adjust.delete(instrument);
  endtask

  task automatic test_adjust_race();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
    logic [31:0] data;
    fill_buckets(1000, 10);
    slots = '0;
    slots[0] = '{valid: 1'b1, row: 6'd3, leg: LEG_A};
    slots[1] = '{valid: 1'b1, row: 6'd5, leg: LEG_B};
    map_slots(30, slots);
    slots = '0;
    slots[0] = '{valid: 1'b1, row: 6'd3, leg: LEG_B};
    map_slots(31, slots);
    fork
      begin
        adjust(30, 25);
        adjust(31, -7);
        adjust(31, -7);
      end
      begin
        for (int i = 0; i < 12; i++) begin
          @(negedge clk);
          ord_risk_done = '0;
          if (i % 3 != 2) begin
            ord_risk_done.valid = 1'b1;
            ord_risk_done.instrument = INST_W'(30 + (i % 2));
            ord_risk_done.qty = (i % 2) ? -QTY_W'(3) : QTY_W'(10);
            ord_risk_done.aborted = (i == 7);
          end
        end
        @(negedge clk);
        ord_risk_done = '0;
      end
      begin
        for (int i = 0; i < 60; i++) begin
          @(negedge clk);
          lane_risk_pos_rd[0] = '{valid: 1'b1, row: 6'd3};
          lane_risk_pos_rd[1] = '{valid: 1'b1, row: 6'd5};
          acts = '0;
          if (i % 5 == 0) acts[0] = make_action(0, 3, 8'd3, make_leg(30, ORDER_BUY, 1, 100), '0);
          lane_risk_action = acts;
        end
        @(negedge clk);
        lane_risk_pos_rd = '0;
        lane_risk_action = '0;
      end
    join
    idle(4);
    host_write(POS_READ, 32'd30);
    host_read(POS_DATA, data);
    if (data !== 32'(model.position[30])) fail($sformatf("position 30 = %0d", $signed(data)));
    host_read(SLOT_DATA, data);
    if (data !== 32'h8B86) fail($sformatf("slots of 30 = %h", data));
    host_write(POS_READ, 32'd31);
    host_read(POS_DATA, data);
    if (data !== 32'(model.position[31])) fail($sformatf("position 31 = %0d", $signed(data)));
    @(negedge clk);
    lane_risk_pos_rd[0] = '{valid: 1'b1, row: 6'd3};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    // A leg moves to another instrument: the mirror takes that instrument's position
    slots = '0;
    map_slots(31, slots);
    @(negedge clk);
    lane_risk_pos_rd[0] = '{valid: 1'b1, row: 6'd3};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    slots[0] = '{valid: 1'b1, row: 6'd3, leg: LEG_B};
    map_slots(32, slots);
    adjust(32, 11);
    @(negedge clk);
    lane_risk_pos_rd[0] = '{valid: 1'b1, row: 6'd3};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    idle(4);
  endtask

  // The model runs the position reads in the race above only where no adjust can land
  task automatic test_queue_full();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    fill_buckets(1000, 10);
    for (int free = 0; free <= 6; free++) begin
      ord_risk_free = (QUEUE_IDX_W + 1)'(free);
      acts = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        acts[lane] = make_action(lane, free, 8'd4, make_leg(40 + lane, ORDER_BUY, 1, 100),
                                 make_leg(50 + lane, ORDER_SELL, 1, 100));
        if (lane == 1) acts[lane].leg[1].valid = 1'b0;
      end
      message(acts);
      // Back to back: the second message sees the first one's pushes as taken
      message(acts);
      idle(4);
    end
    ord_risk_free = (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH);
  endtask

  task automatic test_kill();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    logic [31:0] data;
    stop_allowed = 1;
    fill_buckets(1000, 10);
    acts = '0;
    acts[0] = make_action(0, 1, 8'd5, make_leg(60, ORDER_BUY, 1, 100), '0);
    acts[3] = make_action(3, 1, 8'd5, make_leg(61, ORDER_BUY, 1, 100), '0);
    message(acts);
    host_write(CONTROL, 32'd1);
    model.kill = 1;
    idle(1);
    if (risk_ord_kill !== 1'b1) fail("risk_ord_kill not set by the kill switch");
    message(acts);
    host_read(STATUS, data);
    if (data[0] !== 1'b1) fail("kill not in status");
    host_write(CONTROL, 32'd0);
    model.kill = 0;
    idle(1);
    if (risk_ord_kill !== 1'b0) fail("risk_ord_kill still set");
    message(acts);
    idle(4);
  endtask

  task automatic test_heartbeat();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    stop_allowed = 1;
    fill_buckets(1000, 10);
    acts = '0;
    acts[1] = make_action(1, 2, 8'd6, make_leg(70, ORDER_BUY, 1, 100), '0);
    host_write(HEARTBEAT_WINDOW, 32'd50);
    host_write(CONTROL, 32'd2);
    for (int i = 0; i < 5; i++) begin
      idle(30);
      host_write(HEARTBEAT, 32'd0);
      if (risk_ord_kill !== 1'b0) fail("heartbeat lapse while heartbeats arrive");
      message(acts);
    end
    idle(60);
    if (risk_ord_kill !== 1'b1) fail("no heartbeat lapse");
    model.lapse = 1;
    message(acts);
    idle(3);
    host_write(HEARTBEAT, 32'd0);
    model.lapse = 0;
    idle(2);
    if (risk_ord_kill !== 1'b0) fail("lapse not cleared by a heartbeat");
    message(acts);
    host_write(CONTROL, 32'd0);
    idle(4);
  endtask

  // Buckets run dry while their orders wait, and refill
  task automatic test_buckets();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    logic [31:0] data;
    queue_on = 1;
    fill_buckets(5, 2);
    for (int i = 0; i < 4; i++) begin
      acts = '0;
      acts[0] = make_action(0, 4, 8'd7, make_leg(80, ORDER_BUY, 1, 100), '0);
      acts[1] = make_action(1, i, 8'd7, make_leg(81, ORDER_BUY, 1, 100), '0);
      acts[2] = make_action(2, i, 8'd7, make_leg(82, ORDER_BUY, 1, 100), '0);
      message(acts);
      idle(2);
    end
    // Nothing has been sent, so the committed levels are still full
    host_read(GLOBAL_LEVEL, data);
    if (data != 5) fail($sformatf("global level %0d before any order left", data));
    host_read(PAIR_LEVEL_BASE + 16'(4 * (4 * 4 + 0)), data);
    if (data != 2) fail($sformatf("pair 16 level %0d before any order left", data));
    // Five orders leave: both buckets are spent
    repeat (5) finish_head(0);
    host_read(GLOBAL_LEVEL, data);
    if (data != 0) fail($sformatf("global level %0d", data));
    host_read(PAIR_LEVEL_BASE + 16'(4 * (4 * 4 + 0)), data);
    if (data != 0) fail($sformatf("pair 16 level %0d", data));
    // One tick: the counter is past the period, so the first tick comes at once
    host_write(GLOBAL_PERIOD, 32'd50);
    host_write(PAIR_TICK, 32'd50);
    idle(20);
    host_write(GLOBAL_PERIOD, 32'd0);
    host_write(PAIR_TICK, 32'd0);
    idle(2);
    message(acts);
    idle(4);
    while (order_queue.size() != 0) finish_head(0);
    idle(4);
  endtask

  // Each pair's own period and depth; a token is one leg order, charged when it
  // is sent and given back when it is aborted or its frame is bad
  task automatic test_pair_buckets();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    logic [31:0] data;
    queue_on = 1;
    host_write(GLOBAL_DEPTH, 100);
    host_write(GLOBAL_PERIOD, 1);
    // Pair 4 (lane 0): depth 3, a token every 2 ticks; pair 5 (lane 1): depth 1, every tick
    host_write(PAIR_TABLE_BASE + 16'(4 * 4), {8'd0, 8'd3, 16'd2});
    host_write(PAIR_TABLE_BASE + 16'(4 * 5), {8'd0, 8'd1, 16'd1});
    host_read(PAIR_TABLE_BASE + 16'(4 * 4), data);
    if (data !== 32'h0003_0002) fail($sformatf("pair 4 row %h", data));
    host_write(PAIR_TICK, 3);
    idle(12);
    host_read(PAIR_LEVEL_BASE + 16'(4 * 4), data);
    if (data > 3) fail($sformatf("pair 4 level %0d over its depth", data));
    idle(20);
    host_read(PAIR_LEVEL_BASE + 16'(4 * 4), data);
    if (data !== 3) fail($sformatf("pair 4 level %0d, expected 3", data));
    host_read(PAIR_LEVEL_BASE + 16'(4 * 5), data);
    if (data !== 1) fail($sformatf("pair 5 level %0d, expected 1", data));
    host_write(PAIR_TICK, 0);
    host_write(GLOBAL_PERIOD, 0);
    idle(2);

    // Two-leg action on pair 4 takes two tokens; a second one finds only one
    acts = '0;
    acts[0] = make_action(0, 1, 8'd1, make_leg(130, ORDER_BUY, 1, 100), make_leg(131, ORDER_SELL, 1, 100));
    acts[1] = make_action(1, 1, 8'd1, make_leg(132, ORDER_BUY, 1, 100), '0);
    message(acts);
    idle(3);
    acts[1] = make_action(1, 1, 8'd1, make_leg(132, ORDER_BUY, 1, 100), '0);
    message(acts);
    idle(4);
    if (order_queue.size() != 3) fail($sformatf("%0d orders queued, expected 3", order_queue.size()));

    // Leg A is sent (charged), leg B aborted (given back): one token left on pair 4
    finish_head(0);
    finish_head(1);
    host_read(PAIR_LEVEL_BASE + 16'(4 * 4), data);
    if (data !== 2) fail($sformatf("pair 4 level %0d after one send, expected 2", data));
    acts = '0;
    acts[0] = make_action(0, 1, 8'd2, make_leg(130, ORDER_BUY, 1, 100), '0);
    message(acts);
    idle(4);
    message(acts);
    idle(4);

    // A bad frame clears its queued orders, and their tokens come back at once
    @(negedge clk);
    arb_all_verdict = '{good: '0, bad: tbt_emask_t'(1) << 2};
    @(negedge clk);
    arb_all_verdict = '0;
    idle(2);
    acts[0] = make_action(0, 1, 8'd3, make_leg(130, ORDER_BUY, 1, 100), '0);
    message(acts);
    idle(4);
    while (order_queue.size() != 0) finish_head(0);
    host_read(PAIR_LEVEL_BASE + 16'(4 * 5), data);
    if (data !== 0) fail($sformatf("pair 5 level %0d, expected 0", data));
    idle(4);
  endtask

  // Reset with actions in flight, then an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
    logic [31:0] data;
    fill_buckets(100, 5);
    slots = '0;
    slots[2] = '{valid: 1'b1, row: 6'd7, leg: LEG_A};
    map_slots(90, slots);
    adjust(90, 17);
    // The heartbeat lapses at once until its window is written
    stop_allowed = 1;
    host_write(CONTROL, 32'd2);
    host_write(HEARTBEAT_WINDOW, 32'd1000);
    acts = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      acts[lane] = make_action(lane, 7, 8'd9, make_leg(90, ORDER_BUY, 1, 100), '0);
    end
    @(negedge clk);
    lane_risk_action = acts;
    @(negedge clk);
    lane_risk_action = acts;
    rst_n = 1'b0;
    lane_risk_action = '0;
    stop_allowed = 0;
    table_written = 0;
    model = new();
    events_out = 0;
    drops_seen = 0;
    expected = '{default: '0};
    foreach (read_pending[lane]) read_pending[lane] = 0;
    foreach (expected_fail[lane]) expected_fail[lane] = {};
    idle(3);
    rst_n = 1'b1;
    host_req = '{valid: 1'b1, write: 1'b0, addr: CONTROL, wdata: '0};
    do begin
      @(posedge clk);
    end while (!host_rsp.ready);
    data = host_rsp.rdata;
    @(negedge clk);
    host_req = '0;
    checks++;
    if (data !== 0 || host_rsp.error) fail($sformatf("CONTROL %h after reset", data));
    host_read(GLOBAL_LEVEL, data);
    if (data !== 0) fail($sformatf("global level %0d after reset", data));
    host_write(POS_READ, 32'd90);
    host_read(POS_DATA, data);
    if (data !== 0) fail($sformatf("position %0d after reset", data));
    host_read(SLOT_DATA, data);
    if (data !== 0) fail($sformatf("slots %h after reset", data));
    // Empty buckets: every action fails until the host refills them
    message(acts);
    @(negedge clk);
    lane_risk_pos_rd[2] = '{valid: 1'b1, row: 6'd7};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    idle(4);
    fill_buckets(100, 5);
    message(acts);
    idle(6);
  endtask

  // Global bucket with the legs of the message just ahead still on their way
  task automatic test_global_back_to_back();
    tbt_lane_action_t [NUM_LANES-1:0] first;
    tbt_lane_action_t [NUM_LANES-1:0] second;
    logic [31:0] data;
    queue_on = 1;
    for (int gap = 0; gap <= 2; gap++) begin
      fill_buckets(3, 10);
      first  = '0;
      second = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane < 2) begin
          first[lane] = make_action(lane, 2 * gap, 8'd8, make_leg(110 + lane, ORDER_BUY, 1, 100), '0);
        end
        second[lane] = make_action(lane, 2 * gap + 1, 8'd8, make_leg(120 + lane, ORDER_SELL, 1, 100),
                                   '0);
      end

      // Three tokens: both lanes of the first message and lane 0 of the second pass
      @(negedge clk);
      lane_risk_action = first;
      repeat (gap + 1) begin
        @(negedge clk);
        lane_risk_action = '0;
      end
      lane_risk_action = second;
      @(negedge clk);
      lane_risk_action = '0;
      idle(4);
      if (order_queue.size() != 3) fail($sformatf("%0d orders after a gap of %0d", order_queue.size(), gap));
      while (order_queue.size() != 0) finish_head(0);
      host_read(GLOBAL_LEVEL, data);
      if (data !== 0) fail($sformatf("global level %0d after a gap of %0d", data, gap));
    end
    idle(4);
  endtask

  // An order done at a growing delay after a slot update of its instrument, so
  // that one lands in the cycle right behind it in the update stage
  task automatic test_slot_commit_race();
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
    for (int delay = 0; delay < 12; delay++) begin
      int instrument;
      int old_row;
      int new_row;
      instrument = 100 + delay;
      old_row = 2 * delay;
      new_row = 2 * delay + 1;
      slots = '0;
      slots[1] = '{valid: 1'b1, row: ROW_W'(old_row), leg: LEG_A};
      map_slots(instrument, slots);
      adjust(instrument, 40 + delay);
      slots[1] = '{valid: 1'b1, row: ROW_W'(new_row), leg: LEG_B};
      fork
        map_slots(instrument, slots);
        begin
          do begin
            @(posedge clk);
          end while (!book_risk_slot_upd.valid);
          @(negedge clk);
          repeat (delay) @(negedge clk);
          ord_risk_done = '0;
          ord_risk_done.valid = 1'b1;
          ord_risk_done.instrument = INST_W'(instrument);
          ord_risk_done.qty = QTY_W'(5 + delay);
          @(negedge clk);
          ord_risk_done = '0;
        end
      join
      idle(4);

      // The new row holds the whole position and the old one reads as zero
      @(negedge clk);
      lane_risk_pos_rd[1] = '{valid: 1'b1, row: ROW_W'(new_row)};
      @(negedge clk);
      lane_risk_pos_rd[1] = '{valid: 1'b1, row: ROW_W'(old_row)};
      @(negedge clk);
      lane_risk_pos_rd = '0;
      idle(2);
    end
    idle(4);
  endtask

  // A slot update shown in cycle u waits in the update stage behind the orders
  // done from u+1 on. Cases: none, one in u+1, two in u+1 and u+2, and an
  // aborted one in u+1, which does not hold the update. The lane reads the new
  // row in the answer cycle.
  task automatic test_slot_answer_cycle();
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
    for (int kind = 0; kind < 4; kind++) begin
      int instrument;
      int new_row;
      int delay;
      int answers;
      instrument = 300 + kind;
      new_row = 20 + kind;
      delay = (kind == 3) ? 0 : kind;
      slots = '0;
      slots[2] = '{valid: 1'b1, row: ROW_W'(10 + kind), leg: LEG_B};
      map_slots(instrument, slots);
      adjust(instrument, 70 + kind);
      slots[2].row = ROW_W'(new_row);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        model.slots[instrument][lane] = slots[lane];
      end
      answers = slot_dones;

      // Negedge k drives cycle u+k
      @(negedge clk);
      book_risk_slot_upd = '{valid: 1'b1, instrument: INST_W'(instrument), slots: slots};
      for (int step = 1; step <= 7; step++) begin
        @(negedge clk);
        if (step == 5 + delay && risk_lane_pos[2].leg_b !== POS_W'(model.position[instrument])) begin
          fail($sformatf("row %0d read in the answer cycle shows %0d, expected %0d", new_row,
                         risk_lane_pos[2].leg_b, model.position[instrument]));
        end
        book_risk_slot_upd = '0;
        ord_risk_done = '0;
        if ((step == 1 && kind != 0) || (step == 2 && kind == 2)) begin
          ord_risk_done.valid = 1'b1;
          ord_risk_done.aborted = kind == 3;
          ord_risk_done.instrument = INST_W'(instrument);
          ord_risk_done.qty = QTY_W'(step == 1 ? 9 : -4);
        end
        lane_risk_pos_rd = '0;
        if (step == 4 + delay) lane_risk_pos_rd[2] = '{valid: 1'b1, row: ROW_W'(new_row)};
      end

      if (slot_dones != answers + 1) begin
        fail($sformatf("%0d slot answers, expected one", slot_dones - answers));
      end else if (slot_done_cycle - slot_shown_cycle != 4 + delay) begin
        fail($sformatf("slot update answered in u+%0d, expected u+%0d",
                       slot_done_cycle - slot_shown_cycle, 4 + delay));
      end else begin
        checks++;
      end
      idle(4);
    end
    idle(4);
  endtask

  // Review DR-21: limit 100, position +100, a sell of 50 just passed. The lane
  // sends a buy headroom of 0, and the sell must not make room for a buy of 50.
  task automatic test_no_credit();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    queue_on = 1;
    fill_buckets(1000, 10);
    for (int gap = 1; gap <= 5; gap++) begin
      acts = '0;
      acts[0] = make_action(0, 10 + gap, 8'd1, make_leg(140, ORDER_SELL, 50, 200), '0);
      @(negedge clk);
      lane_risk_action = acts;
      repeat (gap) begin
        @(negedge clk);
        lane_risk_action = '0;
      end
      acts = '0;
      acts[1] = make_action(1, 10 + gap, 8'd1, make_leg(140, ORDER_BUY, 50, 0), '0);
      lane_risk_action = acts;
      @(negedge clk);
      lane_risk_action = '0;
      idle(3);
      if (last_result[1].pass || !last_result[1].reason.position) begin
        fail($sformatf("buy of 50 at the limit passed %0d cycles after a sell", gap));
      end
      // With the sell queued the lane still sends 0, and the gate adds nothing
      acts = '0;
      acts[2] = make_action(2, 10 + gap, 8'd1, make_leg(140, ORDER_BUY, 50, 0), '0);
      message(acts);
      idle(3);
      if (last_result[2].pass) fail("buy of 50 at the limit passed with a sell queued");
      while (order_queue.size() != 0) finish_head(1);
    end
    // Same lanes of one message: lane 0 sells, lane 1 buys at the limit
    acts = '0;
    acts[0] = make_action(0, 20, 8'd1, make_leg(140, ORDER_SELL, 50, 200), '0);
    acts[1] = make_action(1, 20, 8'd1, make_leg(140, ORDER_BUY, 50, 0), '0);
    message(acts);
    idle(3);
    if (last_result[1].pass) fail("buy at the limit passed beside a sell of the same message");
    while (order_queue.size() != 0) finish_head(1);
    idle(4);
  endtask

  // Review DR-19: limit 100, position 90. The messages of the two lines land
  // together, one per lane, each buying 10 with 10 of headroom. Their actions
  // come in consecutive cycles (line A's early) or in one cycle.
  task automatic test_two_lines();
    tbt_lane_action_t [NUM_LANES-1:0] line_a;
    tbt_lane_action_t [NUM_LANES-1:0] line_b;
    fill_buckets(1000, 10);
    for (int round = 0; round < 16; round++) begin
      int  first;
      int  second;
      bit  together;
      bit  swapped;
      int  winner;
      first = round % NUM_LANES;
      second = (round + 1) % NUM_LANES;
      together = round >= 8;
      swapped = (round / 4) % 2 == 1;
      line_a = '0;
      line_b = '0;
      line_a[first] = make_action(first, 30 + round, 2'd0, make_leg(145, ORDER_BUY, 10, 10), '0);
      line_a[first].early = 1'b1;
      line_b[second] = make_action(second, 30 + round, 2'd1, make_leg(145, ORDER_BUY, 10, 10), '0);
      if (swapped) begin
        tbt_lane_action_t [NUM_LANES-1:0] held;
        held = line_a;
        line_a = line_b;
        line_b = held;
      end
      @(negedge clk);
      if (together) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (line_b[lane].valid) line_a[lane] = line_b[lane];
        end
        lane_risk_action = line_a;
        winner = (first < second) ? first : second;
      end else begin
        lane_risk_action = line_a;
        @(negedge clk);
        lane_risk_action = line_b;
        winner = swapped ? second : first;
      end
      @(negedge clk);
      lane_risk_action = '0;
      idle(3);
      if (!last_result[winner].pass) fail($sformatf("the first buy of 10 failed (round %0d)", round));
      if (last_result[first+second-winner].pass) begin
        fail($sformatf("both buys of 10 passed with 10 of headroom (round %0d)", round));
      end else if (!last_result[first+second-winner].reason.position) begin
        fail($sformatf("the second buy of 10 failed without the position bit (round %0d)", round));
      end
      idle(4);
    end
  endtask

  // A bad verdict for the action's own frame in the cycle it arrives, the
  // cycle after, and the cycle its legs are pushed. The other frame's action
  // beside it passes, with the good id cleared from its mask.
  task automatic test_squash_stages();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    queue_on = 1;
    fill_buckets(1000, 10);
    for (int stage = 0; stage < 3; stage++) begin
      acts = '0;
      acts[0] = make_action(0, 5 + stage, 2'd1, make_leg(150, ORDER_BUY, 1, 100),
                            make_leg(151, ORDER_SELL, 1, 100));
      acts[1] = make_action(1, 5 + stage, 2'd2, make_leg(152, ORDER_BUY, 1, 100), '0);
      @(negedge clk);
      lane_risk_action = acts;
      for (int c = 0; c < 3; c++) begin
        arb_all_verdict = (c == stage) ? '{good: 4'b0100, bad: 4'b0010} : '0;
        if (c == 2) begin
          if (risk_lane_result[0].valid != (stage == 2) || risk_ord_push[0].valid != (stage == 2)) begin
            fail($sformatf("action of a bad frame answered after a verdict in its cycle %0d", 21 + stage));
          end
          if (!risk_lane_result[1].valid || !risk_lane_result[1].pass || !risk_ord_push[2].valid) begin
            fail($sformatf("action of the good frame lost, verdict in cycle %0d", 21 + stage));
          end else if (risk_lane_result[1].dep != ((stage == 2) ? 4'b0100 : 4'b0000)) begin
            fail($sformatf("good id kept in the mask, verdict in cycle %0d", 21 + stage));
          end
        end
        @(negedge clk);
        lane_risk_action = '0;
      end
      arb_all_verdict = '0;
      idle(4);
      while (order_queue.size() != 0) finish_head(1);
    end

    // A push dropped in its own cycle costs the next cycle's action nothing
    fill_buckets(2, 10);
    for (int bad = 0; bad < 2; bad++) begin
      acts = '0;
      acts[0] = make_action(0, 9, 2'd1, make_leg(153, ORDER_BUY, 1, 100), make_leg(154, ORDER_BUY, 1, 100));
      @(negedge clk);
      lane_risk_action = acts;
      acts = '0;
      acts[1] = make_action(1, 9, 2'd2, make_leg(155, ORDER_BUY, 1, 100), '0);
      @(negedge clk);
      lane_risk_action = acts;
      @(negedge clk);
      lane_risk_action = '0;
      arb_all_verdict = bad ? '{good: '0, bad: 4'b0010} : '0;
      @(negedge clk);
      arb_all_verdict = '0;
      if (!risk_lane_result[1].valid || risk_lane_result[1].pass != bad
          || risk_lane_result[1].reason.global_tokens == bad) begin
        fail($sformatf("action behind a push %s: result %h", bad ? "dropped" : "kept", risk_lane_result[1]));
      end
      idle(4);
      while (order_queue.size() != 0) finish_head(1);
    end
    idle(4);
  endtask

  // Two verdicts in one cycle: a good id and a bad one, then two bad ones, shown
  // in either of the gate's cycles, on actions that depend on one, both or none
  task automatic test_two_verdicts();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    tbt_verdict_t verdicts[2];
    verdicts[0] = '{good: 4'b0010, bad: 4'b0100};
    verdicts[1] = '{good: 4'b0000, bad: 4'b0110};
    fill_buckets(1000, 10);
    foreach (verdicts[v]) begin
      for (int stage = 0; stage < 2; stage++) begin
        acts = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          acts[lane] = make_action(lane, 12 + stage, 2'd1, make_leg(156 + lane, ORDER_BUY, 1, 100), '0);
        end
        acts[0].dep = 4'b0010;
        acts[1].dep = 4'b0100;
        acts[2].dep = 4'b0110;
        acts[3].dep = 4'b1000;
        @(negedge clk);
        lane_risk_action = acts;
        if (stage == 0) arb_all_verdict = verdicts[v];
        @(negedge clk);
        lane_risk_action = '0;
        arb_all_verdict = (stage == 1) ? verdicts[v] : '0;
        @(negedge clk);
        arb_all_verdict = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          bit         kept;
          tbt_emask_t dep;
          dep = acts[lane].dep & ~verdicts[v].good;
          kept = (acts[lane].dep & verdicts[v].bad) == '0;
          if (risk_lane_result[lane].valid != kept || (kept && risk_lane_result[lane].dep != dep)) begin
            fail($sformatf("two verdicts %0d in cycle %0d: lane %0d result %h", v, 21 + stage, lane,
                           risk_lane_result[lane]));
          end
        end
        idle(4);
      end
    end
  endtask

  // Early actions beside nominal ones in consecutive cycles, from either line,
  // on a few instruments so that the cross-cycle checks bind
  task automatic test_early();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    int early_pushes;
    // Fail events flood their queues here, as in random traffic
    events_lossy = 1;
    queue_on = 1;
    queue_drain = 1;
    early_pushes = 0;
    fill_buckets(1000, 20);
    for (int round = 0; round < 400; round++) begin
      acts = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ($urandom_range(0, 2) == 0) begin
          acts[lane] = make_action(lane, $urandom_range(0, 3), 2'($urandom_range(0, 2)),
                                   make_leg(160 + $urandom_range(0, 1), tbt_order_side_e'($urandom),
                                            $urandom_range(1, 20), $urandom_range(0, 60)),
                                   make_leg(162, ORDER_SELL, 1, 100));
          if ($urandom_range(0, 1) == 0) acts[lane].leg[1].valid = 1'b0;
        end
      end
      // Line A's early action, then line B's action of the same landing
      if (round % 2 == 0) begin
        for (int lane = 0; lane < NUM_LANES; lane++) acts[lane].early = 1'b1;
      end
      @(negedge clk);
      lane_risk_action = acts;
      arb_all_verdict = ($urandom_range(0, 15) == 0) ? random_verdict() : '0;
      foreach (risk_ord_push[slot]) early_pushes += risk_ord_push[slot].valid && risk_ord_push[slot].early;
      if ($urandom_range(0, 3) == 0) begin
        @(negedge clk);
        lane_risk_action = '0;
        arb_all_verdict = '0;
      end
    end
    @(negedge clk);
    lane_risk_action = '0;
    arb_all_verdict = '0;
    idle(40);
    if (early_pushes == 0) fail("no early order pushed");
  endtask

  // Adjust expecting an error answer
  task automatic adjust_error(input int instrument, input int qty);
    pending_adjust[instrument] = qty;
    host_write(ADJUST_QTY, 32'(qty));
    host_write(ADJUST_COMMIT, 32'(instrument), 1);
    idle(2);
    model.position[instrument] = (model.position.exists(instrument) ? model.position[instrument] : 0) + qty;
    pending_adjust.delete(instrument);
  endtask

  function automatic bit pair_faulted(input logic [31:0] level_word);
    return level_word[16] || level_word[17];
  endfunction

  // A one-leg action on row 2 of each lane (pairs 8 to 11)
  function automatic tbt_lane_action_t [NUM_LANES-1:0] row_two_actions(input logic [7:0] epoch);
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      acts[lane] = make_action(lane, 2, epoch, make_leg(160 + lane, ORDER_BUY, 1, 100), '0);
    end
    return acts;
  endfunction

  // Parity errors injected into each table stop only the pairs they touch
  task automatic test_parity();
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
    logic [31:0] data;
    int events;
    events_exact = 0;
    fill_buckets(1000, 100);
    slots = '0;
    slots[0] = '{valid: 1'b1, row: 6'd2, leg: LEG_A};
    slots[1] = '{valid: 1'b1, row: 6'd2, leg: LEG_B};
    map_slots(150, slots);
    slots = '0;
    slots[2] = '{valid: 1'b1, row: 6'd2, leg: LEG_A};
    map_slots(151, slots);

    // Position table: the bad word is found by the next update of instrument 150
    host_write(PARITY_INJECT, 32'h1);
    adjust(150, 5);
    host_read(PARITY_INJECT, data);
    if (data !== 0) fail($sformatf("PARITY_INJECT %h after its write", data));
    events = parity_events;
    adjust_error(150, 1);
    idle(4);
    if (parity_events == events) fail("no parity event for a position");
    model.pair_fault[8] = 1;
    model.pair_fault[9] = 1;
    host_read(PAIR_LEVEL_BASE + 16'(4 * 8), data);
    if (!data[16]) fail("pair 8 not inhibited by its leg's position");
    host_read(PAIR_LEVEL_BASE + 16'(4 * 10), data);
    if (pair_faulted(data)) fail("pair 10 inhibited by another instrument's position");
    message(row_two_actions(8'd1));
    idle(4);
    // A later update leaves the fault in place
    adjust_error(150, 2);
    idle(4);
    message(row_two_actions(8'd1));
    idle(4);
    // A set of a healthy position is refused and changes nothing
    host_write(ADJUST_QTY, 32'd77);
    host_write(POS_SET, 32'd151, 1);
    host_write(POS_READ, 32'd151);
    host_read(POS_DATA, data);
    if (data !== 0) fail($sformatf("position 151 = %0d after a refused set", $signed(data)));
    // The set rewrites the bad position and lifts the inhibit
    host_write(ADJUST_QTY, 32'd40);
    host_write(POS_SET, 32'd150);
    model.position[150] = 40;
    idle(4);
    model.pair_fault[8] = 0;
    model.pair_fault[9] = 0;
    host_write(POS_READ, 32'd150);
    host_read(POS_DATA, data);
    if (data !== 40) fail($sformatf("position 150 = %0d after the set", $signed(data)));
    host_read(PAIR_LEVEL_BASE + 16'(4 * 9), data);
    if (pair_faulted(data)) fail("pair 9 still inhibited after the set");
    message(row_two_actions(8'd2));
    @(negedge clk);
    lane_risk_pos_rd[0] = '{valid: 1'b1, row: 6'd2};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    idle(4);

    // Mirror: found by the lane's read, cleared by the next update of the instrument
    host_write(PARITY_INJECT, 32'h4);
    adjust(151, 3);
    events = parity_events;
    @(negedge clk);
    lane_risk_pos_rd[2] = '{valid: 1'b1, row: 6'd2};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    idle(8);
    if (parity_events == events) fail("no parity event for a mirror row");
    model.pair_fault[10] = 1;
    message(row_two_actions(8'd3));
    idle(4);
    adjust(151, 1);
    idle(2);
    model.pair_fault[10] = 0;
    message(row_two_actions(8'd3));
    idle(4);

    // Pair table: only pair 9 stops until its row is written again
    host_write(PARITY_INJECT, 32'h8);
    host_write(PAIR_TABLE_BASE + 16'(4 * 9), {8'd0, 8'd100, 16'd1});
    idle(2);
    host_read(PAIR_LEVEL_BASE + 16'(4 * 9), data);
    if (!data[17]) fail("pair 9 row error not shown");
    message(row_two_actions(8'd4));
    idle(4);
    host_write(PAIR_TABLE_BASE + 16'(4 * 9), {8'd0, 8'd100, 16'd1});
    idle(2);
    message(row_two_actions(8'd4));
    idle(4);

    // Global bucket registers: every pair stops until one is written again
    host_write(PARITY_INJECT, 32'h10);
    host_write(GLOBAL_DEPTH, 1000);
    idle(2);
    message(row_two_actions(8'd5));
    idle(4);
    host_read(PARITY_FAULT, data);
    if (!data[1]) fail("global bucket error not shown");
    host_write(GLOBAL_DEPTH, 1000);
    idle(2);
    message(row_two_actions(8'd5));
    idle(4);

    // Slot table: a row with one bad copy still names its pairs, so only those
    // stop, with an event on every update that reads it, until the book writes
    // the row again. The update itself goes through with the good copy.
    host_write(PARITY_INJECT, 32'h20);
    host_read(PARITY_INJECT, data);
    if (data !== 32'h20) fail($sformatf("PARITY_INJECT %h before its use", data));
    slots = '0;
    slots[3] = '{valid: 1'b1, row: 6'd2, leg: LEG_A};
    map_slots(152, slots);
    events = parity_events;
    adjust(152, 1);
    idle(4);
    if (parity_events == events) fail("no parity event for a slot row copy");
    host_read(PARITY_FAULT, data);
    if (data[0]) fail("a slot row with one bad copy stopped every pair");
    if (!data[2]) fail("slot row stop not shown in PARITY_FAULT");
    host_read(PAIR_LEVEL_BASE + 16'(4 * 11), data);
    if (!data[16]) fail("pair 11 not inhibited by its leg's slot row");
    host_read(PAIR_LEVEL_BASE + 16'(4 * 10), data);
    if (pair_faulted(data)) fail("pair 10 inhibited by another instrument's slot row");
    model.pair_fault[11] = 1;
    message(row_two_actions(8'd6));
    idle(4);
    @(negedge clk);
    lane_risk_pos_rd[3] = '{valid: 1'b1, row: 6'd2};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    idle(2);
    events = parity_events;
    adjust(152, 2);
    idle(4);
    if (parity_events == events) fail("no parity event for a later update of the slot row");
    message(row_two_actions(8'd6));
    idle(4);
    map_slots(152, slots);
    idle(2);
    model.pair_fault[11] = 0;
    host_read(PAIR_LEVEL_BASE + 16'(4 * 11), data);
    if (pair_faulted(data)) fail("pair 11 still inhibited after its slot row was written");
    message(row_two_actions(8'd6));
    idle(4);

    // Slot table, both copies bad: the row cannot name its pairs, so every
    // pair stops until the row is copied again and the host clears the fault
    host_write(PARITY_INJECT, 32'h2);
    map_slots(152, slots);
    adjust_error(152, 1);
    idle(4);
    model.slot_fault = 1;
    host_read(PARITY_FAULT, data);
    if (!data[0]) fail("slot row error not shown");
    message(row_two_actions(8'd7));
    idle(4);
    map_slots(152, slots);
    host_write(PARITY_FAULT, 32'h1);
    idle(2);
    model.slot_fault = 0;
    message(row_two_actions(8'd7));
    idle(4);
    host_read(STATUS, data);
    if (data[2]) fail($sformatf("parity fault still in STATUS %h", data));
    if (parity_counts == 0) fail("no parity error counted for statistics");
  endtask

  // Instrument 170 is leg A of pair 21 (lane 1, row 5)
  function automatic tbt_pair_slot_t [NUM_LANES-1:0] inject_slots();
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
    slots = '0;
    slots[1] = '{valid: 1'b1, row: 6'd5, leg: LEG_A};
    return slots;
  endfunction

  task automatic map_inject_instrument();
    map_slots(170, inject_slots());
    adjust(170, 9);
  endtask

  // An update of 170 answers OKAY and finds no parity error
  task automatic expect_clean_update(input string after);
    logic [31:0] data;
    int events;
    events = parity_events;
    adjust(170, 1);
    idle(6);
    if (parity_events != events) fail($sformatf("EVT_PARITY %s", after));
    host_read(PAIR_LEVEL_BASE + 16'(4 * 21), data);
    if (pair_faulted(data)) fail($sformatf("pair 21 stopped %s", after));
  endtask

  // An update of 170 finds its position bad, and POS_SET repairs it
  task automatic expect_bad_position(input string after);
    logic [31:0] data;
    int events;
    events = parity_events;
    adjust_error(170, 1);
    idle(6);
    if (parity_events == events) fail($sformatf("no EVT_PARITY %s", after));
    host_read(PAIR_LEVEL_BASE + 16'(4 * 21), data);
    if (!data[16]) fail($sformatf("pair 21 not stopped %s", after));
    host_write(ADJUST_QTY, 32'd9);
    host_write(POS_SET, 32'd170);
    model.position[170] = 9;
    idle(4);
  endtask

  // Every PARITY_INJECT bit reads back as written, a write of 0 takes back an
  // unused injection, and an injection left in place is used exactly once
  task automatic test_parity_inject_write();
    logic [31:0] data;
    int events;
    events_exact = 0;
    map_inject_instrument();

    for (int bit_index = 0; bit_index < 6; bit_index++) begin
      host_write(PARITY_INJECT, 32'd1 << bit_index);
      host_read(PARITY_INJECT, data);
      if (data !== 32'd1 << bit_index) begin
        fail($sformatf("PARITY_INJECT %h after a write of %h", data, 32'd1 << bit_index));
      end
      host_write(PARITY_INJECT, 32'h0);
      host_read(PARITY_INJECT, data);
      if (data !== 32'h0) fail($sformatf("PARITY_INJECT %h after bit %0d was taken back", data, bit_index));
    end
    host_write(PARITY_INJECT, 32'h3F);
    host_write(PARITY_INJECT, 32'h01);
    host_read(PARITY_INJECT, data);
    if (data !== 32'h01) fail($sformatf("PARITY_INJECT %h after 0x3F and then 0x01", data));

    // Bit 0 left in place: the next position write takes it, and only that one
    adjust(170, 2);
    host_read(PARITY_INJECT, data);
    if (data !== 32'h0) fail($sformatf("PARITY_INJECT %h after its use", data));
    expect_bad_position("after an injection left in place");
    expect_clean_update("after the repair");

    // Bit 0 taken back alone, as the case that was seen to corrupt
    host_write(PARITY_INJECT, 32'h01);
    host_write(PARITY_INJECT, 32'h0);
    expect_clean_update("after bit 0 was taken back");
    expect_clean_update("on the second update after bit 0 was taken back");

    // Every bit taken back, then a write of every table
    host_write(PARITY_INJECT, 32'h3F);
    host_write(PARITY_INJECT, 32'h0);
    events = parity_events;
    map_slots(170, inject_slots());
    expect_clean_update("after every bit was taken back");
    @(negedge clk);
    lane_risk_pos_rd[1] = '{valid: 1'b1, row: 6'd5};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    host_write(PAIR_TABLE_BASE + 16'(4 * 21), {8'd0, 8'd10, 16'd1});
    host_write(GLOBAL_DEPTH, 32'd10);
    expect_clean_update("on the second update after every bit was taken back");
    if (parity_events != events) fail("EVT_PARITY after every bit was taken back");
    host_read(PARITY_FAULT, data);
    if (data !== 32'h0) fail($sformatf("PARITY_FAULT %h after every bit was taken back", data));
    host_read(PAIR_LEVEL_BASE + 16'(4 * 21), data);
    if (data[17]) fail("pair 21 row error after bit 3 was taken back");
  endtask

  // A PARITY_INJECT write taken k cycles after an order done on 170. The
  // order's position write is in the second of them, so at k = 2 the two
  // meet: that write uses the bit held before, and the written value stays.
  task automatic test_parity_inject_meet();
    logic [31:0] data;
    events_exact = 0;
    map_inject_instrument();
    for (int armed = 0; armed < 2; armed++) begin
      for (int k = 1; k <= 3; k++) begin
        bit used;
        bit kept;
        logic [31:0] written;
        written = armed ? 32'h0 : 32'h01;
        used = armed ? k >= 2 : k < 2;
        kept = !armed && k >= 2;
        if (armed) host_write(PARITY_INJECT, 32'h01);

        @(negedge clk);
        ord_risk_done = '0;
        ord_risk_done.valid = 1'b1;
        ord_risk_done.instrument = INST_W'(170);
        ord_risk_done.qty = QTY_W'(3);
        ord_risk_done.pair = PAIR_W'(21);
        for (int step = 1; step <= k; step++) begin
          @(negedge clk);
          ord_risk_done = '0;
        end
        host_req = '0;
        host_req.valid = 1'b1;
        host_req.write = 1'b1;
        host_req.addr = PARITY_INJECT;
        host_req.wdata = written;
        do begin
          @(posedge clk);
        end while (!host_rsp.ready);
        @(negedge clk);
        host_req = '0;
        idle(4);

        host_read(PARITY_INJECT, data);
        if (data !== (kept ? 32'h01 : 32'h0)) begin
          fail($sformatf("PARITY_INJECT %h after a write of %h at done+%0d", data, written, k));
        end
        if (kept) host_write(PARITY_INJECT, 32'h0);
        if (used) begin
          expect_bad_position($sformatf("after a write of %h at done+%0d", written, k));
        end else begin
          expect_clean_update($sformatf("after a write of %h at done+%0d", written, k));
        end
      end
    end
  endtask

  // Every pushed entry carries its action's replay mark, early or not
  task automatic test_replay();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    int marked;
    int unmarked;
    events_lossy = 1;
    queue_on = 1;
    queue_drain = 1;
    marked = 0;
    unmarked = 0;
    fill_buckets(1000, 60);
    for (int round = 0; round < 120; round++) begin
      acts = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ($urandom_range(0, 1) == 0) begin
          acts[lane] = make_action(lane, $urandom_range(0, 3), 2'($urandom_range(0, 2)),
                                   make_leg(180 + lane, ORDER_BUY, 1, 1000),
                                   make_leg(184 + lane, ORDER_SELL, 1, 1000));
          if ($urandom_range(0, 2) == 0) acts[lane].leg[1].valid = 1'b0;
          acts[lane].replay = 1'($urandom);
          acts[lane].early = 1'($urandom);
        end
      end
      @(negedge clk);
      lane_risk_action = acts;
      foreach (risk_ord_push[slot]) begin
        if (risk_ord_push[slot].valid && risk_ord_push[slot].replay) marked++;
        if (risk_ord_push[slot].valid && !risk_ord_push[slot].replay) unmarked++;
      end
      @(negedge clk);
      lane_risk_action = '0;
      foreach (risk_ord_push[slot]) begin
        if (risk_ord_push[slot].valid && risk_ord_push[slot].replay) marked++;
        if (risk_ord_push[slot].valid && !risk_ord_push[slot].replay) unmarked++;
      end
    end
    idle(40);
    if (marked == 0 || unmarked == 0) fail($sformatf("%0d replayed and %0d live pushes", marked, unmarked));
  endtask

  // Kill and lapse: from the cycle the gate takes the write (or the lapse
  // shows) to the last push and to risk_ord_kill, with a message every cycle
  task automatic test_stop_bound();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    stop_allowed = 1;
    fill_buckets(1000, 100);
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        host_write(HEARTBEAT_WINDOW, 32'd30);
        host_write(CONTROL, 32'd2);
        host_write(HEARTBEAT, 32'd0);
      end
      fork
        begin
          for (int i = 0; i < 60; i++) begin
            @(negedge clk);
            acts = '0;
            acts[i%NUM_LANES] = make_action(i % NUM_LANES, i, 8'd1, make_leg(170, ORDER_BUY, 1, 1000), '0);
            lane_risk_action = acts;
          end
          @(negedge clk);
          lane_risk_action = '0;
        end
        begin
          if (round == 0) begin
            idle(20);
            host_write(CONTROL, 32'd1);
          end else begin
            while (!model.lapse) @(negedge clk);
          end
        end
      join
      idle(4);
      if (round == 0) begin
        $display("INFO kill: write taken in cycle %0d, last push %0d, risk_ord_kill from %0d", control_cycle,
                 last_push_cycle, kill_cycle);
        if (last_push_cycle != control_cycle + 1 || kill_cycle != control_cycle + 2) begin
          fail("kill bound differs from the specification");
        end
        host_write(CONTROL, 32'd0);
      end else begin
        $display("INFO lapse: shown in cycle %0d, last push %0d, risk_ord_kill from %0d", lapse_cycle,
                 last_push_cycle, kill_cycle);
        if (last_push_cycle != lapse_cycle || kill_cycle != lapse_cycle + 1) begin
          fail("lapse bound differs from the specification");
        end
        host_write(CONTROL, 32'd0);
      end
      idle(4);
    end
  endtask

  // One to four ids of the pool, each with a good or a bad verdict
  function automatic tbt_verdict_t random_verdict();
    tbt_emask_t ids;
    tbt_emask_t good;
    ids = tbt_emask_t'($urandom_range(1, (1 << NUM_EPOCHS) - 1));
    if ($urandom_range(0, 2) != 0) ids = tbt_emask_t'(1) << $urandom_range(0, NUM_EPOCHS - 1);
    good = tbt_emask_t'($urandom);
    return '{good: ids & good, bad: ids & ~good};
  endfunction

  // ---------------------------------------------------------------------------
  // Widest sums

  localparam longint QTY_MAX = (longint'(1) << QTY_W) - 1;
  localparam longint QTY_HALF = longint'(1) << (QTY_W - 1);
  localparam longint ROOM_MAX = (longint'(1) << POS_W) - 1;
  localparam longint ROOM_MIN = -(longint'(1) << POS_W);

  // Prices at the ends of their field: buys at 2^32 - 1, sells at 1
  function automatic tbt_leg_order_t wide_leg(input int instrument, input tbt_order_side_e side,
                                              input longint qty, input longint headroom);
    tbt_leg_order_t leg;
    leg = make_leg(instrument, side, 0, headroom);
    leg.qty = QTY_W'(qty);
    leg.price = (side == ORDER_BUY) ? '1 : 32'd1;
    return leg;
  endfunction

  function automatic tbt_order_side_e other_side(input tbt_order_side_e side);
    return (side == ORDER_BUY) ? ORDER_SELL : ORDER_BUY;
  endfunction

  // The stimulus below is built to land on one side of a flip. These checks
  // catch stimulus that missed it, against the model's result.
  task automatic expect_model(input int lane, input bit pass, input string what);
    if (model_result[lane].pass != pass) begin
      fail($sformatf("%s: lane %0d %s in the model, built to %s", what, lane,
                     model_result[lane].pass ? "passes" : "fails", pass ? "pass" : "fail"));
    end
  endtask

  // One leg against headrooms at the ends of their range and next to its quantity
  task automatic widest_headroom();
    longint qtys[5];
    longint rooms[7];
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    int count;
    qtys = '{0, 1, QTY_HALF - 1, QTY_HALF, QTY_MAX};
    count = 0;
    for (int side = 0; side < 2; side++) begin
      foreach (qtys[q]) begin
        rooms = '{ROOM_MIN, -1, 0, qtys[q] - 1, qtys[q], ROOM_MAX - 1, ROOM_MAX};
        foreach (rooms[r]) begin
          int lane;
          lane = count % NUM_LANES;
          acts = '0;
          acts[lane] = make_action(lane, 1, 2'd1, wide_leg(200, tbt_order_side_e'(side), qtys[q], rooms[r]), '0);
          message(acts);
          idle(4);
          expect_model(lane, qtys[q] <= rooms[r], $sformatf("qty %0d, headroom %0d", qtys[q], rooms[r]));
          count++;
        end
      end
    end
  endtask

  // Two legs of 2^32 - 1 on one side of one instrument pass together, since a
  // leg does not count its own action's other leg. Behind them, in the same
  // cycle and 1 to 5 cycles later, the sums reach 2^33 - 1, 2^33 and
  // 3 * 2^32 - 3, where a sum cut to 32 or 33 bits would wrap under the headroom.
  task automatic widest_wrap();
    tbt_lane_action_t [NUM_LANES-1:0] first;
    tbt_lane_action_t [NUM_LANES-1:0] probes;
    for (int side = 0; side < 2; side++) begin
      tbt_order_side_e buy_sell;
      buy_sell = tbt_order_side_e'(side);
      for (int gap = 0; gap <= 5; gap++) begin
        first = '0;
        first[0] = make_action(0, 2, 2'd1, wide_leg(210, buy_sell, QTY_MAX, ROOM_MAX),
                               wide_leg(210, buy_sell, QTY_MAX, ROOM_MAX));
        probes = '0;
        probes[1] = make_action(1, 2, 2'd1, wide_leg(210, buy_sell, 1, ROOM_MAX),
                                wide_leg(210, buy_sell, 2, ROOM_MAX));
        probes[2] = make_action(2, 2, 2'd1, wide_leg(210, buy_sell, QTY_MAX, ROOM_MAX), '0);
        probes[3] = make_action(3, 2, 2'd1, wide_leg(210, other_side(buy_sell), QTY_MAX, ROOM_MAX),
                                wide_leg(211, buy_sell, QTY_MAX, ROOM_MAX));
        if (gap == 0) begin
          probes[0] = first[0];
          message(probes);
        end else begin
          @(negedge clk);
          lane_risk_action = first;
          repeat (gap - 1) begin
            @(negedge clk);
            lane_risk_action = '0;
          end
          @(negedge clk);
          lane_risk_action = probes;
          @(negedge clk);
          lane_risk_action = '0;
        end
        idle(3);
        expect_model(1, gap == 5, $sformatf("1 and 2 behind 2^33 - 2, gap %0d", gap));
        expect_model(2, 0, $sformatf("2^32 - 1 behind 2^33 - 2, gap %0d", gap));
        expect_model(3, 1, $sformatf("other side and instrument, gap %0d", gap));
        idle(8);
      end
    end
  endtask

  // Positions at the ends of the 32-bit signed range, through adjusts and
  // orders done, read back from the lane mirrors and the host window
  task automatic read_position(input int instrument, input int row);
    logic [31:0] data;
    @(negedge clk);
    lane_risk_pos_rd[1] = '{valid: 1'b1, row: ROW_W'(row)};
    lane_risk_pos_rd[2] = '{valid: 1'b1, row: ROW_W'(row)};
    @(negedge clk);
    lane_risk_pos_rd = '0;
    host_write(POS_READ, 32'(instrument));
    host_read(POS_DATA, data);
    if (data !== 32'(model.position[instrument])) begin
      fail($sformatf("position %0d = %0d, expected %0d", instrument, $signed(data), model.position[instrument]));
    end
  endtask

  task automatic order_done(input int instrument, input int pair, input longint qty);
    @(negedge clk);
    ord_risk_done = '0;
    ord_risk_done.valid = 1'b1;
    ord_risk_done.instrument = INST_W'(instrument);
    ord_risk_done.pair = PAIR_W'(pair);
    ord_risk_done.qty = QTY_W'(qty);
    @(negedge clk);
    ord_risk_done = '0;
    idle(2);
  endtask

  task automatic widest_positions();
    tbt_pair_slot_t [NUM_LANES-1:0] slots;
    slots = '0;
    slots[1] = '{valid: 1'b1, row: 6'd9, leg: LEG_A};
    slots[2] = '{valid: 1'b1, row: 6'd9, leg: LEG_B};
    map_slots(220, slots);
    adjust(220, int'(QTY_HALF - 1));
    read_position(220, 9);
    order_done(220, 9 * NUM_LANES + 1, -QTY_HALF);
    read_position(220, 9);
    adjust(220, -int'(QTY_HALF - 1));
    read_position(220, 9);
    order_done(220, 9 * NUM_LANES + 2, QTY_HALF - 1);
    read_position(220, 9);
    adjust(220, 1);
    read_position(220, 9);
  endtask

  // Every subset of the actions just ahead passes, beside every set of passing
  // lower lanes of the same message, all on one side of one instrument. A
  // passing action lands exactly on its position limit, and a failing one a unit
  // past it or on a pre-check. Lane 3 then lands on its limit, a unit past it,
  // or asks for 2^32 - 1.
  task automatic test_widest_subsets();
    longint ahead_qty[NUM_LANES];
    longint lower_qty[NUM_LANES-1];
    tbt_lane_action_t [NUM_LANES-1:0] ahead;
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    ahead_qty = '{64'h1000_0001, 64'h1010_0003, 64'h1FFF_FFFB, 64'h1000_0007};
    lower_qty = '{64'h0800_000B, 64'h0C00_000D, 64'h07FF_FFF1};
    fill_buckets(65535, 255);
    for (int side = 0; side < 2; side++) begin
      tbt_order_side_e buy_sell;
      buy_sell = tbt_order_side_e'(side);
      for (int variant = 0; variant < 3; variant++) begin
        for (int subset = 0; subset < 16; subset++) begin
          for (int lower = 0; lower < 8; lower++) begin
            longint taken;
            longint qty;
            longint room;
            bit     last_pass;

            // Actions just ahead, lane 3's leg B on the other side
            taken = 0;
            ahead = '0;
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              bit pass;
              bit precheck;
              pass = subset[lane];
              precheck = !pass && lane % 2 == 0;
              room = ahead_qty[lane] + taken - ((pass || precheck) ? 0 : 1);
              ahead[lane] = make_action(lane, 20, 2'd1, wide_leg(230, buy_sell, ahead_qty[lane], room),
                                        wide_leg(230, buy_sell, ahead_qty[lane], room));
              if (lane == 3) begin
                ahead[lane].leg[1] = wide_leg(230, other_side(buy_sell), ahead_qty[lane], ROOM_MAX);
              end
              if (precheck) ahead[lane].leg[1].precheck_fail.collar = 1'b1;
              if (pass) taken += ahead_qty[lane] * ((lane == 3) ? 1 : 2);
            end

            // Lower lanes of the next message
            acts = '0;
            for (int lane = 0; lane < NUM_LANES - 1; lane++) begin
              bit pass;
              bit precheck;
              pass = lower[lane];
              precheck = !pass && lane == 1;
              room = lower_qty[lane] + taken - ((pass || precheck) ? 0 : 1);
              acts[lane] = make_action(lane, 21, 2'd1, wide_leg(230, buy_sell, lower_qty[lane], room),
                                       wide_leg(230, buy_sell, lower_qty[lane], room));
              if (precheck) acts[lane].leg[0].precheck_fail.price = 1'b1;
              if (pass) taken += 2 * lower_qty[lane];
            end

            // Lane 3 on its limit, a unit past it, or at the largest quantity
            room = ROOM_MAX;
            case (variant)
              0: qty = ROOM_MAX - taken;
              1: begin
                qty = ROOM_MAX - taken + 1;
                if (taken == 0) begin
                  qty = QTY_MAX;
                  room = ROOM_MAX - 1;
                end
              end
              default: qty = QTY_MAX;
            endcase
            last_pass = variant == 0 || (variant == 2 && taken == 0);
            acts[3] = make_action(3, 21, 2'd1, wide_leg(230, buy_sell, qty, room),
                                  wide_leg(231, other_side(buy_sell), QTY_MAX, ROOM_MAX));

            @(negedge clk);
            lane_risk_action = ahead;
            @(negedge clk);
            lane_risk_action = acts;
            @(negedge clk);
            lane_risk_action = '0;
            @(negedge clk);
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              expect_model(lane, subset[lane], $sformatf("ahead, subset %0d", subset));
            end
            @(negedge clk);
            for (int lane = 0; lane < NUM_LANES - 1; lane++) begin
              expect_model(lane, lower[lane], $sformatf("lower lanes %0d behind subset %0d", lower, subset));
            end
            expect_model(3, last_pass,
                         $sformatf("variant %0d, lower lanes %0d, subset %0d", variant, lower, subset));
            idle(8);
          end
        end
      end
    end
  endtask

  // Bad verdicts that drop, in the cycle they are shown, the legs pushed just
  // ahead on the same instrument at the widest quantities. Frames 0, 1 and 2
  // push in cycles 20, 21 and 22 of frame 3's action, and each set of them is
  // made bad in cycle 21 together with each set in cycle 22.
  task automatic widest_verdicts();
    longint ahead_qty[3];
    tbt_lane_action_t [NUM_LANES-1:0] acts[4];
    ahead_qty = '{QTY_HALF / 2 - 3, QTY_HALF / 2 + 1, QTY_HALF - 1};
    for (int side = 0; side < 2; side++) begin
      tbt_order_side_e buy_sell;
      buy_sell = tbt_order_side_e'(side);
      for (int variant = 0; variant < 3; variant++) begin
        for (int early_bad = 0; early_bad < 8; early_bad++) begin
          for (int late_bad = 0; late_bad < 8; late_bad++) begin
            longint taken;
            longint qty;
            longint room;

            // A leg pushed in cycle 20 or 21 leaves the sums only for a bad
            // verdict by cycle 21, and one pushed in cycle 22 for one by 22
            taken = 0;
            for (int frame = 0; frame < 3; frame++) begin
              acts[frame] = '0;
              acts[frame][frame] = make_action(frame, 22, 2'(frame),
                                               wide_leg(232, buy_sell, ahead_qty[frame], ROOM_MAX),
                                               wide_leg(233 + frame, buy_sell, QTY_MAX, ROOM_MAX));
              if (!early_bad[frame] && !(frame == 2 && late_bad[frame])) taken += ahead_qty[frame];
            end
            room = ROOM_MAX;
            case (variant)
              0: qty = ROOM_MAX - taken;
              1: begin
                qty = ROOM_MAX - taken + 1;
                if (taken == 0) begin
                  qty = QTY_MAX;
                  room = ROOM_MAX - 1;
                end
              end
              default: qty = QTY_MAX;
            endcase
            acts[3] = '0;
            acts[3][3] = make_action(3, 22, 2'd3, wide_leg(232, buy_sell, qty, room), '0);

            for (int frame = 0; frame < 3; frame++) begin
              @(negedge clk);
              lane_risk_action = acts[frame];
            end
            @(negedge clk);
            lane_risk_action = acts[3];
            arb_all_verdict = '{good: '0, bad: tbt_emask_t'(early_bad)};
            @(negedge clk);
            lane_risk_action = '0;
            arb_all_verdict = '{good: '0, bad: tbt_emask_t'(late_bad)};
            @(negedge clk);
            arb_all_verdict = '0;
            @(negedge clk);
            expect_model(3, variant == 0 || (variant == 2 && taken == 0),
                         $sformatf("variant %0d, bad %b in cycle 21 and %b in 22", variant, early_bad,
                                   late_bad));
            idle(8);
          end
        end
      end
    end
  endtask

  // Three messages back to back, so that the first two push in cycles 21 and
  // 22 of the third
  task automatic three_messages(input tbt_lane_action_t [NUM_LANES-1:0] two_ahead,
                                input tbt_lane_action_t [NUM_LANES-1:0] one_ahead,
                                input tbt_lane_action_t [NUM_LANES-1:0] acts);
    @(negedge clk);
    lane_risk_action = two_ahead;
    @(negedge clk);
    lane_risk_action = one_ahead;
    @(negedge clk);
    lane_risk_action = acts;
    @(negedge clk);
    lane_risk_action = '0;
    idle(12);
  endtask

  function automatic tbt_lane_action_t [NUM_LANES-1:0] token_message(input int message, input int row,
                                                                     input bit [NUM_LANES-1:0] lanes,
                                                                     input bit [NUM_LANES-1:0] two_legs);
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    acts = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lanes[lane]) begin
        acts[lane] = make_action(lane, row, 2'd1, make_leg(240 + 8 * message + lane, ORDER_BUY, 1, 100),
                                 make_leg(244 + 8 * message + lane, ORDER_SELL, 1, 100));
        acts[lane].leg[1].valid = two_legs[lane];
      end
    end
    return acts;
  endfunction

  // Lanes that pass in lane order when only the free count binds
  function automatic bit [NUM_LANES-1:0] passes_with(input int free, input bit [NUM_LANES-1:0] two_legs);
    bit [NUM_LANES-1:0] pass;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int legs;
      legs = two_legs[lane] ? 2 : 1;
      pass[lane] = free >= legs;
      if (pass[lane]) free -= legs;
    end
    return pass;
  endfunction

  // Entries listed by the order builder, all of one pair
  function automatic tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] listed(input int count, input int pair);
    tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] entries;
    entries = '0;
    for (int entry = 0; entry < count; entry++) begin
      entries[entry].valid = 1'b1;
      entries[entry].instrument = INST_W'(300 + entry);
      entries[entry].qty = QTY_W'(1);
      entries[entry].pair = PAIR_W'(pair);
    end
    return entries;
  endfunction

  // A pair's level refilled to its new depth, one token a tick
  task automatic set_pair_depth(input int pair, input int depth);
    host_write(PAIR_TABLE_BASE + 16'(4 * pair), {8'd0, 8'(depth), 16'd1});
    host_write(PAIR_TICK, 1);
    idle(depth + 10);
    host_write(PAIR_TICK, 0);
    idle(2);
  endtask

  // The global bucket, a pair bucket and the queue swept through exactly empty
  // and one left for each lane, and below empty, with legs pushed in cycles 21
  // and 22 and up to 16 entries listed
  task automatic test_widest_tokens();
    int depths[$];
    int pair;
    bit [NUM_LANES-1:0] want;

    // Global: 16 entries listed, 5 legs pushed in cycle 21 and 4 in cycle 22
    ord_all_queue = listed(16, 200);
    depths = '{0, 8, 16, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 65535};
    foreach (depths[d]) begin
      fill_buckets(depths[d], 255);
      three_messages(token_message(0, 30, 4'b1111, 4'b0010), token_message(1, 31, 4'b1111, 4'b0000),
                     token_message(2, 32, 4'b1111, 4'b1010));
      if (depths[d] >= 25) begin
        want = passes_with(depths[d] - 25, 4'b1010);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          expect_model(lane, want[lane], $sformatf("global depth %0d", depths[d]));
        end
      end
    end
    ord_all_queue = '0;

    // Pair 129 (lane 1, row 32): none or 16 of its entries listed, two of its
    // legs pushed in each of cycles 21 and 22
    pair = 32 * NUM_LANES + 1;
    for (int count = 0; count <= ORDER_QUEUE_DEPTH; count += ORDER_QUEUE_DEPTH) begin
      ord_all_queue = listed(count, pair);
      for (int depth = 0; depth <= count + 8; depth++) begin
        for (int legs = 1; legs <= 2; legs++) begin
          if (legs == 1 && depth != count + 4 && depth != count + 5) continue;
          set_pair_depth(pair, depth);
          three_messages(token_message(0, 32, 4'b0010, 4'b0010), token_message(1, 32, 4'b0010, 4'b0010),
                         token_message(2, 32, 4'b0010, (legs == 2) ? 4'b0010 : 4'b0000));
          if (depth >= count + 4) begin
            expect_model(1, depth - count - 4 >= legs,
                         $sformatf("pair depth %0d, %0d listed, %0d legs", depth, count, legs));
          end
        end
      end
    end
    set_pair_depth(pair, 255);
    three_messages(token_message(0, 32, 4'b1111, 4'b1111), token_message(1, 32, 4'b1111, 4'b1111),
                   token_message(2, 32, 4'b1111, 4'b1111));
    ord_all_queue = '0;

    // Queue: 5 legs pushed in cycle 21 and 8 in cycle 22
    for (int free = 0; free <= ORDER_QUEUE_DEPTH; free++) begin
      ord_risk_free = (QUEUE_IDX_W + 1)'(free);
      three_messages(token_message(0, 33, 4'b1111, 4'b0010), token_message(1, 34, 4'b1111, 4'b1111),
                     token_message(2, 35, 4'b1111, 4'b1010));
      if (free >= 13) begin
        want = passes_with(free - 13, 4'b1010);
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          expect_model(lane, want[lane], $sformatf("%0d queue slots free", free));
        end
      end
    end
    ord_risk_free = (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH);
  endtask

  task automatic test_widest_sums();
    fill_buckets(65535, 255);
    widest_headroom();
    widest_wrap();
    widest_verdicts();
    widest_positions();
  endtask

  // Random traffic from the model's point of view
  task automatic test_random();
    int rounds;
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2000;
    events_lossy = 1;
    // With the queue on, orders wait, leave and abort as the order builder would
    queue_on = $test$plusargs("queue");
    queue_drain = queue_on;
    queue_abort_percent = 20;
    for (int round = 0; round < rounds; round++) begin
      if (round % 20 == 0) begin
        @(negedge clk);
        lane_risk_action = '0;
        arb_all_verdict = '0;
        idle(4);
        // With the queue on, a small global bucket binds as often as the pair buckets
        fill_buckets(queue_on ? $urandom_range(4, 12) : 40, 3);
      end
      acts = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ($urandom_range(0, 2) != 0) begin
          acts[lane] = make_action(lane, $urandom_range(0, 7), 8'($urandom_range(0, 3)),
                                   make_leg($urandom_range(0, 3), tbt_order_side_e'($urandom),
                                            $urandom_range(1, 50), $urandom_range(0, 120) - 20),
                                   make_leg($urandom_range(0, 3), tbt_order_side_e'($urandom),
                                            $urandom_range(1, 50), $urandom_range(0, 120) - 20));
          if ($urandom_range(0, 2) == 0) acts[lane].leg[$urandom_range(0, 1)].valid = 1'b0;
          if ($urandom_range(0, 9) == 0) acts[lane].leg[0].precheck_fail = tbt_risk_reason_t'($urandom);
          if ($urandom_range(0, 19) == 0) acts[lane].action = ACT_NONE;
          if ($urandom_range(0, 19) == 0) acts[lane].shadow = 1'b1;
          acts[lane].early = 1'($urandom);
          acts[lane].replay = 1'($urandom);
          if ($urandom_range(0, 3) == 0) acts[lane].dep = '0;
          else if ($urandom_range(0, 2) == 0) acts[lane].dep[$urandom_range(0, NUM_EPOCHS - 1)] = 1'b1;
        end
      end
      @(negedge clk);
      lane_risk_action = acts;
      if (!queue_on) ord_risk_free = (QUEUE_IDX_W + 1)'($urandom_range(0, ORDER_QUEUE_DEPTH));
      if ($urandom_range(0, 15) == 0) arb_all_chan_status = tbt_chan_status_t'($urandom);
      arb_all_verdict = '0;
      if ($urandom_range(0, 9) == 0) begin
        arb_all_verdict = random_verdict();
      end
      if ($urandom_range(0, 2) == 0) begin
        @(negedge clk);
        lane_risk_action = '0;
        arb_all_verdict = '0;
      end
    end
    @(negedge clk);
    lane_risk_action = '0;
    arb_all_verdict = '0;
    idle(40);
  endtask

  // ---------------------------------------------------------------------------
  // Kill, lapse and parity events

  localparam int unsigned RAISE_WINDOW = 10;

  // A write taken by the gate in cycle at, which must not have begun. The request is held
  // through its answer in at+1, so the next one can be taken in at+2.
  task automatic host_write_in(input longint at, input logic [15:0] addr, input logic [31:0] wdata);
    if (cycle > at) begin
      fail($sformatf("write %h for cycle %0d comes too late", addr, at));
      return;
    end
    while (cycle < at) @(negedge clk);
    host_req = '{valid: 1'b1, write: 1'b1, addr: addr, wdata: wdata};
    @(negedge clk);
    if (!host_rsp.ready || host_rsp.error) fail($sformatf("write %h in cycle %0d not answered", addr, at));
    @(negedge clk);
    host_req = '0;
  endtask

  // The chosen codes raised in cycle at. EVT_PARITY comes from a table written with its parity
  // inverted in at-2 (the global bucket, or pair 1's row), the lapse from a HEARTBEAT write in
  // at-RAISE_WINDOW-1 and the kill from a CONTROL write in at.
  task automatic raise_codes(input bit parity, input bit lapse, input bit kill, input longint at,
                             input bit pair_table = 0);
    logic [31:0] row;
    row = {8'd0, 8'(model.pair_depth[1]), 16'(model.pair_period[1])};
    host_write(CONTROL, 32'd0);
    host_write(GLOBAL_DEPTH, 32'(model.global_depth));
    host_write(PAIR_TABLE_BASE + 16'd4, row);
    host_write(HEARTBEAT_WINDOW, RAISE_WINDOW);
    if (parity) host_write(PARITY_INJECT, pair_table ? 32'h08 : 32'h10);
    if (lapse) begin
      host_write_in(at - RAISE_WINDOW - 3, CONTROL, 32'd2);
      host_write_in(at - RAISE_WINDOW - 1, HEARTBEAT, 32'd0);
    end
    if (parity && pair_table) host_write_in(at - 2, PAIR_TABLE_BASE + 16'd4, row);
    if (parity && !pair_table) host_write_in(at - 2, GLOBAL_DEPTH, 32'(model.global_depth));
    if (kill) host_write_in(at, CONTROL, lapse ? 32'd3 : 32'd1);
    while (cycle <= at) @(negedge clk);
  endtask

  // The codes the model raised in cycle at, against those the stimulus was built to raise
  task automatic expect_raised(input tbt_evt_code_e codes[$], input longint at, input string what);
    foreach (codes[i]) begin
      if (!raise_cycle.exists(codes[i]) || raise_cycle[codes[i]] != at) begin
        fail($sformatf("%s: %s not raised in cycle %0d in the model", what, codes[i].name(), at));
      end
    end
  endtask

  // The codes that left since mark, in order
  task automatic expect_codes_out(input int mark, input tbt_evt_code_e codes[$], input string what);
    string seen;
    bit    same;
    same = codes_out.size() == mark + codes.size();
    foreach (codes[i]) same &= mark + i < codes_out.size() && codes_out[mark+i] == codes[i];
    seen = "";
    for (int i = mark; i < codes_out.size(); i++) seen = {seen, " ", codes_out[i].name()};
    if (!same) fail($sformatf("%s: codes out%s", what, seen));
    else checks++;
  endtask

  // Window 100, check on and kill clear. The kill switch is set by a write taken in the cycle
  // the watchdog finds the window passed (h+101), and in the cycles either side. Both events
  // leave, the lapse ahead of the kill when they meet.
  task automatic test_kill_at_lapse();
    longint heartbeat_at;
    longint kill_at;
    int     mark;
    stop_allowed = 1;
    host_write(HEARTBEAT_WINDOW, 32'd100);
    for (int offset = -1; offset <= 1; offset++) begin
      mark = codes_out.size();
      host_write(CONTROL, 32'd2);
      heartbeat_at = cycle + 2;
      kill_at = heartbeat_at + 100 + 1 + offset;
      host_write_in(heartbeat_at, HEARTBEAT, 32'd0);
      host_write_in(kill_at, CONTROL, 32'd3);
      idle(8);
      expect_raised('{EVT_KILL}, kill_at, "kill");
      expect_raised('{EVT_HEARTBEAT_LAPSE}, heartbeat_at + 101, "lapse");
      expect_codes_out(mark, (offset < 0) ? '{EVT_KILL, EVT_HEARTBEAT_LAPSE} : '{EVT_HEARTBEAT_LAPSE, EVT_KILL},
                       $sformatf("kill at h+%0d", kill_at - heartbeat_at));
      host_write(CONTROL, 32'd0);
      idle(4);
    end
  endtask

  // EVT_PARITY raised in the cycle of a kill, of a lapse and of both, found in the global
  // bucket and then in the pair table
  task automatic test_parity_beside();
    longint at;
    int     mark;
    stop_allowed = 1;
    for (int source = 0; source < 2; source++) begin
      for (int kind = 0; kind < 3; kind++) begin
        tbt_evt_code_e codes[$];
        string         what;
        codes = '{EVT_PARITY};
        if (kind != 0) codes.push_back(EVT_HEARTBEAT_LAPSE);
        if (kind != 1) codes.push_back(EVT_KILL);
        what = $sformatf("parity of the %s with %s", source ? "pair table" : "global bucket",
                         (kind == 0) ? "a kill" : (kind == 1) ? "a lapse" : "a lapse and a kill");
        mark = codes_out.size();
        at = cycle + 40;
        raise_codes(1, kind != 0, kind != 1, at, source);
        idle(8);
        expect_raised(codes, at, what);
        expect_codes_out(mark, codes, what);
      end
    end
    host_write(CONTROL, 32'd0);
    idle(4);
  endtask

  // One action on each lane that owns a pair, failing for want of queue slots
  function automatic tbt_lane_action_t [NUM_LANES-1:0] failing_actions(input logic [EPOCH_W-1:0] epoch);
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    acts = '0;
    for (int lane = 0; lane < TB_LANES; lane++) begin
      acts[lane] = make_action(lane, 0, epoch, make_leg(lane % TB_INSTRUMENTS, ORDER_BUY, 1 + lane, 100), '0);
    end
    return acts;
  endfunction

  // The events dropped in the cycle evt_drop shows them, against those the stimulus was built to drop
  task automatic expect_dropped(input longint at, input int count, input string what);
    if (!drops_expected.exists(at) || drops_expected[at] != count) begin
      fail($sformatf("%s: the model drops %0d in cycle %0d, built to drop %0d", what,
                     drops_expected.exists(at) ? drops_expected[at] : 0, at, count));
    end else begin
      checks++;
    end
  endtask

  task automatic drain_events();
    @(negedge clk);
    evt_ready = 1'b1;
    idle(4 * (NUM_LANES + 1) + 4);
    if (model.event_valid()) fail("events left after the drain");
    @(negedge clk);
    evt_ready = 1'b0;
  endtask

  // With evt_ready low: four messages fill the lane queues, three codes of one cycle and a
  // kill fill the code queue, and then three codes are refused in the cycle that every lane's
  // fail event finds its queue full. With three codes queued, two raised together leave one
  // room. A full queue that pops in the cycle of a push still refuses it.
  task automatic test_event_drops();
    longint at;
    stop_allowed = 1;
    ord_risk_free = '0;
    @(negedge clk);
    evt_ready = 1'b0;

    for (int message_index = 0; message_index < EVENT_QUEUE_DEPTH; message_index++) begin
      message(failing_actions(2'(message_index)));
    end
    raise_codes(1, 1, 1, cycle + 40);
    raise_codes(0, 0, 1, cycle + 40);
    idle(4);
    at = cycle + 40;
    fork
      raise_codes(1, 1, 1, at);
      begin
        while (cycle < at - 1) @(negedge clk);
        lane_risk_action = failing_actions(2'd0);
        @(negedge clk);
        lane_risk_action = '0;
      end
    join
    idle(4);
    expect_dropped(at + 2, TB_LANES + 3, "every queue full");
    drain_events();

    for (int kill = 0; kill < 3; kill++) raise_codes(0, 0, 1, cycle + 30);
    at = cycle + 30;
    raise_codes(1, 0, 1, at);
    idle(4);
    expect_dropped(at + 2, 1, "parity and kill with one entry free");
    at = cycle + 40;
    raise_codes(0, 1, 1, at);
    idle(4);
    expect_dropped(at + 2, 2, "lapse and kill with the queue full");
    drain_events();

    for (int kill = 0; kill < 4; kill++) raise_codes(0, 0, 1, cycle + 30);
    at = cycle + 30;
    fork
      raise_codes(0, 0, 1, at);
      begin
        while (cycle < at + 1) @(negedge clk);
        evt_ready = 1'b1;
      end
    join
    idle(4);
    expect_dropped(at + 2, 1, "kill beside a pop of the full queue");

    @(negedge clk);
    evt_ready = 1'b1;
    host_write(CONTROL, 32'd0);
    ord_risk_free = (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH);
    idle(4);
  endtask

  // With evt_ready low, a lane's fail event arrives while a kill event waits on evt. The
  // event shown must hold until it is taken.
  task automatic test_event_held();
    stop_allowed = 1;
    ord_risk_free = '0;
    @(negedge clk);
    evt_ready = 1'b0;
    raise_codes(0, 0, 1, cycle + 30);
    idle(4);
    message(failing_actions(2'd0));
    idle(8);
    @(negedge clk);
    evt_ready = 1'b1;
    host_write(CONTROL, 32'd0);
    ord_risk_free = (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH);
    idle(4);
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    model = new();
    errors = 0;
    checks = 0;
    passes = 0;
    fails = 0;
    cycle = 0;
    expected = '{default: '0};
    host_req = '0;
    arb_all_verdict = '0;
    arb_all_chan_status = '0;
    lane_risk_action = '0;
    lane_risk_pos_rd = '0;
    book_risk_slot_upd = '0;
    queue_on = 0;
    queue_drain = 0;
    queue_abort_percent = 0;
    finish_requests = 0;
    table_written = 0;
    ord_all_queue = '0;
    ord_risk_done = '0;
    ord_risk_free = (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH);
    foreach (read_pending[lane]) read_pending[lane] = 0;
    evt_ready = 1'b1;
    events_lossy = 0;
    events_exact = 1;
    events_out = 0;
    drops_seen = 0;
    stop_allowed = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    fork
      queue_driver();
    join_none
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "lanes_one_message": test_lanes_one_message();
      "cross_message_position": test_cross_message_position();
      "adjust_race": test_adjust_race();
      "queue_full": test_queue_full();
      "kill": test_kill();
      "heartbeat": test_heartbeat();
      "buckets": test_buckets();
      "random": test_random();
      "reset_mid_traffic": test_reset_mid_traffic();
      "global_back_to_back": test_global_back_to_back();
      "slot_commit_race": test_slot_commit_race();
      "slot_answer_cycle": test_slot_answer_cycle();
      "pair_buckets": test_pair_buckets();
      "no_credit": test_no_credit();
      "two_lines": test_two_lines();
      "squash_stages": test_squash_stages();
      "two_verdicts": test_two_verdicts();
      "early": test_early();
      "parity": test_parity();
      "parity_inject_write": test_parity_inject_write();
      "parity_inject_meet": test_parity_inject_meet();
      "replay": test_replay();
      "stop_bound": test_stop_bound();
      "widest_sums": test_widest_sums();
      "widest_subsets": test_widest_subsets();
      "widest_tokens": test_widest_tokens();
      "kill_at_lapse": test_kill_at_lapse();
      "parity_beside": test_parity_beside();
      "event_drops": test_event_drops();
      "event_held": test_event_held();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    idle(40);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (expected_fail[lane].size() != 0) fail($sformatf("lane %0d fail events missing", lane));
    end
    // Every event raised has left or was counted on evt_drop
    if (events_exact) begin
      if (model.event_valid()) fail("events still queued at the end");
      if (model.raised_total != events_out + drops_seen) begin
        fail($sformatf("%0d events raised, %0d left and %0d counted as dropped", model.raised_total,
                       events_out, drops_seen));
      end
      $display("INFO %0d events raised, %0d left, %0d dropped", model.raised_total, events_out, drops_seen);
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors, %0d checks", test_name, errors, checks);
      $fatal(1, "tb_risk failed");
    end
    $display("PASS %s: %0d checks, %0d passed and %0d failed actions", test_name, checks, passes, fails);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog expired");
  end

endmodule
