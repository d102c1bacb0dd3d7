// Unit testbench of tbt_risk; +test=NAME picks the sequence
module tb_risk;

  import tbt_pkg::*;
  import tb_risk_model_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  // Host window offsets
  localparam logic [15:0] CONTROL = 16'h0000;
  localparam logic [15:0] STATUS = 16'h0004;
  localparam logic [15:0] PARITY_FAULT = 16'h0008;
  localparam logic [15:0] HEARTBEAT = 16'h000C;
  localparam logic [15:0] HEARTBEAT_WINDOW = 16'h0010;
  localparam logic [15:0] GLOBAL_DEPTH = 16'h0020;
  localparam logic [15:0] GLOBAL_PERIOD = 16'h0024;
  localparam logic [15:0] GLOBAL_LEVEL = 16'h0028;
  localparam logic [15:0] PAIR_DEPTH = 16'h0030;
  localparam logic [15:0] PAIR_PERIOD = 16'h0034;
  localparam logic [15:0] ADJUST_QTY = 16'h0040;
  localparam logic [15:0] ADJUST_COMMIT = 16'h0044;
  localparam logic [15:0] POS_READ = 16'h0048;
  localparam logic [15:0] POS_DATA = 16'h004C;
  localparam logic [15:0] SLOT_DATA = 16'h0050;
  localparam logic [15:0] SLOT_STAGE = 16'h0054;
  localparam logic [15:0] SLOT_COMMIT = 16'h0058;
  localparam logic [15:0] PASS_COUNT = 16'h0060;
  localparam logic [15:0] FAIL_COUNT = 16'h0064;
  localparam logic [15:0] PAIR_LEVEL_BASE = 16'h0400;

  logic                                     clk;
  logic                                     rst_n;
  tbt_host_req_t                            host_req;
  tbt_host_rsp_t                            host_rsp;
  tbt_event_t                               evt;
  logic                                     evt_valid;
  logic                                     evt_ready;
  logic                                     evt_drop;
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

  longint cycle;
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
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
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
      .risk_lane_result(risk_lane_result),
      .risk_lane_pos   (risk_lane_pos),
      .risk_ord_push   (risk_ord_push),
      .risk_ord_kill   (risk_ord_kill)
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
            if (!events_lossy) expected_fail[lane].push_back(expected.result[lane].reason);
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
      if (evt_valid && evt_ready && !events_lossy) begin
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
      if (evt_drop && !events_lossy) begin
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
      expected = model.step(cycle, lane_risk_action, arb_all_verdict, int'(ord_risk_free), arb_all_chan_status);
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

  // Buckets filled to their depth and frozen (period 0)
  task automatic fill_buckets(input int global_depth, input int pair_depth);
    host_write(GLOBAL_DEPTH, global_depth);
    host_write(PAIR_DEPTH, pair_depth);
    model.global_depth = global_depth;
    model.pair_depth = pair_depth;
    host_write(GLOBAL_PERIOD, 1);
    host_write(PAIR_PERIOD, 1);
    idle(global_depth + pair_depth + 20);
    host_write(GLOBAL_PERIOD, 0);
    host_write(PAIR_PERIOD, 0);
    idle(2);
    model.global_period = 0;
    model.pair_period = 0;
    model.global_level = global_depth;
    foreach (model.pair_level[p]) model.pair_level[p] = pair_depth;
  endtask

  task automatic map_slots(input int instrument, input tbt_pair_slot_t [NUM_LANES-1:0] slots);
    logic [31:0] bits;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bits[8*lane+:8] = {slots[lane].valid, slots[lane].row, slots[lane].leg};
      model.slots[instrument][lane] = slots[lane];
    end
    host_write(SLOT_STAGE, bits);
    host_write(SLOT_COMMIT, 32'(instrument));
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
    // Opposite side of a newer order adds headroom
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

  // Buckets run dry and refill
  task automatic test_buckets();
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    logic [31:0] data;
    fill_buckets(5, 2);
    for (int i = 0; i < 4; i++) begin
      acts = '0;
      acts[0] = make_action(0, 4, 8'd7, make_leg(80, ORDER_BUY, 1, 100), '0);
      acts[1] = make_action(1, i, 8'd7, make_leg(81, ORDER_BUY, 1, 100), '0);
      acts[2] = make_action(2, i, 8'd7, make_leg(82, ORDER_BUY, 1, 100), '0);
      message(acts);
      idle(2);
    end
    host_read(GLOBAL_LEVEL, data);
    if (data != 0) fail($sformatf("global level %0d", data));
    host_read(PAIR_LEVEL_BASE + 16'(4 * (4 * 4 + 0)), data);
    if (data != 0) fail($sformatf("pair 16 level %0d", data));
    // One tick: the counter is past the period, so the first tick comes at once
    host_write(GLOBAL_PERIOD, 32'd50);
    host_write(PAIR_PERIOD, 32'd50);
    idle(20);
    host_write(GLOBAL_PERIOD, 32'd0);
    host_write(PAIR_PERIOD, 32'd0);
    model.global_level = 1;
    foreach (model.pair_level[p]) if (model.pair_level[p] < 2) model.pair_level[p]++;
    idle(2);
    message(acts);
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
    model = new();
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

  // Global bucket with the takes of the message just ahead still on their way
  task automatic test_global_back_to_back();
    tbt_lane_action_t [NUM_LANES-1:0] first;
    tbt_lane_action_t [NUM_LANES-1:0] second;
    logic [31:0] data;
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
      host_read(GLOBAL_LEVEL, data);
      if (data !== 0) fail($sformatf("global level %0d after a gap of %0d", data, gap));
    end
    idle(4);
  endtask

  // An order done at a growing delay after a slot commit of its instrument, so
  // that one lands in the cycle right behind the commit in the update stage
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
          end while (!(host_req.valid && host_req.addr == SLOT_COMMIT));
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

  // Random traffic from the model's point of view
  task automatic test_random();
    int rounds;
    tbt_lane_action_t [NUM_LANES-1:0] acts;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2000;
    events_lossy = 1;
    for (int round = 0; round < rounds; round++) begin
      if (round % 20 == 0) begin
        @(negedge clk);
        lane_risk_action = '0;
        arb_all_verdict = '0;
        idle(4);
        fill_buckets(40, 3);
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
        end
      end
      @(negedge clk);
      lane_risk_action = acts;
      ord_risk_free = (QUEUE_IDX_W + 1)'($urandom_range(0, ORDER_QUEUE_DEPTH));
      if ($urandom_range(0, 15) == 0) arb_all_chan_status = tbt_chan_status_t'($urandom);
      arb_all_verdict = '0;
      if ($urandom_range(0, 9) == 0) begin
        arb_all_verdict = '{valid: 1'b1, good: 1'($urandom), epoch: 8'($urandom_range(0, 3))};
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
    ord_all_queue = '0;
    ord_risk_done = '0;
    ord_risk_free = (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH);
    foreach (read_pending[lane]) read_pending[lane] = 0;
    evt_ready = 1'b1;
    events_lossy = 0;
    stop_allowed = 0;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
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
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    idle(40);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (expected_fail[lane].size() != 0) fail($sformatf("lane %0d fail events missing", lane));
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
