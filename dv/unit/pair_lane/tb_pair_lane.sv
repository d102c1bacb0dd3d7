// Unit test of tbt_pair_lane: exact math from generated cases, trigger state machines, pre-checks
// and the dependency masks of two open frames
module tb_pair_lane;

  import tbt_pkg::*;

  localparam int unsigned LANE = 1;
  // The full row count makes a row number wrap in ROW_W bits
`ifdef TB_PAIR_LANE_FULL_ROWS
  localparam int unsigned NUM_ROWS = 64;
`else
  localparam int unsigned NUM_ROWS = 8;
`endif
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam logic [15:0] LANE_BLOCK = 16'h4000;
  localparam logic [3:0] REG_CONTROL = 4'd13;
  localparam logic [3:0] REG_COMMAND = 4'd14;
  localparam logic [3:0] REG_STATUS = 4'd15;
  localparam logic [3:0] REG_SWAP = 4'd13;
  localparam string MATH_CASES = "dv/tests/cases/pair_lane_math.txt";
  localparam logic [3:0] REG_PARITY_INJECT = 4'd14;
  localparam int PERR_MIRROR_BIT = 0;
  localparam int PERR_PARAM_BIT = 1;
  localparam int PERR_LIMIT_BIT = 2;
  localparam int unsigned MIRROR_LEG_W = $bits(tbt_pair_lane_pkg::tbt_lane_leg_t);

  // The lane's cycle count starts close to its wrap, so every test runs across it
  localparam logic [31:0] CYCLE_START = 32'hFFFF_F000;

  logic                                     clk;
  logic                                     rst_n;
  tbt_host_req_t                            host_req;
  tbt_host_rsp_t                            host_rsp;
  tbt_event_t                               evt;
  logic                                     evt_valid;
  logic                                     evt_ready;
  logic                                     evt_drop;
  tbt_book_lane_t                           book_lane_msg;
  tbt_limit_upd_t                           book_lane_limit;
  tbt_remap_t                               book_lane_remap;
  tbt_verdict_t                             arb_all_verdict;
  tbt_chan_status_t [     NUM_CHANNELS-1:0] arb_all_chan_status;
  tbt_risk_result_t                         risk_lane_result;
  tbt_pos_pair_t                            risk_lane_pos;
  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue;
  logic                                     ord_lane_halt_valid;
  logic             [           PAIR_W-1:0] ord_lane_halt_pair;
  tbt_lane_action_t                         lane_risk_action;
  tbt_pos_read_t                            lane_risk_pos_rd;
  logic                                     lane_time_parity;

  tbt_pair_lane #(
      .LANE       (LANE),
      .NUM_ROWS   (NUM_ROWS),
      .CYCLE_START(CYCLE_START)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_req           (host_req),
      .host_rsp           (host_rsp),
      .evt                (evt),
      .evt_valid          (evt_valid),
      .evt_ready          (evt_ready),
      .evt_drop           (evt_drop),
      .book_lane_msg      (book_lane_msg),
      .book_lane_limit    (book_lane_limit),
      .book_lane_remap    (book_lane_remap),
      .arb_all_verdict    (arb_all_verdict),
      .arb_all_chan_status(arb_all_chan_status),
      .risk_lane_result   (risk_lane_result),
      .risk_lane_pos      (risk_lane_pos),
      .ord_all_queue      (ord_all_queue),
      .ord_lane_halt_valid(ord_lane_halt_valid),
      .ord_lane_halt_pair (ord_lane_halt_pair),
      .lane_risk_action   (lane_risk_action),
      .lane_risk_pos_rd   (lane_risk_pos_rd),
      .lane_time_parity   (lane_time_parity)
  );

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  // Everything the testbench drives or samples changes on the falling edge
  int unsigned tick;
  int          errors;
  string       test_name;

  // Counted on the rising edge, so that every falling-edge process sees the same value
  initial tick = 0;

  always @(posedge clk) tick <= tick + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(negedge clk);
    $fatal(1, "watchdog: test hung after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void fail(input string what);
    errors++;
    $error("mismatch at cycle %0d: %s", tick, what);
  endfunction

  // Host port. The request is first shown in cycle host_start_tick and answered in
  // host_answer_tick.
  int unsigned host_start_tick;
  int unsigned host_answer_tick;

  task automatic host_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                             output logic [31:0] rdata, output logic error);
    host_req.valid = 1'b1;
    host_req.write = write;
    host_req.addr  = addr;
    host_req.wdata = wdata;

    host_start_tick = tick;
    do @(negedge clk); while (!host_rsp.ready);
    host_answer_tick = tick;
    rdata = host_rsp.rdata;
    error = host_rsp.error;
    @(posedge clk);
    host_req <= '0;
    @(negedge clk);
  endtask

  task automatic host_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] rdata;
    logic        error;
    host_access(1'b1, addr, wdata, rdata, error);
    if (error) fail($sformatf("host write to %h answered with an error", addr));
  endtask

  task automatic host_read(input logic [15:0] addr, output logic [31:0] rdata);
    logic error;
    host_access(1'b0, addr, '0, rdata, error);
    if (error) fail($sformatf("host read of %h answered with an error", addr));
  endtask

  function automatic logic [15:0] pair_reg(input int row, input logic [3:0] index);
    return 16'((row * NUM_LANES + LANE) * 64) + 16'({index, 2'b00});
  endfunction

  typedef struct {
    logic [31:0] beta;
    logic [47:0] mu;
    logic [31:0] recip;
    logic [23:0] entry;
    logic [23:0] exit_level;
    logic [23:0] hysteresis;
    logic [31:0] qty_a;
    logic [31:0] qty_b;
    logic [15:0] aggression;
    logic [31:0] cooldown;
    logic [31:0] timeout;
    logic [1:0]  mode;
    logic [1:0]  select_a;
    logic [1:0]  select_b;
  } params_t;

  // Stage a bank, commit it to the row's inactive bank and request the swap
  task automatic load_params(input int row, input params_t p);
    host_write(LANE_BLOCK + 16'h00, p.beta);
    host_write(LANE_BLOCK + 16'h04, p.mu[31:0]);
    host_write(LANE_BLOCK + 16'h08, 32'(p.mu[47:32]));
    host_write(LANE_BLOCK + 16'h0C, p.recip);
    host_write(LANE_BLOCK + 16'h10, 32'(p.entry));
    host_write(LANE_BLOCK + 16'h14, 32'(p.exit_level));
    host_write(LANE_BLOCK + 16'h18, 32'(p.hysteresis));
    host_write(LANE_BLOCK + 16'h1C, p.qty_a);
    host_write(LANE_BLOCK + 16'h20, p.qty_b);
    host_write(LANE_BLOCK + 16'h24, 32'(p.aggression));
    host_write(LANE_BLOCK + 16'h28, p.cooldown);
    host_write(LANE_BLOCK + 16'h2C, p.timeout);
    host_write(LANE_BLOCK + 16'h30, {22'd0, p.select_b, 2'd0, p.select_a, 2'd0, p.mode});
    host_write(pair_reg(row, REG_CONTROL), 32'h3);
  endtask

  task automatic swap_banks();
    host_write(LANE_BLOCK + {10'd0, REG_SWAP, 2'b00}, 32'h1);
  endtask

  task automatic command(input int row, input tbt_host_cmd_e cmd, input tbt_pair_state_e state);
    host_write(pair_reg(row, REG_COMMAND), {25'd0, state, 1'b0, cmd});
  endtask

  task automatic read_status(input int row, output logic [31:0] status);
    host_read(pair_reg(row, REG_STATUS), status);
  endtask

  task automatic expect_state(input int row, input tbt_pair_state_e state, input string where);
    logic [31:0] status;
    read_status(row, status);
    if (status[2:0] !== state) begin
      fail($sformatf("%s: pair row %0d state %0d, expected %0d", where, row, status[2:0], state));
    end
  endtask

  // Ids whose frames have closed good. The single-frame tests treat every id as open except the
  // one of the last good verdict, and send their closed messages with that id.
  tbt_emask_t closed_ids;

  function automatic logic id_open(input logic [EPOCH_W-1:0] epoch);
    return !closed_ids[epoch];
  endfunction

  // Channel of each row's legs, 0 unless a test moves them
  logic [CHANNEL_W-1:0] leg_channel[NUM_ROWS][2];

  // Messages
  task automatic send(input int row, input tbt_leg_e leg, input logic [31:0] bid,
                      input logic [31:0] ask, input logic [EPOCH_W-1:0] epoch, input logic inhibit);
    book_lane_msg                     = '0;
    book_lane_msg.valid               = 1'b1;
    book_lane_msg.epoch               = epoch;
    book_lane_msg.open                = id_open(epoch);
    book_lane_msg.channel             = leg_channel[row][leg];
    book_lane_msg.stamp               = 16'(tick);
    book_lane_msg.instrument          = INST_W'(row * 2 + int'(leg));
    book_lane_msg.session             = SESSION_W'(leg);
    book_lane_msg.slot.valid          = 1'b1;
    book_lane_msg.slot.row            = ROW_W'(row);
    book_lane_msg.slot.leg            = leg;
    book_lane_msg.inhibit             = inhibit;
    book_lane_msg.top.bid_price       = bid;
    book_lane_msg.top.ask_price       = ask;
    book_lane_msg.committed.bid_price = bid;
    book_lane_msg.committed.ask_price = ask;
    @(negedge clk);
    book_lane_msg = '0;
  endtask

  // Verdicts of one cycle
  task automatic verdicts(input tbt_emask_t good, input tbt_emask_t bad);
    arb_all_verdict = '{good: good, bad: bad};
    closed_ids      = (closed_ids | good) & ~bad;
    @(negedge clk);
    arb_all_verdict = '0;
  endtask

  task automatic verdict(input logic [EPOCH_W-1:0] epoch, input logic good);
    tbt_emask_t mask;
    mask = tbt_emask_t'(1) << epoch;
    verdicts(good ? mask : '0, good ? '0 : mask);
    closed_ids = good ? mask : closed_ids;
  endtask

  task automatic set_limits(input int row, input tbt_leg_e leg, input tbt_limits_t limits);
    book_lane_limit = '{valid: 1'b1, row: ROW_W'(row), leg: leg, limits: limits};
    @(negedge clk);
    book_lane_limit = '0;
  endtask

  // Risk gate stand-in: every action gets its result two cycles later
  logic                         risk_fail_next;
  logic                         random_risk;
  tbt_lane_action_t             action_log     [$];
  int unsigned                  action_tick    [$];
  logic             [ROW_W-1:0] result_row     [2];
  logic             [      1:0] result_due;
  logic                         result_pass    [2];
  tbt_emask_t                   result_dep     [2];

  // The gate clears good ids from the action's mask in every cycle it holds the action
  always @(posedge clk) begin
    result_dep[0] &= ~arb_all_verdict.good;
    result_dep[1] &= ~arb_all_verdict.good;
  end

  always @(negedge clk) begin
    risk_lane_result = '0;
    if (result_due[1]) begin
      risk_lane_result = '{
          valid: 1'b1,
          row: result_row[1],
          dep: result_dep[1],
          pass: result_pass[1],
          reason: '0
      };
    end
    result_due[1]  = result_due[0];
    result_row[1]  = result_row[0];
    result_pass[1] = result_pass[0];
    result_dep[1]  = result_dep[0];
    result_due[0]  = 1'b0;
    if (rst_n && lane_risk_action.valid) begin
      action_log.push_back(lane_risk_action);
      action_tick.push_back(tick);
      result_due[0]  = 1'b1;
      result_dep[0]  = lane_risk_action.dep;
      result_row[0]  = ROW_W'(lane_risk_action.pair >> LANE_W);
      result_pass[0] = !risk_fail_next && !(random_risk && ($urandom_range(0, 3) == 0));
      risk_fail_next = 1'b0;
    end
  end

  // Position mirror stand-in
  tbt_pos_pair_t position_table[NUM_ROWS];
  tbt_pos_read_t position_read;

  always @(negedge clk) begin
    risk_lane_pos = position_read.valid ? position_table[3'(position_read.row)] : '0;
    position_read = rst_n ? lane_risk_pos_rd : '0;
  end

  // Events, and the parity pulses to the statistics
  tbt_event_t  event_log     [$];
  int unsigned event_tick    [$];
  logic        drops_allowed;
  int unsigned parity_pulses;

  always @(negedge clk) begin
    if (rst_n && evt_valid && evt_ready) begin
      event_log.push_back(evt);
      event_tick.push_back(tick);
    end
    if (rst_n && evt_drop && !drops_allowed) fail("event dropped");
    if (rst_n && lane_time_parity) parity_pulses++;
  end

  // Math cases
  typedef struct {
    int unsigned    due;
    logic [R_W-1:0] residual;
    logic [97:0]    z_exact;
    logic [4:0]     flags;
    logic [23:0]    report;
    logic           saturated;
  } expect_t;

  expect_t math_expect  [$];
  int      math_checked;

  always @(negedge clk) begin
    if (math_expect.size() != 0) begin
      expect_t head;
      head = math_expect[0];
      if (tick == head.due + 7) begin
        if (dut.u_math.math_residual_s7 !== head.residual) begin
          fail($sformatf("r %h, expected %h", dut.u_math.math_residual_s7, head.residual));
        end
      end
      if (tick == head.due + 11) begin
        if (dut.u_math.math_z_exact_s11 !== head.z_exact) begin
          fail($sformatf("z %h, expected %h", dut.u_math.math_z_exact_s11, head.z_exact));
        end
      end
      if (tick == head.due + 12) begin
        if (dut.u_math.math_fsm_compare_s12 !== head.flags) begin
          fail($sformatf("compares %b, expected %b", dut.u_math.math_fsm_compare_s12, head.flags));
        end
        if (dut.u_math.math_fsm_z_report_s12 !== head.report
            || dut.u_math.math_fsm_z_saturated_s12 !== head.saturated) begin
          fail($sformatf(
               "report %h/%b, expected %h/%b",
               dut.u_math.math_fsm_z_report_s12,
               dut.u_math.math_fsm_z_saturated_s12,
               head.report,
               head.saturated
               ));
        end
        math_checked++;
        void'(math_expect.pop_front());
      end
    end
  end

  task automatic run_math();
    int             file;
    int             count;
    string          kind;
    string          line;
    int             row;
    int             leg;
    int             delay;
    int             check;
    params_t        p;
    logic    [31:0] bid;
    logic    [31:0] ask;
    expect_t        entry;
    int             lines;

    file = $fopen(MATH_CASES, "r");
    if (file == 0) $fatal(1, "cannot open %s", MATH_CASES);
    p = '{default: '0};
    p.qty_a = 1;
    p.qty_b = 1;
    while (!$feof(
        file
    )) begin
      count = $fgets(line, file);
      if (count <= 1 || line.substr(0, 0) == "#") continue;
      lines++;
      void'($sscanf(line, "%s", kind));
      if (kind == "P") begin
        count = $sscanf(
            line,
            "P %h %h %h %h %h %h %h %h %h",
            row,
            p.beta,
            p.mu,
            p.recip,
            p.entry,
            p.exit_level,
            p.hysteresis,
            p.select_a,
            p.select_b
        );
        if (count != 9) $fatal(1, "bad case line: %s", line);
        p.mode = MODE_OFF;
        load_params(row, p);
      end else if (kind == "S") begin
        swap_banks();
      end else if (kind == "M") begin
        count = $sscanf(line, "M %h %h %h %h %h %h", row, leg, bid, ask, delay, check);
        if (count != 6) $fatal(1, "bad case line: %s", line);
        if (check != 0) begin
          count = $sscanf(
              line,
              "M %h %h %h %h %h %h %h %h %h %h %h",
              row,
              leg,
              bid,
              ask,
              delay,
              check,
              entry.residual,
              entry.z_exact,
              entry.flags,
              entry.report,
              entry.saturated
          );
          if (count != 11) $fatal(1, "bad case line: %s", line);
        end
        repeat (delay) @(negedge clk);
        if (check != 0) begin
          entry.due = tick;
          math_expect.push_back(entry);
        end
        send(row, tbt_leg_e'(leg), bid, ask, '0, 1'b0);
      end else begin
        $fatal(1, "bad case line: %s", line);
      end
    end
    $fclose(file);
    repeat (20) @(negedge clk);
    if (math_expect.size() != 0) fail("math cases left unchecked");
    if (math_checked < 100) fail($sformatf("only %0d math cases checked", math_checked));
    $display("PASS math: %0d lines, %0d results equal to the exact model", lines, math_checked);
  endtask

  // Trigger state machine scenarios
`ifdef TB_PAIR_LANE_FULL_ROWS
  localparam int ROW = 0;
`else
  localparam int ROW = 2;
`endif
  localparam logic [PAIR_W-1:0] PAIR = PAIR_W'(ROW * NUM_LANES + LANE);
  localparam logic [31:0] BASE = 32'd1000;

  function automatic params_t fsm_params(input logic [1:0] mode);
    params_t p;
    p.beta       = 32'h0100_0000;
    p.mu         = '0;
    p.recip      = 32'h0001_0000;
    p.entry      = 24'h02_0000;
    p.exit_level = 24'h00_8000;
    p.hysteresis = 24'h01_0000;
    p.qty_a      = 32'd10;
    p.qty_b      = 32'd20;
    p.aggression = 16'd1;
    p.cooldown   = 32'd40;
    p.timeout    = 32'd200;
    p.mode       = mode;
    p.select_a   = PRICE_SEL_MID;
    p.select_b   = PRICE_SEL_MID;
    return p;
  endfunction

  // Epoch whose verdict was the last one, good, so its messages find it closed
  logic [EPOCH_W-1:0] base_epoch;

  // Leg A at BASE+step gives z = 2*step with leg B at BASE..BASE+2
  task automatic send_z(input int step, input logic [EPOCH_W-1:0] epoch);
    send(ROW, LEG_A, BASE + 32'(step), BASE + 32'(step) + 2, epoch, 1'b0);
  endtask

  task automatic expect_action(input int unsigned sent, input tbt_action_e action,
                               input logic both_legs, input string where);
    int unsigned due;
    due = sent + LAT_LANE;
    while (tick <= due) @(negedge clk);
    if (action_tick.size() == 0 || action_tick[action_tick.size()-1] != due) begin
      fail($sformatf("%s: no action in cycle %0d", where, due));
    end else begin
      tbt_lane_action_t seen;
      seen = action_log[action_log.size()-1];
      if (seen.action != action || seen.pair != PAIR || seen.leg[1].valid != both_legs) begin
        fail($sformatf(
             "%s: action %0d pair %0d legs %b",
             where,
             seen.action,
             seen.pair,
             {
               seen.leg[1].valid, seen.leg[0].valid
             }
             ));
      end
    end
  endtask

  task automatic expect_quiet(input int unsigned from, input string where);
    while (tick < from + LAT_LANE + 3) @(negedge clk);
    for (int k = 0; k < action_tick.size(); k++) begin
      if (action_tick[k] >= from + LAT_LANE)
        fail($sformatf("%s: unexpected action in cycle %0d", where, action_tick[k]));
    end
  endtask

  task automatic arm_and_enter(input int step, input tbt_action_e action, input logic both_legs,
                               input string where);
    int unsigned sent;
    send_z(0, base_epoch);
    sent = tick;
    send_z(step, base_epoch);
    expect_action(sent, action, both_legs, where);
    repeat (3) @(negedge clk);
  endtask

  task automatic check_leg(input tbt_leg_order_t leg, input tbt_order_side_e side,
                           input logic [31:0] price, input logic [31:0] qty,
                           input logic [POS_W:0] headroom, input tbt_risk_reason_t reason,
                           input string where);
    if (leg.side != side || leg.price != price || leg.qty != qty || leg.headroom != headroom
        || leg.precheck_fail != reason) begin
      fail($sformatf(
           "%s: side %0d price %0d qty %0d headroom %0d reasons %b",
           where,
           leg.side,
           leg.price,
           leg.qty,
           $signed(
               leg.headroom[POS_W:0]
           ),
           leg.precheck_fail
           ));
    end
  endtask

  task automatic run_fsm();
    tbt_limits_t             limits;
    logic             [31:0] status;
    int unsigned             sent;
    int unsigned             first;
    tbt_lane_action_t        seen;
    int                      events_before;
    tbt_risk_reason_t        none;

    none = '0;
    limits = '{
        max_qty: 32'd1000,
        max_position: 32'd1000,
        max_notional: 64'd1_000_000_000,
        collar: 33'd100
    };
    set_limits(ROW, LEG_A, limits);
    set_limits(ROW, LEG_B, limits);
    load_params(ROW, fsm_params(MODE_BOTH_LEGS));
    swap_banks();

    // Messages of epoch 0 find their epoch closed good
    verdict('0, 1'b1);
    base_epoch = '0;
    send(ROW, LEG_B, BASE, BASE + 2, '0, 1'b0);

    // Starts disarmed: no entry until |z| drops inside the rearm window
    sent = tick;
    send_z(1, base_epoch);
    expect_quiet(sent, "disarmed entry");
    expect_state(ROW, PAIR_FLAT, "disarmed");

    // Entry short, fill, exit, fill
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "enter short");
    seen = action_log[action_log.size()-1];
    check_leg(seen.leg[0], ORDER_SELL, BASE, 32'd10, 33'd1000, none, "short leg A");
    check_leg(seen.leg[1], ORDER_BUY, BASE + 3, 32'd20, 33'd1000, none, "short leg B");
    if (seen.z_report != 24'h02_0000 || seen.z_saturated) fail("reported z of the entry");
    expect_state(ROW, PAIR_ENTRY_PENDING, "after short entry");
    read_status(ROW, status);
    if (status[5]) fail("action still in flight after its risk pass");
    command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
    expect_state(ROW, PAIR_SHORT, "short filled");

    sent = tick;
    send_z(0, base_epoch);
    expect_action(sent, ACT_EXIT, 1'b1, "exit short");
    seen = action_log[action_log.size()-1];
    check_leg(seen.leg[0], ORDER_BUY, BASE + 3, 32'd10, 33'd1000, none, "exit leg A");
    check_leg(seen.leg[1], ORDER_SELL, BASE - 1, 32'd20, 33'd1000, none, "exit leg B");
    repeat (3) @(negedge clk);
    expect_state(ROW, PAIR_EXIT_PENDING, "after exit");
    command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
    expect_state(ROW, PAIR_FLAT, "exit filled");

    // Cooldown holds a new entry back
    send_z(0, base_epoch);
    sent = tick;
    send_z(-1, base_epoch);
    expect_quiet(sent, "cooldown");
    repeat (45) @(negedge clk);
    sent = tick;
    send_z(-1, base_epoch);
    expect_action(sent, ACT_ENTER_LONG, 1'b1, "enter long after cooldown");
    seen = action_log[action_log.size()-1];
    check_leg(seen.leg[0], ORDER_BUY, BASE + 2, 32'd10, 33'd1000, none, "long leg A");
    check_leg(seen.leg[1], ORDER_SELL, BASE - 1, 32'd20, 33'd1000, none, "long leg B");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    expect_state(ROW, PAIR_FLAT, "entry rejected");

    // Risk failure returns to FLAT disarmed
    risk_fail_next = 1'b1;
    arm_and_enter(-1, ACT_ENTER_LONG, 1'b1, "entry that fails risk");
    expect_state(ROW, PAIR_FLAT, "risk failed");
    sent = tick;
    send_z(-1, base_epoch);
    expect_quiet(sent, "disarmed after risk failure");

    // Pending timeout halts the pair and raises an event
    events_before = event_log.size();
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "entry left pending");
    repeat (220) @(negedge clk);
    expect_state(ROW, PAIR_HALTED, "timed out");
    if (event_log.size() != events_before + 1 || event_log[events_before].code != EVT_PENDING_TIMEOUT
        || event_log[events_before].id != 16'(PAIR)) begin
      fail("pending timeout event");
    end
    send_z(0, base_epoch);
    sent = tick;
    send_z(1, base_epoch);
    expect_quiet(sent, "halted");
    command(ROW, HCMD_CLEAR_HALT, PAIR_FLAT);
    expect_state(ROW, PAIR_FLAT, "halt cleared");

    // Forced states
    command(ROW, HCMD_FORCE_STATE, PAIR_LONG);
    expect_state(ROW, PAIR_LONG, "forced long");
    sent = tick;
    send_z(0, base_epoch);
    expect_action(sent, ACT_EXIT, 1'b1, "exit from forced long");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_FORCE_STATE, PAIR_HALTED);
    expect_state(ROW, PAIR_HALTED, "forced halt");
    command(ROW, HCMD_CLEAR_HALT, PAIR_FLAT);
    expect_state(ROW, PAIR_FLAT, "forced halt cleared");

    // Halt from the order builder
    ord_lane_halt_valid = 1'b1;
    ord_lane_halt_pair  = PAIR;
    @(negedge clk);
    ord_lane_halt_valid = 1'b0;
    expect_state(ROW, PAIR_HALTED, "order halt");
    command(ROW, HCMD_CLEAR_HALT, PAIR_FLAT);

    // Inhibits: the instrument, then a stale channel
    send_z(0, base_epoch);
    sent = tick;
    send(ROW, LEG_A, BASE + 1, BASE + 3, base_epoch, 1'b1);
    expect_quiet(sent, "inhibited instrument");
    send_z(0, base_epoch);
    arb_all_chan_status[0].stale = 1'b1;
    sent = tick;
    send_z(1, base_epoch);
    expect_quiet(sent, "stale channel");
    arb_all_chan_status[0].stale = 1'b0;
    expect_state(ROW, PAIR_FLAT, "after inhibits");

    // Lead leg only
    load_params(ROW, fsm_params(MODE_LEAD_LEG));
    swap_banks();
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b0, "lead leg entry");
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // Shadow moves the state as if filled and sends nothing
    load_params(ROW, fsm_params(MODE_SHADOW));
    swap_banks();
    events_before = event_log.size();
    send_z(0, base_epoch);
    sent = tick;
    send_z(1, base_epoch);
    expect_quiet(sent, "shadow entry");
    expect_state(ROW, PAIR_SHORT, "shadow entry");
    sent = tick;
    send_z(0, base_epoch);
    expect_quiet(sent, "shadow exit");
    expect_state(ROW, PAIR_FLAT, "shadow exit");
    if (event_log.size() != events_before + 2 || event_log[events_before].code != EVT_SHADOW
        || event_log[events_before].data0[23:0] != 24'h02_0000) begin
      fail("shadow events");
    end

    // Off never acts
    load_params(ROW, fsm_params(MODE_OFF));
    swap_banks();
    send_z(0, base_epoch);
    sent = tick;
    send_z(1, base_epoch);
    expect_quiet(sent, "mode off");
    expect_state(ROW, PAIR_FLAT, "mode off");

    // Risk fails the pair while later messages on it are in flight
    load_params(ROW, fsm_params(MODE_BOTH_LEGS));
    swap_banks();
    repeat (45) @(negedge clk);
    send_z(0, base_epoch);
    risk_fail_next = 1'b1;
    first = tick;
    for (int k = 0; k < 5; k++) send_z(1, base_epoch);
    expect_action(first, ACT_ENTER_SHORT, 1'b1, "first of a burst");
    expect_quiet(first + 1, "burst behind a failing action");
    expect_state(ROW, PAIR_FLAT, "burst after risk failure");
    read_status(ROW, status);
    if (status[5] || status[4]) fail("in flight or armed after the failed burst");

    // Confirm fill in an open epoch, then a good and a bad verdict
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "entry before open epoch");
    send_z(0, 2'd1);
    repeat (15) @(negedge clk);
    read_status(ROW, status);
    if (!status[12]) fail("open-epoch message left no speculative flag");
    command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
    expect_state(ROW, PAIR_SHORT, "confirm in open epoch");
    verdict(2'd1, 1'b1);
    base_epoch = 2'd1;
    expect_state(ROW, PAIR_SHORT, "confirm then good verdict");
    command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "entry before bad epoch");
    send_z(0, 2'd2);
    repeat (15) @(negedge clk);
    command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
    verdict(2'd2, 1'b0);
    expect_state(ROW, PAIR_SHORT, "confirm then bad verdict");
    read_status(ROW, status);
    if (status[12]) fail("speculative flag left after the bad verdict");

    // A bad verdict squashes an action of its epoch before the decision
    command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
    verdict(2'd3, 1'b1);
    base_epoch = 2'd3;
    send_z(0, base_epoch);
    sent = tick;
    send_z(1, 2'd0);
    repeat (4) @(negedge clk);
    verdict(2'd0, 1'b0);
    expect_quiet(sent, "squashed entry");
    expect_state(ROW, PAIR_FLAT, "squashed entry");
    $display("PASS fsm: %0d actions, %0d events", action_log.size(), event_log.size());
  endtask

  // Verdicts in each cycle of a message up to its decision
  task automatic run_verdict();
    tbt_limits_t               limits;
    int unsigned               sent;
    logic        [EPOCH_W-1:0] epoch;

    limits = '{
        max_qty: 32'd1000,
        max_position: 32'd1000,
        max_notional: 64'd1_000_000_000,
        collar: 33'd100
    };
    set_limits(ROW, LEG_A, limits);
    set_limits(ROW, LEG_B, limits);
    load_params(ROW, fsm_params(MODE_BOTH_LEGS));
    swap_banks();
    verdict('0, 1'b1);
    base_epoch = '0;
    send(ROW, LEG_B, BASE, BASE + 2, '0, 1'b0);
    epoch = 2'd1;

    // A bad verdict for the message's own epoch squashes it, one for another
    // epoch leaves it alone
    for (int offset = 0; offset < LAT_LANE; offset++) begin
      // Own epoch, open, turns bad
      send_z(0, base_epoch);
      sent = tick;
      send_z(1, epoch);
      while (tick < sent + offset) @(negedge clk);
      verdict(epoch, 1'b0);
      expect_quiet(sent, $sformatf("bad verdict %0d cycles after its message", offset));
      expect_state(ROW, PAIR_FLAT, "squashed entry");

      // Another epoch turns bad while the message's epoch is closed good
      epoch++;
      verdict(epoch, 1'b1);
      base_epoch = epoch;
      epoch++;
      send_z(0, base_epoch);
      sent = tick;
      send_z(1, base_epoch);
      while (tick < sent + offset) @(negedge clk);
      verdict(epoch, 1'b0);
      expect_action(sent, ACT_ENTER_SHORT, 1'b1, $sformatf(
                    "bad verdict of another epoch %0d cycles after the message", offset));
      repeat (3) @(negedge clk);
      command(ROW, HCMD_REJECT, PAIR_FLAT);
      expect_state(ROW, PAIR_FLAT, "entry rejected");

      epoch++;
      verdict(epoch, 1'b1);
      base_epoch = epoch;
      epoch++;
    end

    // A good verdict for the message's own epoch closes it, so its rearm is
    // committed and outlives a later bad verdict. A good verdict for another
    // epoch leaves the rearm speculative, and the bad verdict of its own epoch
    // then takes it back.
    for (int offset = 0; offset < LAT_LANE; offset++) begin
      for (int own = 0; own < 2; own++) begin
        logic  [EPOCH_W-1:0] open_epoch;
        logic  [EPOCH_W-1:0] other_epoch;
        string               where;
        where =
            $sformatf("%s good verdict %0d cycles after a rearm", own ? "own" : "other", offset);
        open_epoch = epoch;
        other_epoch = epoch + 2'd1;
        epoch += 2'd2;

        // Disarmed by a risk failure
        risk_fail_next = 1'b1;
        arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "entry that fails risk");
        expect_state(ROW, PAIR_FLAT, "risk failed");

        sent = tick;
        send_z(0, open_epoch);
        while (tick < sent + offset) @(negedge clk);
        verdict(own ? open_epoch : other_epoch, 1'b1);
        while (tick < sent + LAT_LANE + 2) @(negedge clk);
        if (own) begin
          verdict(other_epoch, 1'b0);
        end else begin
          verdict(open_epoch, 1'b0);
        end
        verdict(epoch, 1'b1);
        base_epoch = epoch;
        epoch++;

        sent = tick;
        send_z(1, base_epoch);
        if (own) begin
          expect_action(sent, ACT_ENTER_SHORT, 1'b1, where);
          repeat (3) @(negedge clk);
          command(ROW, HCMD_REJECT, PAIR_FLAT);
        end else begin
          expect_quiet(sent, where);
        end
        expect_state(ROW, PAIR_FLAT, where);
      end
    end
    $display("PASS verdict: %0d actions", action_log.size());
  endtask

  // Pre-checks against small limits and a position
  task automatic run_precheck();
    tbt_limits_t      limits;
    tbt_lane_action_t seen;
    tbt_risk_reason_t expect_a;
    tbt_risk_reason_t expect_b;

    limits = '{max_qty: 32'd5, max_position: 32'd400, max_notional: 64'd19_000, collar: 33'd3};
    set_limits(ROW, LEG_A, limits);
    limits = '{
        max_qty: 32'd100,
        max_position: 32'd30,
        max_notional: 64'd1_000_000,
        collar: 33'd100
    };
    set_limits(ROW, LEG_B, limits);
    load_params(ROW, fsm_params(MODE_BOTH_LEGS));
    swap_banks();
    verdict('0, 1'b1);
    base_epoch = '0;
    send(ROW, LEG_B, BASE, BASE + 2, '0, 1'b0);
    position_table[ROW] = '{leg_a: 32'sd300, leg_b: -32'sd5};
    ord_all_queue[3] = '{valid: 1'b1, instrument: INST_W'(ROW * 2), qty: 32'sd50, default: '0};
    ord_all_queue[7] = '{
        valid: 1'b1,
        instrument: INST_W'(ROW * 2 + 1),
        qty: 32'sd20,
        default: '0
    };
    ord_all_queue[9] = '{valid: 1'b0, instrument: INST_W'(ROW * 2), qty: 32'sd1000, default: '0};
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "entry against small limits");
    seen = action_log[action_log.size()-1];

    // Leg A sells 10 at 1000: qty over 5, notional 10000 fine, collar |2000-2004| over 3. The
    // queued buy of 50 gives the sell no credit, so the headroom is 400 + 300.
    expect_a = '0;
    expect_a.qty = 1'b1;
    expect_a.collar = 1'b1;
    check_leg(seen.leg[0], ORDER_SELL, BASE, 32'd10, 33'd700, expect_a, "precheck leg A");

    // Leg B buys 20 at 1003: notional fine, position 30 - (-5 + 20) = 15 under 20
    expect_b = '0;
    expect_b.position = 1'b1;
    check_leg(seen.leg[1], ORDER_BUY, BASE + 3, 32'd20, 33'd15, expect_b, "precheck leg B");
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    ord_all_queue = '0;
    $display("PASS precheck");
  endtask

  // Random traffic: messages, verdicts, risk results, host commands, halts and event backpressure.
  // Each action must come from the message 13 cycles earlier, carry its epoch, stamp and replay
  // mark, and never from a message whose epoch was already bad at its decision.
  typedef struct {
    logic             valid;
    logic [ROW_W-1:0] row;
    logic [EPOCH_W-1:0] epoch;
    logic             open;
    logic             leg;
    logic             replay;
    logic [15:0]      stamp;
  } sent_t;

  sent_t       sent_by_tick   [int unsigned];
  int unsigned id_given       [NUM_EPOCHS];
  int unsigned id_verdict     [NUM_EPOCHS];
  int unsigned bad_since      [logic          [EPOCH_W-1:0]];
  int          random_actions;
  logic        random_done;

  always @(negedge clk) begin
    if (rst_n) begin
      sent_t sent;
      sent.valid  = book_lane_msg.valid && book_lane_msg.slot.valid;
      sent.row    = book_lane_msg.slot.row;
      sent.epoch  = book_lane_msg.epoch;
      sent.open   = book_lane_msg.open;
      sent.leg    = book_lane_msg.slot.leg;
      sent.stamp  = book_lane_msg.stamp;
      sent.replay = book_lane_msg.replay;
      if (sent.valid) sent_by_tick[tick] = sent;
      for (int id = 0; id < NUM_EPOCHS; id++) begin
        if (arb_all_verdict.bad[id]) bad_since[EPOCH_W'(id)] = tick;
      end
      if (lane_risk_action.valid && sent_by_tick.exists(tick - LAT_LANE)) begin
        sent = sent_by_tick[tick-LAT_LANE];
        random_actions++;
        if (lane_risk_action.pair != {sent.row, LANE_W'(LANE)} || lane_risk_action.epoch != sent.epoch
            || lane_risk_action.stamp != sent.stamp || lane_risk_action.replay != sent.replay) begin
          fail($sformatf(
               "action for pair %0d does not match the message 13 cycles before",
               lane_risk_action.pair
               ));
        end
        // An id given out again after the message belongs to another frame
        if (sent.open && id_given[sent.epoch] <= tick - LAT_LANE && bad_since.exists(
                sent.epoch
            ) && bad_since[sent.epoch] >= tick - LAT_LANE && bad_since[sent.epoch] < tick) begin
          fail($sformatf("action of epoch %0d after its bad verdict", sent.epoch));
        end
      end else if (lane_risk_action.valid && !random_done
                   && (test_name == "random" || test_name == "live_random")) begin
        fail("action without a message 13 cycles before");
      end
    end
  end

  task automatic run_random();
    tbt_limits_t       limits;
    params_t           p;
    logic        [EPOCH_W-1:0] epoch;
    int unsigned       frame_end;

    drops_allowed = 1'b1;
    random_risk = 1'b1;
    limits = '{
        max_qty: 32'd1000,
        max_position: 32'd1000,
        max_notional: 64'd1_000_000_000,
        collar: 33'd100
    };
    for (int r = 0; r < NUM_ROWS; r++) begin
      set_limits(r, LEG_A, limits);
      set_limits(r, LEG_B, limits);
      p = fsm_params(($urandom_range(0, 3) == 0) ? 2'($urandom_range(0, 3)) : MODE_BOTH_LEGS);
      p.cooldown = 32'($urandom_range(0, 60));
      p.timeout = 32'($urandom_range(100, 400));
      load_params(r, p);
    end
    swap_banks();
    epoch = '0;
    verdict(epoch, 1'b1);
    fork
      begin
        for (int frame = 0; frame < 150; frame++) begin
          epoch++;
          frame_end = tick + $urandom_range(4, 40);
          while (tick < frame_end) begin
            evt_ready = $urandom_range(0, 3) != 0;
            if ($urandom_range(0, 2) != 0) begin
              int row;
              row                          = $urandom_range(0, NUM_ROWS - 1);
              book_lane_msg                = '0;
              book_lane_msg.valid          = 1'b1;
              book_lane_msg.epoch          = epoch;
              book_lane_msg.open           = id_open(epoch);
              book_lane_msg.replay         = $urandom_range(0, 3) == 0;
              book_lane_msg.stamp          = 16'(tick);
              book_lane_msg.slot.valid     = $urandom_range(0, 15) != 0;
              book_lane_msg.slot.row       = ROW_W'(row);
              book_lane_msg.slot.leg       = tbt_leg_e'($urandom_range(0, 1));
              book_lane_msg.instrument     = INST_W'(row * 2 + int'(book_lane_msg.slot.leg));
              book_lane_msg.inhibit        = $urandom_range(0, 31) == 0;
              book_lane_msg.top.bid_price  = BASE + 32'($urandom_range(0, 6)) - 3;
              book_lane_msg.top.ask_price  = book_lane_msg.top.bid_price + 2;
              book_lane_msg.committed      = book_lane_msg.top;
              arb_all_chan_status[0].stale = $urandom_range(0, 63) == 0;
              ord_lane_halt_valid          = $urandom_range(0, 200) == 0;
              ord_lane_halt_pair           = PAIR_W'($urandom_range(0, NUM_ROWS * 4 - 1));
            end else begin
              book_lane_msg       = '0;
              ord_lane_halt_valid = 1'b0;
            end
            @(negedge clk);
          end
          book_lane_msg       = '0;
          ord_lane_halt_valid = 1'b0;
          repeat ($urandom_range(1, 3)) @(negedge clk);
          verdict(epoch, $urandom_range(0, 9) != 0);
        end
        random_done = 1'b1;
      end
      begin
        while (!random_done) begin
          int          row;
          logic [31:0] status;
          row = $urandom_range(0, NUM_ROWS - 1);
          case ($urandom_range(
              0, 5
          ))
            0: command(row, HCMD_CONFIRM_FILL, PAIR_FLAT);
            1: command(row, HCMD_REJECT, PAIR_FLAT);
            2: command(row, HCMD_CLEAR_HALT, PAIR_FLAT);
            3: command(row, HCMD_FORCE_STATE, tbt_pair_state_e'($urandom_range(0, 5)));
            default: read_status(row, status);
          endcase
          repeat ($urandom_range(0, 30)) @(negedge clk);
        end
      end
    join
    evt_ready = 1'b1;
    arb_all_chan_status = '0;
    repeat (30) @(negedge clk);
    if (random_actions < 20) fail($sformatf("only %0d actions in the random run", random_actions));
    drops_allowed = 1'b0;
    random_risk   = 1'b0;
    $display("PASS random: %0d actions, %0d events", random_actions, event_log.size());
  endtask

  // Host window: read-back, errors and parity injected into the RAM models
  task automatic host_expect_error(input bit write, input logic [15:0] addr, input string where);
    logic [31:0] rdata;
    logic        error;
    host_access(write, addr, 32'h1234_5678, rdata, error);
    if (!error) fail($sformatf("%s: access to %h answered without an error", where, addr));
  endtask

  task automatic run_host();
    params_t            p;
    logic        [31:0] value;
    int                 events_before;
    int                 actions_before;
    int                 bank;
    int unsigned        sent;

    p = fsm_params(MODE_BOTH_LEGS);
    p.mu = 48'h8123_4567_89AB;
    load_params(ROW, p);
    host_read(LANE_BLOCK + 16'h08, value);
    if (value != 32'h0000_8123) fail("staging read-back");
    host_read(pair_reg(ROW, REG_STATUS), value);
    if (value[8] != 1'b0 || value[10:9] != 2'b10 || !value[11]) fail("bank status before swap");
    swap_banks();
    host_read(pair_reg(ROW, 4'd2), value);
    if (value != 32'h0000_8123) fail("PAIR_MU_HIGH after swap");
    host_read(pair_reg(ROW, 4'd12), value);
    if (value != 32'h0000_0223) fail("PAIR_CONFIG after swap");
    host_read(pair_reg(ROW, REG_STATUS), value);
    if (value[8] != 1'b1 || value[11]) fail("bank status after swap");

    host_expect_error(1'b0, 16'h4040, "past the common block");
    host_expect_error(1'b0, 16'h403C, "unlisted common register");
    host_expect_error(1'b1, pair_reg(ROW, REG_STATUS), "write to PAIR_STATUS");
    host_expect_error(1'b1, pair_reg(ROW, 4'd0), "write to PAIR_BETA");
    host_expect_error(1'b0, pair_reg(NUM_ROWS, REG_STATUS), "row past NUM_ROWS");
    host_expect_error(1'b0, 16'((ROW * NUM_LANES) * 64 + 60), "pair of another lane");

    // Parameter parity: the read and a command answer with an error, a message does not act
    bank = 2 * ROW + 1;
    dut.u_param_ram.g_flops.mem[bank][7] = !dut.u_param_ram.g_flops.mem[bank][7];
    host_expect_error(1'b0, pair_reg(ROW, 4'd0), "read of a bad bank");
    host_expect_error(1'b1, pair_reg(ROW, REG_COMMAND), "command on a bad bank");
    verdict('0, 1'b1);
    base_epoch = '0;
    set_limits(ROW, LEG_A, '{default: '1});
    set_limits(ROW, LEG_B, '{default: '1});
    send(ROW, LEG_B, BASE, BASE + 2, '0, 1'b0);
    events_before  = event_log.size();
    actions_before = action_log.size();
    send_z(0, base_epoch);
    send_z(1, base_epoch);
    repeat (LAT_LANE + 3) @(negedge clk);
    if (action_log.size() != actions_before) fail("action with a bad parameter bank");
    if (event_log.size() < events_before + 2 || event_log[events_before].code != EVT_PARITY
        || event_log[events_before].aux[2:0] != 3'b010) begin
      fail("parameter parity event");
    end
    host_read(pair_reg(ROW, REG_STATUS), value);
    if (value[23:16] == 8'd0) fail("parity count");

    // A commit repairs the bank, and a corrupt mirror leg drops out until its next message
    p.mu = '0;
    load_params(ROW, p);
    swap_banks();
    send(ROW, LEG_B, BASE, BASE + 2, '0, 1'b0);
    send_z(0, base_epoch);
    repeat (3) @(negedge clk);
    dut.u_mirror_ram.g_flops.mem[ROW][3] = !dut.u_mirror_ram.g_flops.mem[ROW][3];
    dut.u_mirror_ram.g_flops.mem[ROW][MIRROR_LEG_W+3] =
        !dut.u_mirror_ram.g_flops.mem[ROW][MIRROR_LEG_W+3];
    events_before = event_log.size();
    actions_before = action_log.size();
    send_z(1, base_epoch);
    repeat (LAT_LANE + 3) @(negedge clk);
    if (action_log.size() != actions_before) fail("action with a bad mirror leg");
    if (event_log.size() != events_before + 1 || event_log[events_before].aux[2:0] != 3'b001) begin
      fail("mirror parity event");
    end

    // Still armed, so the next message on leg B enters on the repaired leg A price
    sent = tick;
    send(ROW, LEG_B, BASE, BASE + 2, '0, 1'b0);
    expect_action(sent, ACT_ENTER_SHORT, 1'b1, "entry after the mirror repair");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    $display("PASS host");
  endtask

  // Order queue stand-in for the pair under test, on while queue_follow is set. The legs of a
  // passed action are listed from the cycle after the risk result, leg A for queue_hold[0] cycles
  // and leg B for queue_hold[1]. Entries 0, 5 and 9 hold neighbours that must never block.
  localparam int unsigned QUEUE_LEG_ENTRY = 12;

  logic        queue_follow;
  logic        queue_push;
  int unsigned queue_hold    [2];
  int unsigned queue_left    [2];
  int unsigned queue_push_log[$];
  int unsigned command_tick;

  always @(posedge clk) begin
    queue_push <= queue_follow && risk_lane_result.valid && risk_lane_result.pass
        && (risk_lane_result.row == ROW_W'(ROW));
  end

  always @(negedge clk) begin
    if (queue_follow) begin
      for (int leg = 0; leg < 2; leg++) begin
        if (ord_all_queue[QUEUE_LEG_ENTRY+leg].valid) begin
          if (queue_left[leg] == 0) ord_all_queue[QUEUE_LEG_ENTRY+leg] = '0;
          else queue_left[leg]--;
        end
      end
      if (queue_push) begin
        queue_push_log.push_back(tick);
        for (int leg = 0; leg < 2; leg++) begin
          ord_all_queue[QUEUE_LEG_ENTRY+leg] = '{
              valid: 1'b1,
              started: leg == 0,
              instrument: INST_W'(ROW * 2 + leg),
              qty: 32'sd1,
              pair: PAIR,
              default: '0
          };
          queue_left[leg] = queue_hold[leg] - 1;
        end
      end
    end
  end

  // Cycle in which the host's last pair command was answered
  always @(negedge clk) begin
    if (host_rsp.ready && host_req.write && host_req.addr == pair_reg(ROW, REG_COMMAND)) begin
      command_tick = tick;
    end
  end

  function automatic logic queue_holds_pair();
    return ord_all_queue[QUEUE_LEG_ENTRY].valid || ord_all_queue[QUEUE_LEG_ENTRY+1].valid;
  endfunction

  task automatic queue_drop();
    ord_all_queue[QUEUE_LEG_ENTRY]   = '0;
    ord_all_queue[QUEUE_LEG_ENTRY+1] = '0;
  endtask

  // The legs of a passed action show four cycles after it
  task automatic queue_wait_legs(input string where);
    repeat (6) begin
      if (queue_holds_pair()) return;
      @(negedge clk);
    end
    fail({where, ": no legs in the queue after the action"});
  endtask

  task automatic queue_wait_empty();
    while (queue_holds_pair()) @(negedge clk);
  endtask

  task automatic queue_setup();
    tbt_limits_t limits;
    limits = '{
        max_qty: 32'd1000,
        max_position: 32'd1000,
        max_notional: 64'd1_000_000_000,
        collar: 33'd100
    };
    set_limits(ROW, LEG_A, limits);
    set_limits(ROW, LEG_B, limits);
    load_params(ROW, fsm_params(MODE_BOTH_LEGS));
    swap_banks();
    verdict('0, 1'b1);
    base_epoch = '0;
    send(ROW, LEG_B, BASE, BASE + 2, '0, 1'b0);
    ord_all_queue[0] = '{
        valid: 1'b1,
        pair: PAIR_W'(ROW * NUM_LANES + (LANE + 1) % NUM_LANES),
        default: '0
    };
    ord_all_queue[5] = '{valid: 1'b1, pair: PAIR + PAIR_W'(NUM_LANES), default: '0};
    ord_all_queue[9] = '{valid: 1'b0, pair: PAIR, default: '0};
    queue_follow = 1'b1;
  endtask

  // Entry legs wait in the queue while the host confirms the fill, and a message crossing the exit
  // threshold comes every other cycle, leaving the host its free cycles. The exit must come from
  // the first of these messages that decides when the pair is SHORT (from the cycle after the
  // command's answer) and no leg is listed any more.
  task automatic run_queue_confirm();
    int unsigned holds        [3] [2] = '{'{2, 5}, '{6, 3}, '{12, 20}};
    int unsigned sent;
    int unsigned due;
    int unsigned free_from;
    int unsigned expected;
    int unsigned stream       [$];
    int unsigned first_action;
    int          cases;

    cases = 0;
    queue_setup();
    foreach (holds[h]) begin
      for (int lead = 0; lead <= 10; lead++) begin
        string where;
        where = $sformatf(
            "confirm sent %0d cycles after the entry, legs held %0d and %0d",
            10 + lead,
            holds[h][0],
            holds[h][1]
        );
        queue_hold = holds[h];
        command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
        send_z(0, base_epoch);
        sent = tick;
        send_z(1, base_epoch);
        due = sent + LAT_LANE;
        first_action = action_log.size();
        stream = {};
        queue_push_log = {};
        fork
          for (int k = 0; k < 24; k++) begin
            stream.push_back(tick);
            send_z(0, base_epoch);
            @(negedge clk);
          end
          begin
            while (tick < sent + 10 + lead) @(negedge clk);
            command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
          end
        join
        repeat (LAT_LANE + 3) @(negedge clk);

        // Expected from the queue and command timing seen
        if (command_tick < due - 1) fail($sformatf("%s: confirm before the entry", where));
        if (queue_push_log.size() == 0 || queue_push_log[0] != due + 3) begin
          $fatal(1, "%s: the queue stand-in missed the entry's risk pass", where);
        end
        free_from = queue_push_log[0] + ((holds[h][0] > holds[h][1]) ? holds[h][0] : holds[h][1]);
        if (command_tick + 1 > free_from) free_from = command_tick + 1;
        expected = 0;
        foreach (stream[k]) begin
          if (expected == 0 && stream[k] + LAT_LANE - 1 >= free_from)
            expected = stream[k] + LAT_LANE;
        end
        if (expected == 0) $fatal(1, "%s: stream too short", where);

        if (action_log.size() != first_action + 2 || action_tick[first_action] != due
            || action_log[first_action].action != ACT_ENTER_SHORT) begin
          fail($sformatf(
               "%s: %0d actions, expected the entry and one exit",
               where,
               action_log.size() - first_action
               ));
        end else if (action_tick[first_action+1] != expected
                     || action_log[first_action+1].action != ACT_EXIT
                     || !action_log[first_action+1].leg[1].valid) begin
          fail($sformatf(
               "%s: exit in cycle %0d (action %0d), expected cycle %0d",
               where,
               action_tick[first_action+1],
               action_log[first_action+1].action,
               expected
               ));
        end
        queue_wait_empty();
        cases++;
      end
    end
    command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
    queue_follow = 1'b0;
    $display("PASS queue_confirm: %0d cases, %0d actions", cases, action_log.size());
  endtask

  // An entry of the open frame whose legs the kill drops, or which both leave before the FCS, or
  // which a bad verdict removes. After the verdict the pair must trade again.
  task automatic run_queue_kill();
    int unsigned               sent;
    logic        [       31:0] status;
    logic        [EPOCH_W-1:0] open_epoch;

    queue_setup();
    queue_hold = '{1000, 1000};
    for (int ending = 0; ending < 3; ending++) begin
      string where;
      where = ending == 0 ? "kill" : ending == 1 ? "legs sent" : "bad verdict";
      open_epoch = base_epoch + 2'd1;
      command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
      send_z(0, base_epoch);
      sent = tick;
      send_z(1, open_epoch);
      expect_action(sent, ACT_ENTER_SHORT, 1'b1, {where, ": open-epoch entry"});
      queue_wait_legs(where);

      // Legs queued: the host confirms and a crossing exit must wait
      command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
      sent = tick;
      send_z(0, open_epoch);
      expect_quiet(sent, {where, ": exit while both legs are queued"});
      read_status(ROW, status);
      if (status[5]) fail({where, ": in flight after the risk pass"});

      case (ending)
        0: queue_drop();
        1: begin
          ord_all_queue[QUEUE_LEG_ENTRY] = '0;
          repeat (4) @(negedge clk);
          ord_all_queue[QUEUE_LEG_ENTRY+1] = '0;
        end
        default: begin
          verdict(open_epoch, 1'b0);
          queue_drop();
        end
      endcase
      repeat (2) @(negedge clk);

      if (ending < 2) begin
        verdict(open_epoch, 1'b1);
        base_epoch = open_epoch;
        read_status(ROW, status);
        if (status[5] || status[12])
          fail({where, ": in flight or speculative after the good verdict"});
        expect_state(ROW, PAIR_SHORT, {where, ": confirmed entry committed"});
        sent = tick;
        send_z(0, base_epoch);
        expect_action(sent, ACT_EXIT, 1'b1, {where, ": exit once the legs are gone"});
        queue_wait_legs(where);
        queue_drop();
        command(ROW, HCMD_REJECT, PAIR_FLAT);
        expect_state(ROW, PAIR_SHORT, {where, ": exit rejected"});
      end else begin
        base_epoch = open_epoch + 2'd1;
        verdict(base_epoch, 1'b1);
        expect_state(ROW, PAIR_FLAT, {where, ": entry rolled back"});
        sent = tick;
        send_z(1, base_epoch);
        expect_action(sent, ACT_ENTER_SHORT, 1'b1, {where, ": entry after the rollback"});
        queue_wait_legs(where);
        queue_drop();
      end

      // Kill of a committed action's legs leaves the pair free to trade
      command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
      send_z(0, base_epoch);
      sent = tick;
      send_z(1, base_epoch);
      expect_action(sent, ACT_ENTER_SHORT, 1'b1, {where, ": next entry"});
      queue_wait_legs(where);
      queue_drop();
      command(ROW, HCMD_REJECT, PAIR_FLAT);
    end
    queue_follow = 1'b0;
    $display("PASS queue_kill: %0d actions", action_log.size());
  endtask

  // Common set-up of the newer tests: wide limits on both legs, one bank, epoch 0 closed good
  localparam int ROW2 = 3;

  function automatic tbt_limits_t wide_limits();
    return
    '{
        max_qty: 32'd1000,
        max_position: 32'd1000,
        max_notional: 64'd1_000_000_000,
        collar: 33'd100
    }
    ;
  endfunction

  task automatic pair_setup(input int row, input params_t p);
    set_limits(row, LEG_A, wide_limits());
    set_limits(row, LEG_B, wide_limits());
    load_params(row, p);
    swap_banks();
  endtask

  task automatic closed_epoch_setup();
    verdict('0, 1'b1);
    base_epoch = '0;
    send(ROW, LEG_B, BASE, BASE + 2, '0, 1'b0);
  endtask

  // The lane's cycle count minus the testbench's, sampled once
  function automatic logic [31:0] count_offset();
    return dut.u_fsm.now - 32'(tick);
  endfunction

  function automatic logic [15:0] event_stamp(input tbt_event_t e);
    return e.data1[15:0];
  endfunction

  // Cooldown and pending timeout. A cooldown of C started by the decision of cycle D (or by a
  // command answered in cycle D) holds back every entry decided before cycle D + C. A pending
  // timeout of T set in cycle D fires in the first cycle at or after D + T in which the scan
  // visits the row, so 0 to NUM_ROWS - 1 cycles late, and a timeout of 0 never fires.
  task automatic run_deadline();
    params_t            p;
    int unsigned        start;
    int unsigned        sent;
    int unsigned        answer;
    int unsigned        first_entry;
    int                 events_before;
    int                 actions_before;
    logic        [31:0] status;
    logic        [31:0] offset;
    int unsigned        cooldowns      [] = '{0, 1, 2, 3, 17};
    int unsigned        confirms       [] = '{13, 14, 15, 40};
    int                 phase;
    logic               stream_on;

    p = fsm_params(MODE_SHADOW);
    pair_setup(ROW, p);
    closed_epoch_setup();
    offset = count_offset();

    // Shadow exit starts the cooldown, then a rearm and an entry crossing every cycle. The
    // last sweep is placed so that the deadline lies across the counter's wrap.
    for (int round = 0; round <= cooldowns.size(); round++) begin
      int unsigned cooldown;
      cooldown   = (round < cooldowns.size()) ? cooldowns[round] : 17;
      p.cooldown = 32'(cooldown);
      load_params(ROW, p);
      swap_banks();
      command(ROW, HCMD_FORCE_STATE, PAIR_SHORT);
      if (round == cooldowns.size()) begin
        while (dut.u_fsm.now < 32'hFFFF_FFE8) @(negedge clk);
      end
      events_before = event_log.size();
      start = tick;
      send_z(0, base_epoch);
      send_z(0, base_epoch);
      for (int k = 2; k <= int'(cooldown) + 3; k++) send_z(1, base_epoch);
      repeat (LAT_LANE + 5) @(negedge clk);
      first_entry = start + ((cooldown > 2) ? cooldown : 2);
      if (event_log.size() != events_before + 2) begin
        fail($sformatf(
             "cooldown %0d: %0d shadow events, expected 2",
             cooldown,
             event_log.size() - events_before
             ));
      end else begin
        if (event_stamp(
                event_log[events_before]
            ) != 16'(start) || event_log[events_before].aux[1:0] != ACT_EXIT) begin
          fail($sformatf("cooldown %0d: exit event", cooldown));
        end
        if (event_stamp(
                event_log[events_before+1]
            ) != 16'(first_entry) || event_log[events_before+1].aux[1:0] != ACT_ENTER_SHORT) begin
          fail($sformatf(
               "cooldown %0d: entry from the message of cycle %0d, expected %0d",
               cooldown,
               event_stamp(
                   event_log[events_before+1]
               ),
               16'(first_entry)
               ));
        end
      end
      if (round == cooldowns.size()) begin
        logic [31:0] decided;
        decided = 32'(start + 12) + offset;
        if (decided + 32'(cooldown) > decided) $fatal(1, "the last cooldown missed the wrap");
      end
    end
    expect_state(ROW, PAIR_SHORT, "after the cooldown sweep");

    // A cooldown started by CONFIRM_FILL of an exit, answered in cycle A: the first entry that
    // may act is decided in cycle A + C or later, and the rearm needs a decision after A
    p = fsm_params(MODE_BOTH_LEGS);
    foreach (confirms[c]) begin
      p.cooldown = 32'(confirms[c]);
      load_params(ROW, p);
      swap_banks();
      command(ROW, HCMD_FORCE_STATE, PAIR_EXIT_PENDING);
      command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
      answer = command_tick;
      actions_before = action_log.size();
      sent = tick;
      send_z(0, base_epoch);
      for (int k = 0; k < 40; k++) send_z(1, base_epoch);
      repeat (LAT_LANE + 3) @(negedge clk);
      first_entry = ((answer + confirms[c] - 12) > sent + 1) ? answer + confirms[c] - 12 : sent + 1;
      if (action_log.size() != actions_before + 1
          || action_tick[actions_before] != first_entry + LAT_LANE) begin
        fail($sformatf(
             "confirm cooldown %0d: entry in cycle %0d, expected %0d",
             confirms[c],
             (action_log.size() > actions_before) ? action_tick[actions_before] : 0,
             first_entry + LAT_LANE
             ));
      end
      command(ROW, HCMD_REJECT, PAIR_FLAT);
    end

    // Pending timeouts over NUM_ROWS consecutive lengths, with parity events raised every other
    // cycle by a second pair whose bank is bad, so that the decision raises events meanwhile
    pair_setup(ROW2, fsm_params(MODE_BOTH_LEGS));
    host_write(LANE_BLOCK + {10'd0, REG_PARITY_INJECT, 2'b00}, 32'h2);
    load_params(ROW2, fsm_params(MODE_BOTH_LEGS));
    swap_banks();
    phase = -1;
    for (int length = 30; length < 30 + int'(NUM_ROWS); length++) begin
      int unsigned fired;
      int unsigned deadline;
      int          found;
      p.timeout = 32'(length);
      load_params(ROW, p);
      swap_banks();
      command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
      events_before = event_log.size();
      send_z(0, base_epoch);
      sent = tick;
      send_z(1, base_epoch);
      stream_on = 1'b1;
      fork
        while (stream_on) begin
          send(ROW2, LEG_A, BASE, BASE + 2, base_epoch, 1'b0);
          @(negedge clk);
        end
        begin
          repeat (LAT_LANE + length + NUM_ROWS + 10) @(negedge clk);
          stream_on = 1'b0;
        end
      join
      repeat (LAT_LANE + 5) @(negedge clk);
      found = -1;
      for (int e = events_before; e < event_log.size(); e++) begin
        if (event_log[e].code == EVT_PENDING_TIMEOUT) begin
          if (found >= 0) fail($sformatf("timeout %0d: two timeout events", length));
          found = e;
        end else if (event_log[e].code != EVT_PARITY || event_log[e].id != 16'(ROW2 * 4 + LANE)) begin
          fail($sformatf("timeout %0d: unexpected event %0h", length, event_log[e].code));
        end
      end
      if (found < 0) begin
        fail($sformatf("timeout %0d: no timeout event", length));
      end else begin
        deadline = 32'(event_log[found].data0) - offset;
        fired    = 32'(event_log[found].data1) - offset;
        if (deadline != sent + 12 + length) begin
          fail($sformatf(
               "timeout %0d: deadline cycle %0d, expected %0d", length, deadline, sent + 12 + length
               ));
        end
        if (fired < deadline || fired - deadline >= NUM_ROWS) begin
          fail($sformatf(
               "timeout %0d: fired %0d cycles after its deadline", length, fired - deadline));
        end
        if (phase < 0) phase = int'(event_log[found].data1 % NUM_ROWS);
        else if (int'(event_log[found].data1 % NUM_ROWS) != phase) begin
          fail($sformatf("timeout %0d: the scan visited the row out of its turn", length));
        end
        if (event_log[found].aux[2:0] != PAIR_ENTRY_PENDING || event_log[found].id != 16'(PAIR))
          fail($sformatf("timeout %0d: event fields", length));
      end
      expect_state(ROW, PAIR_HALTED, "after the timeout");
      command(ROW, HCMD_CLEAR_HALT, PAIR_FLAT);
    end

    // A timeout of 0 leaves both pending states waiting for the host
    p.timeout = '0;
    load_params(ROW, p);
    swap_banks();
    events_before = event_log.size();
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "entry with no timeout");
    repeat (4 * NUM_ROWS + 300) @(negedge clk);
    read_status(ROW, status);
    if (status[2:0] != PAIR_ENTRY_PENDING || status[7]) fail("entry pending with a timeout of 0");
    command(ROW, HCMD_FORCE_STATE, PAIR_EXIT_PENDING);
    repeat (4 * NUM_ROWS + 300) @(negedge clk);
    read_status(ROW, status);
    if (status[2:0] != PAIR_EXIT_PENDING || status[7]) fail("exit pending with a timeout of 0");
    if (event_log.size() != events_before) fail("event with a timeout of 0");
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    $display("PASS deadline: %0d actions, %0d events", action_log.size(), event_log.size());
  endtask

  // Queued orders never give credit (the review case and both sides of both legs). The expected
  // headroom is worked out here from the position, the limit and the queue.
  function automatic logic signed [POS_W:0] model_headroom(
      input logic signed [POS_W-1:0] position, input logic [POS_W-1:0] limit,
      input logic [INST_W-1:0] instrument, input tbt_order_side_e side);
    longint total;
    total = longint'(position);
    foreach (ord_all_queue[e]) begin
      if (ord_all_queue[e].valid && ord_all_queue[e].instrument == instrument) begin
        if (side == ORDER_BUY && ord_all_queue[e].qty > 0) total += longint'(ord_all_queue[e].qty);
        if (side == ORDER_SELL && ord_all_queue[e].qty < 0) total += longint'(ord_all_queue[e].qty);
      end
    end
    return (side == ORDER_BUY) ? (POS_W + 1)'(longint'(limit) - total)
                               : (POS_W + 1)'(longint'(limit) + total);
  endfunction

  task automatic check_position(input tbt_leg_order_t leg, input logic signed [POS_W-1:0] position,
                                input logic [POS_W-1:0] limit, input string where);
    logic signed [POS_W:0] headroom;
    headroom = model_headroom(position, limit, leg.instrument, leg.side);
    if (leg.headroom != headroom || leg.precheck_fail.position != (headroom < $signed(
            {1'b0, leg.qty}
        ))) begin
      fail($sformatf(
           "%s: headroom %0d position bit %b, expected %0d",
           where,
           $signed(
               leg.headroom
           ),
           leg.precheck_fail.position,
           headroom
           ));
    end
  endtask

  task automatic run_queue_credit();
    params_t          p;
    tbt_limits_t      limits;
    tbt_lane_action_t seen;

    limits = wide_limits();
    limits.max_position = 32'd100;
    set_limits(ROW, LEG_A, limits);
    set_limits(ROW, LEG_B, limits);
    p = fsm_params(MODE_BOTH_LEGS);
    p.qty_a = 32'd50;
    p.qty_b = 32'd20;
    load_params(ROW, p);
    swap_banks();
    closed_epoch_setup();
    position_table[ROW] = '{leg_a: 32'sd100, leg_b: 32'sd10};
    ord_all_queue[2] = '{valid: 1'b1, instrument: INST_W'(ROW * 2), qty: -32'sd50, default: '0};
    ord_all_queue[4] = '{
        valid: 1'b1,
        instrument: INST_W'(ROW * 2 + 1),
        qty: 32'sd30,
        default: '0
    };
    ord_all_queue[6] = '{
        valid: 1'b1,
        instrument: INST_W'(ROW * 2 + 1),
        qty: 32'sd5,
        default: '0
    };
    ord_all_queue[8] = '{
        valid: 1'b1,
        instrument: INST_W'(ROW * 2 + 1),
        qty: -32'sd7,
        default: '0
    };
    ord_all_queue[10] = '{
        valid: 1'b0,
        instrument: INST_W'(ROW * 2),
        qty: 32'sd1000,
        default: '0
    };
    ord_all_queue[11] = '{valid: 1'b1, instrument: INST_W'(99), qty: -32'sd1000, default: '0};

    // Enter long: leg A buys 50 with 100 held and a sell of 50 queued, so it has no headroom
    arm_and_enter(-1, ACT_ENTER_LONG, 1'b1, "long entry against a queued sell");
    seen = action_log[action_log.size()-1];
    if (!seen.leg[0].precheck_fail.position || seen.leg[0].headroom != '0)
      fail("review case: the buy of 50 must fail with no headroom");
    check_position(seen.leg[0], 32'sd100, 32'd100, "long leg A");
    check_position(seen.leg[1], 32'sd10, 32'd100, "long leg B");
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // Enter short: leg A sells with 150 of room, leg B buys with 55
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "short entry");
    seen = action_log[action_log.size()-1];
    check_position(seen.leg[0], 32'sd100, 32'd100, "short leg A");
    check_position(seen.leg[1], 32'sd10, 32'd100, "short leg B");
    if (seen.leg[0].headroom != 33'sd150 || seen.leg[1].headroom != 33'sd55)
      fail("short entry headrooms");
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    ord_all_queue = '0;
    position_table[ROW] = '0;
    $display("PASS queue_credit");
  endtask

  // Leg remaps and refresh records
  localparam logic [INST_W-1:0] NEW_INSTRUMENT = INST_W'(50);

  task automatic remap(input int row, input tbt_leg_e leg);
    book_lane_remap = '{valid: 1'b1, row: ROW_W'(row), leg: leg};
    @(negedge clk);
    book_lane_remap = '0;
  endtask

  // A refresh of leg B of ROW with the given view and committed tops
  task automatic refresh_leg_b(input logic [INST_W-1:0] instrument, input logic [31:0] bid,
                               input logic [31:0] ask, input logic [31:0] committed_bid,
                               input logic [31:0] committed_ask, input logic [EPOCH_W-1:0] epoch,
                               input logic speculative);
    book_lane_msg                     = '0;
    book_lane_msg.valid               = 1'b1;
    book_lane_msg.refresh             = 1'b1;
    book_lane_msg.speculative         = speculative;
    book_lane_msg.epoch               = epoch;
    book_lane_msg.open                = speculative && id_open(epoch);
    book_lane_msg.stamp               = 16'(tick);
    book_lane_msg.instrument          = instrument;
    book_lane_msg.session             = SESSION_W'(3);
    book_lane_msg.slot.valid          = 1'b1;
    book_lane_msg.slot.row            = ROW_W'(ROW);
    book_lane_msg.slot.leg            = LEG_B;
    book_lane_msg.top.bid_price       = bid;
    book_lane_msg.top.ask_price       = ask;
    book_lane_msg.committed.bid_price = committed_bid;
    book_lane_msg.committed.ask_price = committed_ask;
    @(negedge clk);
    book_lane_msg = '0;
  endtask

  // With leg B's mid at 2 * BASE + 2 + 2 * offset, leg A at BASE + offset + step gives z = 2 * step
  task automatic send_z_from(input int offset, input int step, input logic [EPOCH_W-1:0] epoch);
    send(ROW, LEG_A, BASE + 32'(offset + step), BASE + 32'(offset + step) + 2, epoch, 1'b0);
  endtask

  task automatic expect_leg_b(input int unsigned sent, input tbt_action_e action,
                              input logic [INST_W-1:0] instrument, input logic [31:0] price,
                              input string where);
    expect_action(sent, action, 1'b1, where);
    if (action_log[action_log.size()-1].leg[1].instrument != instrument
        || action_log[action_log.size()-1].leg[1].session != SESSION_W'(3)
        || action_log[action_log.size()-1].leg[1].price != price) begin
      fail($sformatf(
           "%s: leg B instrument %0d price %0d, expected %0d at %0d",
           where,
           action_log[action_log.size()-1].leg[1].instrument,
           action_log[action_log.size()-1].leg[1].price,
           instrument,
           price
           ));
    end
  endtask

  task automatic run_remap();
    int unsigned sent;
    int unsigned refresh_tick;
    int          events_before;
    int          actions_before;

    pair_setup(ROW, fsm_params(MODE_BOTH_LEGS));
    closed_epoch_setup();
    events_before = event_log.size();

    // Marked from the cycle after the remap: a message in the rearm window arms nothing, and the
    // refresh itself (z at the entry level) decides nothing
    remap(ROW, LEG_B);
    send_z(0, base_epoch);
    set_limits(ROW, LEG_B, wide_limits());
    refresh_leg_b(NEW_INSTRUMENT, BASE + 10, BASE + 12, BASE + 10, BASE + 12, base_epoch, 1'b0);
    sent = tick;
    send_z_from(10, 1, base_epoch);
    expect_quiet(sent - 1, "no rearm while marked");

    // Armed on the new prices by a decision before the next remap, then that remap: a crossing
    // just ahead of its refresh stays quiet, and the first crossing behind it enters on the new
    // leg B
    send_z_from(10, 0, base_epoch);
    repeat (LAT_LANE) @(negedge clk);
    remap(ROW, LEG_B);
    repeat (3) @(negedge clk);
    sent = tick;
    send_z_from(10, 1, base_epoch);
    refresh_leg_b(NEW_INSTRUMENT + 1, BASE + 20, BASE + 22, BASE + 20, BASE + 22, base_epoch, 1'b0);
    expect_quiet(sent, "crossing ahead of the refresh");
    sent = tick;
    send_z_from(20, 1, base_epoch);
    expect_leg_b(sent, ACT_ENTER_SHORT, NEW_INSTRUMENT + 1, BASE + 23, "entry behind the refresh");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // A refresh that a second remap of its leg overtakes clears nothing. The message right
    // behind it sees its prices but may not act, and the refresh after the second remap clears.
    send_z_from(20, 0, base_epoch);
    repeat (LAT_LANE) @(negedge clk);
    remap(ROW, LEG_B);
    refresh_leg_b(NEW_INSTRUMENT + 2, BASE + 30, BASE + 32, BASE + 30, BASE + 32, base_epoch, 1'b0);
    repeat (4) @(negedge clk);
    remap(ROW, LEG_B);
    repeat (12) @(negedge clk);
    sent = tick;
    send_z_from(30, 1, base_epoch);
    expect_quiet(sent, "crossing after an overtaken refresh");
    refresh_leg_b(NEW_INSTRUMENT + 3, BASE + 30, BASE + 32, BASE + 30, BASE + 32, base_epoch, 1'b0);
    sent = tick;
    send_z_from(30, 1, base_epoch);
    expect_leg_b(sent, ACT_ENTER_SHORT, NEW_INSTRUMENT + 3, BASE + 33,
                 "entry after the last refresh");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // A speculative refresh whose epoch turns bad leaves the committed top behind
    send_z_from(30, 0, base_epoch);
    remap(ROW, LEG_B);
    refresh_leg_b(NEW_INSTRUMENT + 4, BASE + 60, BASE + 62, BASE + 40, BASE + 42, 2'd3, 1'b1);
    repeat (2) @(negedge clk);
    verdict(2'd3, 1'b0);
    repeat (LAT_LANE) @(negedge clk);
    send_z_from(40, 0, base_epoch);
    sent = tick;
    send_z_from(40, 1, base_epoch);
    expect_leg_b(sent, ACT_ENTER_SHORT, NEW_INSTRUMENT + 4, BASE + 43,
                 "committed top after a bad verdict");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // A speculative refresh whose epoch closes good leaves the view, and one that stays open
    // is read by later messages of its epoch
    remap(ROW, LEG_B);
    refresh_leg_b(NEW_INSTRUMENT + 5, BASE + 60, BASE + 62, BASE + 40, BASE + 42, 2'd1, 1'b1);
    send_z_from(60, 0, 2'd1);
    sent = tick;
    send_z_from(60, 1, 2'd1);
    expect_leg_b(sent, ACT_ENTER_SHORT, NEW_INSTRUMENT + 5, BASE + 63, "open epoch of the refresh");
    verdict(2'd1, 1'b1);
    base_epoch = 2'd1;
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    send_z_from(60, 0, base_epoch);
    sent = tick;
    send_z_from(60, 1, base_epoch);
    expect_leg_b(sent, ACT_ENTER_SHORT, NEW_INSTRUMENT + 5, BASE + 63,
                 "view after the good verdict");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // An action decided before the remap goes on and takes its risk result
    send_z_from(60, 0, base_epoch);
    sent = tick;
    send_z_from(60, 1, base_epoch);
    while (tick < sent + LAT_LANE) @(negedge clk);
    remap(ROW, LEG_B);
    expect_leg_b(sent, ACT_ENTER_SHORT, NEW_INSTRUMENT + 5, BASE + 63, "action ahead of the remap");
    repeat (3) @(negedge clk);
    expect_state(ROW, PAIR_ENTRY_PENDING, "action ahead of the remap");
    refresh_leg_b(NEW_INSTRUMENT + 6, BASE + 60, BASE + 62, BASE + 60, BASE + 62, base_epoch, 1'b0);
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    if (event_log.size() != events_before) fail("event raised in the remap test");
    $display("PASS remap: %0d actions", action_log.size());
  endtask

  // Parity injection into each RAM: only the pair concerned stops, with one event and one
  // statistics pulse per message, until its entry is written again
  task automatic inject(input int ram);
    logic [31:0] value;
    host_write(LANE_BLOCK + {10'd0, REG_PARITY_INJECT, 2'b00}, 32'(1 << ram));
    host_read(LANE_BLOCK + {10'd0, REG_PARITY_INJECT, 2'b00}, value);
    if (value != 32'(1 << ram)) fail("PARITY_INJECT read-back");
  endtask

  task automatic expect_injection_used();
    logic [31:0] value;
    host_read(LANE_BLOCK + {10'd0, REG_PARITY_INJECT, 2'b00}, value);
    if (value != '0) fail("PARITY_INJECT not cleared by the write");
  endtask

  task automatic check_parity_events(input int first, input int count, input logic [2:0] aux,
                                     input string where);
    if (event_log.size() != first + count) begin
      fail($sformatf("%s: %0d events, expected %0d", where, event_log.size() - first, count));
      return;
    end
    for (int e = first; e < first + count; e++) begin
      if (event_log[e].code != EVT_PARITY || event_log[e].aux[2:0] != aux
          || event_log[e].id != 16'(PAIR)) begin
        fail($sformatf("%s: event %0h aux %b", where, event_log[e].code, event_log[e].aux[2:0]));
      end
    end
  endtask

  // The second pair still trades
  task automatic other_pair_trades(input string where);
    int unsigned s2;
    send(ROW2, LEG_A, BASE, BASE + 2, base_epoch, 1'b0);
    s2 = tick;
    send(ROW2, LEG_A, BASE + 1, BASE + 3, base_epoch, 1'b0);
    while (tick <= s2 + LAT_LANE) @(negedge clk);
    if (action_tick.size() == 0 || action_tick[action_tick.size()-1] != s2 + LAT_LANE
        || action_log[action_log.size()-1].pair != PAIR_W'(ROW2 * NUM_LANES + LANE)) begin
      fail({where, ": the other pair did not trade"});
    end
    repeat (3) @(negedge clk);
    command(ROW2, HCMD_REJECT, PAIR_FLAT);
  endtask

  task automatic run_inject();
    int                 events_before;
    int                 pulses_before;
    int unsigned        sent;
    logic        [31:0] status;
    logic        [31:0] status_after;

    pair_setup(ROW, fsm_params(MODE_BOTH_LEGS));
    pair_setup(ROW2, fsm_params(MODE_BOTH_LEGS));
    closed_epoch_setup();
    send(ROW2, LEG_B, BASE, BASE + 2, base_epoch, 1'b0);

    // Limits of leg A
    inject(PERR_LIMIT_BIT);
    set_limits(ROW, LEG_A, wide_limits());
    expect_injection_used();
    read_status(ROW, status);
    events_before = event_log.size();
    pulses_before = parity_pulses;
    send_z(0, base_epoch);
    sent = tick;
    send_z(1, base_epoch);
    expect_quiet(sent, "limit entry with bad parity");
    check_parity_events(events_before, 2, 3'b100, "limit parity");
    if (parity_pulses != pulses_before + 2) fail("limit parity pulses");
    read_status(ROW, status_after);
    if (status_after[23:16] != status[23:16] + 8'd2) fail("limit parity count");
    other_pair_trades("limit parity");
    set_limits(ROW, LEG_A, wide_limits());
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "limit entry rewritten");
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // Parameter bank
    inject(PERR_PARAM_BIT);
    load_params(ROW, fsm_params(MODE_BOTH_LEGS));
    expect_injection_used();
    swap_banks();
    host_expect_error(1'b0, pair_reg(ROW, 4'd0), "read of an injected bank");
    events_before = event_log.size();
    pulses_before = parity_pulses;
    send_z(0, base_epoch);
    sent = tick;
    send_z(1, base_epoch);
    expect_quiet(sent, "parameter bank with bad parity");
    check_parity_events(events_before, 2, 3'b010, "parameter parity");
    if (parity_pulses != pulses_before + 2) fail("parameter parity pulses");
    other_pair_trades("parameter parity");
    load_params(ROW, fsm_params(MODE_BOTH_LEGS));
    swap_banks();
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "parameter bank rewritten");
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // Mirror: the next message writes its leg with bad parity, the other leg's next message
    // finds it, and leg A's own next message writes it good again
    inject(PERR_MIRROR_BIT);
    send_z(0, base_epoch);
    @(negedge clk);
    expect_injection_used();
    events_before = event_log.size();
    pulses_before = parity_pulses;
    sent = tick;
    send(ROW, LEG_B, BASE, BASE + 2, base_epoch, 1'b0);
    expect_quiet(sent, "mirror leg with bad parity");
    check_parity_events(events_before, 1, 3'b001, "mirror parity");
    if (parity_pulses != pulses_before + 1) fail("mirror parity pulses");
    other_pair_trades("mirror parity");
    sent = tick;
    send_z(1, base_epoch);
    expect_action(sent, ACT_ENTER_SHORT, 1'b1, "mirror leg rewritten");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    $display("PASS inject: %0d parity pulses", parity_pulses);
  endtask

  // Collar centres: the message's own leg takes the committed top it carries, the other leg its
  // committed slot, and a leg with no committed top fails. Aggression is 0 and every spread is
  // 2 ticks, so an order at the touch is 2 half ticks from a centre at the same top.
  task automatic run_collar();
    params_t          p;
    tbt_limits_t      limits;
    tbt_lane_action_t seen;
    int unsigned      sent;

    limits = wide_limits();
    limits.collar = 33'd3;
    set_limits(ROW, LEG_A, limits);
    set_limits(ROW, LEG_B, limits);
    p = fsm_params(MODE_BOTH_LEGS);
    p.aggression = '0;
    load_params(ROW, p);
    swap_banks();
    verdict('0, 1'b1);
    base_epoch = '0;

    // Leg B's first message comes in an open epoch with no committed top, then closes good
    send(ROW, LEG_B, BASE, BASE + 2, 2'd1, 1'b0);
    book_lane_msg = '0;
    verdict(2'd1, 1'b1);
    base_epoch = 2'd1;

    // Leg A's message carries a committed top: both legs pass
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "collar with committed tops");
    seen = action_log[action_log.size()-1];
    if (seen.leg[0].precheck_fail.collar || seen.leg[1].precheck_fail.collar)
      fail("collar failed against the committed tops");
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // Leg A's message carries none: leg A fails, leg B still passes
    send_z(0, base_epoch);
    book_lane_msg               = '0;
    sent                        = tick;
    book_lane_msg               = '0;
    book_lane_msg.valid         = 1'b1;
    book_lane_msg.epoch         = base_epoch;
    book_lane_msg.instrument    = INST_W'(ROW * 2);
    book_lane_msg.slot          = '{valid: 1'b1, row: ROW_W'(ROW), leg: LEG_A};
    book_lane_msg.top.bid_price = BASE + 1;
    book_lane_msg.top.ask_price = BASE + 3;
    @(negedge clk);
    book_lane_msg = '0;
    expect_action(sent, ACT_ENTER_SHORT, 1'b1, "leg A without a committed top");
    seen = action_log[action_log.size()-1];
    if (!seen.leg[0].precheck_fail.collar || seen.leg[1].precheck_fail.collar)
      fail("collar without a committed top on leg A");
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);

    // Leg B moves in an open epoch: its centre stays at the committed slot, so its buy at the
    // new ask (BASE + 7) is 12 half ticks off, while leg A's own centre comes with its message
    send(ROW, LEG_B, BASE + 5, BASE + 7, 2'd2, 1'b0);
    send_z_from(5, 0, 2'd2);
    sent = tick;
    send_z_from(5, 1, 2'd2);
    expect_action(sent, ACT_ENTER_SHORT, 1'b1, "leg B speculative");
    seen = action_log[action_log.size()-1];
    if (seen.leg[0].precheck_fail.collar || !seen.leg[1].precheck_fail.collar)
      fail("collar of a speculative leg B");
    verdict(2'd2, 1'b0);
    repeat (3) @(negedge clk);
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    $display("PASS collar");
  endtask

  // Two open frames on one pair. Leg A's instrument is on channel 0 and leg B's on channel 1, and
  // frame X (id 1) carries leg A while frame Y (id 2) carries leg B.
  localparam logic [EPOCH_W-1:0] ID_X = 2'd1;
  localparam logic [EPOCH_W-1:0] ID_Y = 2'd2;
  localparam tbt_emask_t MASK_X = 4'b0010;
  localparam tbt_emask_t MASK_Y = 4'b0100;

  task automatic send_live(input int row, input tbt_leg_e leg, input logic [31:0] bid,
                           input logic [31:0] ask, input logic [EPOCH_W-1:0] epoch,
                           input logic open, input logic early);
    book_lane_msg                     = '0;
    book_lane_msg.valid               = 1'b1;
    book_lane_msg.early               = early;
    book_lane_msg.epoch               = epoch;
    book_lane_msg.open                = open;
    book_lane_msg.channel             = CHANNEL_W'(leg);
    book_lane_msg.stamp               = 16'(tick);
    book_lane_msg.instrument          = INST_W'(row * 2 + int'(leg));
    book_lane_msg.session             = SESSION_W'(leg);
    book_lane_msg.slot.valid          = 1'b1;
    book_lane_msg.slot.row            = ROW_W'(row);
    book_lane_msg.slot.leg            = leg;
    book_lane_msg.top.bid_price       = bid;
    book_lane_msg.top.ask_price       = ask;
    book_lane_msg.committed.bid_price = bid;
    book_lane_msg.committed.ask_price = ask;
    @(negedge clk);
    book_lane_msg = '0;
  endtask

  // Both legs committed at BASE, so z is 0 and the pair arms
  task automatic live_rearm(input int row);
    int unsigned sent;
    sent = tick;
    send_live(row, LEG_B, BASE, BASE + 2, '0, 1'b0, 1'b0);
    send_live(row, LEG_A, BASE, BASE + 2, '0, 1'b0, 1'b0);
    expect_quiet(sent, "rearm");
  endtask

  task automatic expect_versions(input int row, input int count, input tbt_emask_t older,
                                 input tbt_emask_t newer, input string where);
    tbt_pair_lane_pkg::tbt_lane_versions_t versions;
    versions = dut.u_fsm.pair_ver[row];
    if (int'(versions.count) != count || (count > 0 && versions.mask[1] != older)
        || (count > 1 && versions.mask[2] != newer)) begin
      fail($sformatf(
           "%s: %0d versions with masks %b and %b, expected %0d with %b and %b",
           where,
           versions.count,
           versions.mask[1],
           versions.mask[2],
           count,
           older,
           newer
           ));
    end
  endtask

  task automatic expect_dep(input tbt_emask_t dep, input string where);
    if (action_log.size() == 0 || action_log[action_log.size()-1].dep != dep) begin
      fail($sformatf("%s: action mask %b, expected %b", where,
                     action_log.size() ? action_log[action_log.size()-1].dep : '0, dep));
    end
  endtask

  task automatic live_setup(input int row, input logic [1:0] mode);
    pair_setup(row, fsm_params(mode));
    closed_ids = '0;
    live_rearm(row);
  endtask

  // S12: a leg A message of X and, one cycle behind it, a leg B message of Y that reads X's write
  // and would enter short. X turns bad and Y good, in four orders and cycles, and once after Y's
  // decision. The next leg A message must compute z from Y's price (an entry whose leg B buys at
  // Y's ask plus one), while Y's own decision is lost unless it was made before the verdicts.
  task automatic run_live_s12();
    int unsigned sent_x;
    int unsigned sent_y;
    int unsigned sent;
    live_setup(ROW, MODE_BOTH_LEGS);
    for (int variant = 0; variant < 5; variant++) begin
      string where;
      where  = $sformatf("S12 variant %0d", variant);
      sent_x = tick;
      send_live(ROW, LEG_A, BASE, BASE + 2, ID_X, 1'b1, variant == 3);
      sent_y = tick;
      send_live(ROW, LEG_B, BASE - 1, BASE + 1, ID_Y, 1'b1, 1'b0);
      case (variant)
        0: begin
          repeat (2) @(negedge clk);
          verdicts(MASK_Y, MASK_X);
        end
        1: begin
          @(negedge clk);
          verdicts('0, MASK_X);
          repeat (8) @(negedge clk);
          verdicts(MASK_Y, '0);
        end
        2: begin
          verdicts(MASK_Y, '0);
          repeat (3) @(negedge clk);
          verdicts('0, MASK_X);
        end
        3: begin
          repeat (10) @(negedge clk);
          verdicts('0, MASK_X);
          verdicts(MASK_Y, '0);
        end
        default: begin
          expect_action(sent_y, ACT_ENTER_SHORT, 1'b1, {where, ": decision before the verdicts"});
          expect_dep(MASK_X | MASK_Y, where);
          repeat (3) @(negedge clk);
          verdicts('0, MASK_X);
          verdicts(MASK_Y, '0);
        end
      endcase
      if (variant != 4) begin
        expect_quiet(sent_x, {where, ": Y's decision after X turned bad"});
      end
      expect_state(ROW, PAIR_FLAT, where);
      expect_versions(ROW, 0, '0, '0, where);
      repeat (5) @(negedge clk);

      // Leg A at BASE against Y's leg B at BASE - 1 / BASE + 1 gives z = 2
      sent = tick;
      send_live(ROW, LEG_A, BASE, BASE + 2, '0, 1'b0, 1'b0);
      expect_action(sent, ACT_ENTER_SHORT, 1'b1, {where, ": next leg A message"});
      expect_dep('0, where);
      if (action_log[action_log.size()-1].leg[1].price != BASE + 2) begin
        fail($sformatf("%s: leg B buys at %0d, expected Y's ask plus one", where,
                       action_log[action_log.size()-1].leg[1].price));
      end
      repeat (3) @(negedge clk);
      command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
      live_rearm(ROW);
    end
    $display("PASS live_s12: %0d actions", action_log.size());
  endtask

  // S15: X enters long, the risk gate passes it and the host confirms the fill, so X's version is
  // LONG. Y's message reads it and exits in a version of its own. The verdicts then come in five
  // orders, two of them in one cycle.
  task automatic run_live_s15();
    int unsigned sent;
    tbt_pair_state_e expected[5] = '{PAIR_LONG, PAIR_LONG, PAIR_LONG, PAIR_FLAT, PAIR_EXIT_PENDING};
    live_setup(ROW, MODE_BOTH_LEGS);
    for (int variant = 0; variant < 5; variant++) begin
      string where;
      logic [31:0] status;
      where = $sformatf("S15 variant %0d", variant);
      sent  = tick;
      send_live(ROW, LEG_A, BASE - 1, BASE + 1, ID_X, 1'b1, 1'b0);
      expect_action(sent, ACT_ENTER_LONG, 1'b1, {where, ": X's entry"});
      expect_dep(MASK_X, where);
      repeat (4) @(negedge clk);
      command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
      expect_versions(ROW, 1, MASK_X, '0, {where, ": X's version"});
      if (dut.u_fsm.pair_ver[ROW].value[1].state != PAIR_LONG) fail({where, ": X's version not LONG"});

      sent = tick;
      send_live(ROW, LEG_B, BASE - 1, BASE + 1, ID_Y, 1'b1, 1'b0);
      expect_action(sent, ACT_EXIT, 1'b1, {where, ": Y's exit"});
      expect_dep(MASK_X | MASK_Y, where);
      expect_versions(ROW, 2, MASK_X, MASK_X | MASK_Y, {where, ": Y's version"});
      repeat (4) @(negedge clk);

      case (variant)
        0: begin
          verdicts('0, MASK_Y);
          verdicts(MASK_X, '0);
        end
        1: begin
          verdicts(MASK_X, '0);
          expect_versions(ROW, 1, MASK_Y, '0, {where, ": after X's good verdict"});
          verdicts('0, MASK_Y);
        end
        2: verdicts(MASK_X, MASK_Y);
        3: verdicts(MASK_Y, MASK_X);
        default: begin
          verdicts(MASK_Y, '0);
          expect_versions(ROW, 1, MASK_X, '0, {where, ": equal masks after Y's good verdict"});
          verdicts(MASK_X, '0);
        end
      endcase
      expect_versions(ROW, 0, '0, '0, where);
      expect_state(ROW, expected[variant], where);
      read_status(ROW, status);
      if (status[5] || status[12]) fail({where, ": in flight or speculative after the verdicts"});
      command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
      live_rearm(ROW);
    end
    $display("PASS live_s15: %0d actions", action_log.size());
  endtask

  // Three-deep chains in shadow mode: X enters long in its version, Y exits in a second one, and
  // every order of verdicts collapses them. A halt in between must outlast every rollback.
  task automatic run_live_versions();
    int unsigned sent;
    tbt_emask_t good_first[7] = '{MASK_X, MASK_Y, '0, '0, MASK_X | MASK_Y, MASK_X, MASK_Y};
    tbt_emask_t bad_first[7] = '{'0, '0, MASK_Y, MASK_X, '0, MASK_Y, MASK_X};
    tbt_pair_state_e expected[7] = '{PAIR_FLAT, PAIR_FLAT, PAIR_LONG, PAIR_FLAT, PAIR_FLAT,
                                     PAIR_LONG, PAIR_FLAT};
    live_setup(ROW, MODE_SHADOW);
    for (int variant = 0; variant < 8; variant++) begin
      string where;
      logic [31:0] status;
      logic halted;
      where  = $sformatf("versions variant %0d", variant);
      halted = variant == 7;
      sent   = tick;
      send_live(ROW, LEG_A, BASE - 1, BASE + 1, ID_X, 1'b1, 1'b0);
      send_live(ROW, LEG_B, BASE - 1, BASE + 1, ID_Y, 1'b1, 1'b0);
      while (tick < sent + LAT_LANE + 2) @(negedge clk);
      expect_versions(ROW, 2, MASK_X, MASK_X | MASK_Y, {where, ": chain"});
      if (dut.u_fsm.pair_ver[ROW].value[1].state != PAIR_LONG
          || dut.u_fsm.pair_ver[ROW].value[2].state != PAIR_FLAT
          || !dut.u_fsm.pair_ver[ROW].value[2].deadline_active) begin
        fail({where, ": chain values"});
      end
      expect_state(ROW, PAIR_FLAT, {where, ": committed under the chain"});
      if (halted) begin
        ord_lane_halt_valid = 1'b1;
        ord_lane_halt_pair  = PAIR;
        @(negedge clk);
        ord_lane_halt_valid = 1'b0;
      end

      if (variant < 7) begin
        verdicts(good_first[variant], bad_first[variant]);
        case (variant)
          0: expect_versions(ROW, 1, MASK_Y, '0, {where, ": X promoted"});
          1: expect_versions(ROW, 1, MASK_X, '0, {where, ": equal masks"});
          2: expect_versions(ROW, 1, MASK_X, '0, {where, ": Y dropped"});
          default: expect_versions(ROW, 0, '0, '0, {where, ": one step"});
        endcase
        verdicts((MASK_X | MASK_Y) & ~good_first[variant] & ~bad_first[variant], '0);
        expect_versions(ROW, 0, '0, '0, where);
        expect_state(ROW, expected[variant], where);
      end else begin
        verdicts('0, MASK_X);
        expect_versions(ROW, 0, '0, '0, where);
        expect_state(ROW, PAIR_HALTED, {where, ": halt through the rollback"});
        verdicts(MASK_Y, '0);
        command(ROW, HCMD_CLEAR_HALT, PAIR_FLAT);
      end
      read_status(ROW, status);
      if (variant == 0 || variant == 1 || variant == 4) begin
        if (!status[7]) fail({where, ": Y's cooldown not committed"});
      end
      command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
      live_rearm(ROW);
    end
    $display("PASS live_versions: %0d events", event_log.size());
  endtask

  // Early messages: line A's message is shown one cycle ahead and line B's right behind it on
  // another pair. Each action leaves 13 cycles after its message with its own early bit and mask.
  task automatic run_live_early();
    int unsigned sent;
    live_setup(ROW, MODE_BOTH_LEGS);
    live_setup(ROW2, MODE_BOTH_LEGS);
    sent = tick;
    send_live(ROW, LEG_A, BASE + 1, BASE + 3, ID_X, 1'b1, 1'b1);
    send_live(ROW2, LEG_B, BASE - 1, BASE + 1, ID_Y, 1'b1, 1'b0);
    while (tick <= sent + LAT_LANE + 1) @(negedge clk);
    if (action_tick.size() < 2 || action_tick[action_tick.size()-2] != sent + LAT_LANE
        || action_tick[action_tick.size()-1] != sent + LAT_LANE + 1) begin
      fail("early: actions not in consecutive cycles 13 cycles after their messages");
    end else begin
      tbt_lane_action_t first;
      tbt_lane_action_t second;
      first  = action_log[action_log.size()-2];
      second = action_log[action_log.size()-1];
      if (!first.early || first.dep != MASK_X || first.pair != PAIR || first.epoch != ID_X
          || first.action != ACT_ENTER_SHORT) begin
        fail("early: line A's action");
      end
      if (second.early || second.dep != MASK_Y || second.pair != PAIR_W'(ROW2 * NUM_LANES + LANE)
          || second.epoch != ID_Y || second.action != ACT_ENTER_SHORT) begin
        fail("early: line B's action");
      end
    end
    verdicts(MASK_X | MASK_Y, '0);
    expect_state(ROW, PAIR_ENTRY_PENDING, "early: line A's entry committed");
    expect_state(ROW2, PAIR_ENTRY_PENDING, "early: line B's entry committed");
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    command(ROW2, HCMD_REJECT, PAIR_FLAT);
    $display("PASS live_early: %0d actions", action_log.size());
  endtask

  // Random traffic of two channels, each with at most one open frame: leg A messages of channel 0
  // and leg B messages of channel 1 on every row, random verdicts (sometimes two in a cycle, one
  // in eight bad), replayed frames with open clear, risk results, host commands and halts. Every
  // action must name in its mask the message's own id while that frame is open, and no id that
  // had a verdict or was given out after the message. When everything has closed, no version and
  // no mirror flag may be left.

  // Last open write of each row and leg: its id and cycle
  logic [EPOCH_W-1:0] open_writer     [NUM_ROWS][2];
  int unsigned        open_write_tick [NUM_ROWS][2];

  // Verdicts are taken on the rising edge, which ends the cycle they are shown in
  always @(posedge clk) begin
    for (int id = 0; id < NUM_EPOCHS; id++) begin
      if (arb_all_verdict.good[id] || arb_all_verdict.bad[id]) id_verdict[id] = tick;
    end
  end

  always @(negedge clk) begin
    if (rst_n && test_name == "live_random") begin
      if (book_lane_msg.valid && book_lane_msg.open && book_lane_msg.slot.valid) begin
        open_writer[book_lane_msg.slot.row][book_lane_msg.slot.leg]     = book_lane_msg.epoch;
        open_write_tick[book_lane_msg.slot.row][book_lane_msg.slot.leg] = tick;
      end
      if (lane_risk_action.valid && sent_by_tick.exists(tick - LAT_LANE)) begin
        sent_t sent;
        sent = sent_by_tick[tick-LAT_LANE];
        for (int id = 0; id < NUM_EPOCHS; id++) begin
          logic closed_before;
          closed_before = id_verdict[id] >= id_given[id] && id_verdict[id] < tick;
          if (lane_risk_action.dep[id] && (id_given[id] > tick - LAT_LANE || closed_before)) begin
            fail($sformatf("action mask %b names id %0d, given in cycle %0d, verdict in %0d",
                           lane_risk_action.dep, id, id_given[id], id_verdict[id]));
          end
          if (sent.open && sent.epoch == EPOCH_W'(id) && id_verdict[id] < tick - LAT_LANE
              && !lane_risk_action.dep[id]) begin
            fail($sformatf("action mask %b lacks the message's own id %0d", lane_risk_action.dep,
                           id));
          end
        end

        // The other leg's open writer, while its frame has no verdict
        begin
          logic [EPOCH_W-1:0] writer;
          int unsigned        written;
          writer  = open_writer[sent.row][!sent.leg];
          written = open_write_tick[sent.row][!sent.leg];
          if (written != 0 && written < tick - LAT_LANE && id_given[writer] <= written
              && id_verdict[writer] < written && !lane_risk_action.dep[writer]) begin
            fail($sformatf("action mask %b lacks the other leg's writer %0d",
                           lane_risk_action.dep, writer));
          end
        end
      end
    end
  end

  task automatic run_live_random();
    params_t                  p;
    logic       [        1:0] frame_open;
    logic       [        1:0] frame_replay;
    logic [1:0][EPOCH_W-1:0] frame_id;
    int unsigned              frame_end     [2];
    int unsigned              frame_start   [2];
    tbt_emask_t               free_ids;
    int                       frames;

    drops_allowed = 1'b1;
    random_risk   = 1'b1;
    for (int r = 0; r < NUM_ROWS; r++) begin
      set_limits(r, LEG_A, wide_limits());
      set_limits(r, LEG_B, wide_limits());
      p = fsm_params(($urandom_range(0, 3) == 0) ? MODE_SHADOW : MODE_BOTH_LEGS);
      p.cooldown = 32'($urandom_range(0, 30));
      p.timeout = 32'($urandom_range(60, 300));
      load_params(r, p);
    end
    swap_banks();
    free_ids = '1;
    frame_open = '0;
    frame_replay = '0;
    frame_id = '0;
    frame_start = '{tick, tick + 3};
    frame_end = '{0, 0};
    frames = 0;
    for (int id = 0; id < NUM_EPOCHS; id++) begin
      id_given[id]   = 0;
      id_verdict[id] = 0;
    end
    fork
      begin
        while (frames < 300 || frame_open != '0) begin
          tbt_emask_t good;
          tbt_emask_t bad;
          int         channel;

          // Frames start and end
          good = '0;
          bad  = '0;
          for (int c = 0; c < 2; c++) begin
            if (frame_open[c] && tick >= frame_end[c]) begin
              frame_open[c]  = 1'b0;
              frame_start[c] = tick + $urandom_range(1, 6);
              if (!frame_replay[c]) begin
                if ($urandom_range(0, 7) == 0) bad[frame_id[c]] = 1'b1;
                else good[frame_id[c]] = 1'b1;
              end
            end else if (!frame_open[c] && tick >= frame_start[c] && frames < 300) begin
              frame_open[c]   = 1'b1;
              frame_replay[c] = $urandom_range(0, 9) == 0;
              frame_end[c]    = tick + $urandom_range(2, 30);
              frames++;
              if (!frame_replay[c]) begin
                for (int id = NUM_EPOCHS - 1; id >= 0; id--) begin
                  if (free_ids[id]) frame_id[c] = EPOCH_W'(id);
                end
                free_ids[frame_id[c]] = 1'b0;
                id_given[frame_id[c]] = tick;
              end
            end
          end

          // One message a cycle from either channel's frame
          book_lane_msg = '0;
          channel = $urandom_range(0, 1);
          if (frame_open[channel] && $urandom_range(0, 2) != 0) begin
            int row;
            row                               = $urandom_range(0, NUM_ROWS - 1);
            book_lane_msg.valid               = 1'b1;
            book_lane_msg.early               = channel == 0 && $urandom_range(0, 3) == 0;
            book_lane_msg.open                = !frame_replay[channel];
            book_lane_msg.replay              = frame_replay[channel];
            book_lane_msg.epoch               = frame_replay[channel] ? '0 : frame_id[channel];
            book_lane_msg.channel             = CHANNEL_W'(channel);
            book_lane_msg.stamp               = 16'(tick);
            book_lane_msg.slot.valid          = 1'b1;
            book_lane_msg.slot.row            = ROW_W'(row);
            book_lane_msg.slot.leg            = tbt_leg_e'(channel);
            book_lane_msg.instrument          = INST_W'(row * 2 + channel);
            book_lane_msg.session             = SESSION_W'(channel);
            book_lane_msg.top.bid_price       = BASE + 32'($urandom_range(0, 6)) - 3;
            book_lane_msg.top.ask_price       = book_lane_msg.top.bid_price + 2;
            book_lane_msg.committed.bid_price = BASE;
            book_lane_msg.committed.ask_price = BASE + 2;
          end
          arb_all_verdict     = '{good: good, bad: bad};
          ord_lane_halt_valid = $urandom_range(0, 300) == 0;
          ord_lane_halt_pair  = PAIR_W'($urandom_range(0, NUM_ROWS * 4 - 1));
          @(negedge clk);
          free_ids = free_ids | good | bad;
        end
        book_lane_msg       = '0;
        arb_all_verdict     = '0;
        ord_lane_halt_valid = 1'b0;
        random_done         = 1'b1;
      end
      begin
        while (!random_done) begin
          int          row;
          logic [31:0] status;
          row = $urandom_range(0, NUM_ROWS - 1);
          case ($urandom_range(
              0, 5
          ))
            0: command(row, HCMD_CONFIRM_FILL, PAIR_FLAT);
            1: command(row, HCMD_REJECT, PAIR_FLAT);
            2: command(row, HCMD_CLEAR_HALT, PAIR_FLAT);
            3: command(row, HCMD_FORCE_STATE, tbt_pair_state_e'($urandom_range(0, 5)));
            default: read_status(row, status);
          endcase
          repeat ($urandom_range(0, 20)) @(negedge clk);
        end
      end
    join
    evt_ready = 1'b1;
    repeat (LAT_LANE + 5) @(negedge clk);
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (dut.u_fsm.pair_ver[r].count != 2'd0) fail($sformatf("row %0d keeps a version", r));
      if (dut.mirror_flag[r] != '0) fail($sformatf("row %0d keeps a mirror flag", r));
    end
    if (random_actions < 20) fail($sformatf("only %0d actions in the random run", random_actions));
    drops_allowed = 1'b0;
    random_risk   = 1'b0;
    $display("PASS live_random: %0d frames, %0d actions", frames, random_actions);
  endtask

  // The cooldown compare is taken a cycle early and follows its version to its new index. Where it
  // matters (an armed pair with a deadline running), it must equal the compare of the version the
  // decision reads.
  always @(negedge clk) begin
    if (rst_n && dut.u_fsm.ctx_s12.valid && dut.u_fsm.view_armed && dut.u_fsm.view_active) begin
      logic [31:0] deadline;
      deadline = dut.u_fsm.pair_ver[dut.u_fsm.ctx_s12.row].value[dut.u_fsm.view_index].deadline;
      if (dut.u_fsm.view_ahead !== (dut.u_fsm.now - deadline >= 32'h8000_0000)) begin
        fail($sformatf("cooldown compare %b for deadline %h at count %h", dut.u_fsm.view_ahead,
                       deadline, dut.u_fsm.now));
      end
    end
  end

  // A leg B moved to an instrument of channel 2 while frames X (id 1, channel 0) and Y (id 2,
  // channel 1) are open and the pair holds versions with masks 0100 and 0110. Without the hold, a crossing
  // of frame Z (id 3) on the new instrument would need all three ids.
  localparam logic [INST_W-1:0] HOLD_INSTRUMENT = INST_W'(60);

  task automatic send_moved_leg_b(input logic [31:0] bid, input logic [31:0] ask,
                                  input logic [EPOCH_W-1:0] epoch, input logic open,
                                  input logic refresh);
    book_lane_msg                     = '0;
    book_lane_msg.valid               = 1'b1;
    book_lane_msg.refresh             = refresh;
    book_lane_msg.epoch               = epoch;
    book_lane_msg.open                = open;
    book_lane_msg.channel             = CHANNEL_W'(2);
    book_lane_msg.stamp               = 16'(tick);
    book_lane_msg.instrument          = HOLD_INSTRUMENT;
    book_lane_msg.session             = SESSION_W'(3);
    book_lane_msg.slot.valid          = 1'b1;
    book_lane_msg.slot.row            = ROW_W'(ROW);
    book_lane_msg.slot.leg            = LEG_B;
    book_lane_msg.top.bid_price       = bid;
    book_lane_msg.top.ask_price       = ask;
    book_lane_msg.committed.bid_price = bid;
    book_lane_msg.committed.ask_price = ask;
    @(negedge clk);
    book_lane_msg = '0;
  endtask

  task automatic expect_remap_status(input logic [2:0] bits, input string where);
    logic [31:0] status;
    read_status(ROW, status);
    if (status[31:29] != bits) begin
      fail($sformatf("%s: remap status %b, expected %b", where, status[31:29], bits));
    end
  endtask

  task automatic run_remap_hold();
    int unsigned sent;
    int          actions_before;

    live_setup(ROW, MODE_BOTH_LEGS);
    expect_remap_status(3'b000, "after reset");

    // Y writes leg B and X arms the pair reading it, in a version with mask 0110
    send_live(ROW, LEG_B, BASE, BASE + 2, 2'd2, 1'b1, 1'b0);
    send_live(ROW, LEG_A, BASE, BASE + 2, 2'd1, 1'b1, 1'b0);
    repeat (LAT_LANE + 2) @(negedge clk);
    expect_versions(ROW, 2, 4'b0100, 4'b0110, "armed in Y, then in X and Y");

    // The move marks leg B and collects X and Y in the cycle after
    remap(ROW, LEG_B);
    @(negedge clk);
    expect_remap_status(3'b110, "leg B marked");
    set_limits(ROW, LEG_B, wide_limits());
    send_moved_leg_b(BASE, BASE + 2, '0, 1'b0, 1'b1);
    repeat (LAT_LANE + 2) @(negedge clk);
    expect_remap_status(3'b100, "refreshed, X and Y still open");

    // Z crossing on the new instrument while X and Y are open, then after Y alone has closed
    actions_before = action_log.size();
    sent = tick;
    send_moved_leg_b(BASE - 1, BASE + 1, 2'd3, 1'b1, 1'b0);
    repeat (4) @(negedge clk);
    verdict(2'd2, 1'b1);
    expect_quiet(sent, "crossing while X and Y are open");
    expect_remap_status(3'b100, "Y closed, X still open");
    sent = tick;
    send_moved_leg_b(BASE - 1, BASE + 1, 2'd3, 1'b1, 1'b0);
    expect_quiet(sent, "crossing while X is open");
    if (action_log.size() != actions_before) fail("action during the hold");

    // X closes: the hold ends and the next crossing enters on Z alone
    verdict(2'd1, 1'b1);
    expect_remap_status(3'b000, "X and Y closed");
    sent = tick;
    send_moved_leg_b(BASE - 1, BASE + 1, 2'd3, 1'b1, 1'b0);
    expect_action(sent, ACT_ENTER_SHORT, 1'b1, "crossing after the hold");
    expect_dep(4'b1000, "crossing after the hold");
    if (action_log[action_log.size()-1].leg[1].instrument != HOLD_INSTRUMENT) begin
      fail("crossing after the hold: leg B instrument");
    end
    repeat (3) @(negedge clk);
    verdict(2'd3, 1'b1);
    command(ROW, HCMD_REJECT, PAIR_FLAT);
    $display("PASS remap_hold: %0d actions", action_log.size());
  endtask

  // Channel gaps. The status shown in cycle N holds back the decisions of cycle N + 1, which is
  // cycle 19 of a message sent in cycle N - 11, on the pairs with a leg on the channel only.
  localparam logic [CHANNEL_W-1:0] GAP_CHANNEL = 1;
  localparam int GAP_BOTH = 3;
  localparam int GAP_LEG_B = 4;
  localparam int GAP_OTHER = 5;
  localparam int GAP_AFTER = 6;
  localparam int GAP_LEG_A = 7;
  localparam int GAP_ROWS[5] = '{GAP_BOTH, GAP_LEG_B, GAP_OTHER, GAP_AFTER, GAP_LEG_A};

  function automatic logic acted_at(input int row, input int unsigned at);
    logic found;
    found = 1'b0;
    for (int k = 0; k < action_tick.size(); k++) begin
      found |= (action_tick[k] == at) && (action_log[k].pair == PAIR_W'(row * NUM_LANES + LANE));
    end
    return found;
  endfunction

  task automatic expect_gap_action(input int row, input int unsigned sent, input logic act,
                                   input string where);
    for (int unsigned at = sent; at < sent + LAT_LANE + 6; at++) begin
      if (acted_at(row, at) && !(act && (at == sent + LAT_LANE))) begin
        fail($sformatf("%s: row %0d acted in cycle %0d", where, row, at));
      end
    end
    if (act && !acted_at(row, sent + LAT_LANE)) begin
      fail($sformatf("%s: row %0d did not act in cycle %0d", where, row, sent + LAT_LANE));
    end
  endtask

  task automatic gap_cross(input int row);
    send(row, LEG_A, BASE + 1, BASE + 3, base_epoch, 1'b0);
  endtask

  // Every gap pair back to FLAT and armed
  task automatic gap_rearm();
    repeat (4) @(negedge clk);
    foreach (GAP_ROWS[k]) command(GAP_ROWS[k], HCMD_REJECT, PAIR_FLAT);
    foreach (GAP_ROWS[k]) send(GAP_ROWS[k], LEG_A, BASE, BASE + 2, base_epoch, 1'b0);
    repeat (LAT_LANE + 2) @(negedge clk);
  endtask

  task automatic gap_show(input logic [CHANNEL_W-1:0] channel, input int unsigned from,
                          input int unsigned cycles);
    while (tick < from) @(negedge clk);
    if (tick != from) fail("gap shown late");
    arb_all_chan_status[channel].gap = 1'b1;
    repeat (cycles) @(negedge clk);
    arb_all_chan_status[channel].gap = 1'b0;
  endtask

  task automatic run_gap();
    int unsigned first;
    int unsigned later;

    leg_channel[GAP_BOTH]  = '{GAP_CHANNEL, GAP_CHANNEL};
    leg_channel[GAP_LEG_B] = '{CHANNEL_W'(0), GAP_CHANNEL};
    leg_channel[GAP_OTHER] = '{CHANNEL_W'(2), CHANNEL_W'(2)};
    leg_channel[GAP_AFTER] = '{GAP_CHANNEL, GAP_CHANNEL};
    leg_channel[GAP_LEG_A] = '{GAP_CHANNEL, CHANNEL_W'(3)};
    verdict('0, 1'b1);
    base_epoch = '0;
    foreach (GAP_ROWS[k]) pair_setup(GAP_ROWS[k], fsm_params(MODE_BOTH_LEGS));
    foreach (GAP_ROWS[k]) send(GAP_ROWS[k], LEG_B, BASE, BASE + 2, base_epoch, 1'b0);
    gap_rearm();

    // A one-cycle gap holds back exactly the decisions of the next cycle, through leg B
    first = tick;
    fork
      begin
        gap_cross(GAP_BOTH);
        gap_cross(GAP_LEG_B);
        gap_cross(GAP_AFTER);
      end
      gap_show(GAP_CHANNEL, first + 12, 1);
    join
    repeat (LAT_LANE + 8) @(negedge clk);
    expect_gap_action(GAP_BOTH, first, 1'b1, "decision before a gap pulse");
    expect_gap_action(GAP_LEG_B, first + 1, 1'b0, "leg B in a gap pulse");
    expect_gap_action(GAP_AFTER, first + 2, 1'b1, "decision after a gap pulse");
    later = tick;
    gap_cross(GAP_LEG_B);
    repeat (LAT_LANE + 6) @(negedge clk);
    expect_gap_action(GAP_LEG_B, later, 1'b1, "leg B after a gap pulse");
    gap_rearm();

    // The same through leg A
    first = tick;
    fork
      begin
        gap_cross(GAP_AFTER);
        gap_cross(GAP_LEG_A);
        gap_cross(GAP_BOTH);
      end
      gap_show(GAP_CHANNEL, first + 12, 1);
    join
    repeat (LAT_LANE + 8) @(negedge clk);
    expect_gap_action(GAP_AFTER, first, 1'b1, "decision before a gap pulse");
    expect_gap_action(GAP_LEG_A, first + 1, 1'b0, "leg A in a gap pulse");
    expect_gap_action(GAP_BOTH, first + 2, 1'b1, "decision after a gap pulse");
    gap_rearm();

    // A gap of four cycles holds back four cycles of decisions on the channel, while a pair on
    // another channel decides inside them
    first = tick;
    fork
      begin
        gap_cross(GAP_BOTH);
        gap_cross(GAP_LEG_B);
        gap_cross(GAP_OTHER);
        gap_cross(GAP_LEG_A);
        gap_cross(GAP_AFTER);
        gap_cross(GAP_LEG_B);
      end
      gap_show(GAP_CHANNEL, first + 12, 4);
    join
    repeat (LAT_LANE + 8) @(negedge clk);
    expect_gap_action(GAP_BOTH, first, 1'b1, "decision before a gap");
    expect_gap_action(GAP_OTHER, first + 2, 1'b1, "other channel inside a gap");
    expect_gap_action(GAP_LEG_A, first + 3, 1'b0, "leg A inside a gap");
    expect_gap_action(GAP_AFTER, first + 4, 1'b0, "last cycle of a gap");
    expect_gap_action(GAP_LEG_B, first + 5, 1'b1, "decision after a gap");
    for (int unsigned at = first + 1; at <= first + 1 + LAT_LANE; at++) begin
      if (acted_at(GAP_LEG_B, at)) fail($sformatf("leg B acted inside a gap in cycle %0d", at));
    end
    later = tick;
    gap_cross(GAP_LEG_A);
    gap_cross(GAP_AFTER);
    repeat (LAT_LANE + 6) @(negedge clk);
    expect_gap_action(GAP_LEG_A, later, 1'b1, "leg A after a gap");
    expect_gap_action(GAP_AFTER, later + 1, 1'b1, "row after a gap");
    gap_rearm();
    foreach (GAP_ROWS[k]) leg_channel[GAP_ROWS[k]] = '{'0, '0};
    $display("PASS gap: %0d actions", action_log.size());
  endtask

  // Absent legs. A quote at x is priced 2 * x by every select, so leg A at BASE + 1 + step against
  // leg B at BASE + 1 gives z = 2 * step. A one-sided quote leaves the selected side at zero. The
  // flat bank (beta 0, mu at leg B's price) takes z from leg A alone, so that a z inside the rearm
  // window can meet an absent leg B.
  function automatic params_t absent_params(input logic [1:0] mode, input tbt_price_sel_e select,
                                            input logic flat);
    params_t p;
    p          = fsm_params(mode);
    p.select_a = select;
    p.select_b = select;
    if (flat) begin
      p.beta = '0;
      p.mu   = 48'(2 * BASE + 2) << 24;
    end
    return p;
  endfunction

  task automatic send_quote(input tbt_leg_e leg, input tbt_price_sel_e select,
                            input logic [31:0] x);
    case (select)
      PRICE_SEL_BID: send(ROW, leg, x, x + 2, base_epoch, 1'b0);
      PRICE_SEL_ASK: send(ROW, leg, x - 2, x, base_epoch, 1'b0);
      default:       send(ROW, leg, x - 1, x + 1, base_epoch, 1'b0);
    endcase
  endtask

  task automatic send_one_sided(input tbt_leg_e leg, input tbt_price_sel_e select,
                                input logic [31:0] x);
    case (select)
      PRICE_SEL_BID: send(ROW, leg, '0, x + 2, base_epoch, 1'b0);
      PRICE_SEL_ASK: send(ROW, leg, x - 2, '0, base_epoch, 1'b0);
      default:       send(ROW, leg, x - 1, '0, base_epoch, 1'b0);
    endcase
  endtask

  task automatic expect_armed(input logic armed, input string where);
    logic [31:0] status;
    repeat (LAT_LANE + 2) @(negedge clk);
    read_status(ROW, status);
    if (status[4] !== armed) fail($sformatf("%s: armed %b, expected %b", where, status[4], armed));
  endtask

  task automatic expect_held(input int unsigned sent, input int events_before, input string where);
    expect_quiet(sent, where);
    expect_state(ROW, PAIR_FLAT, where);
    if (event_log.size() != events_before) fail($sformatf("%s: event raised", where));
  endtask

  // A short entry from the message sent in cycle sent, then the pair forced back to FLAT
  task automatic expect_short_entry(input logic [1:0] mode, input int unsigned sent,
                                    input int events_before, input string where);
    if (mode == MODE_SHADOW) begin
      expect_quiet(sent, where);
      expect_state(ROW, PAIR_SHORT, where);
      if (event_log.size() != events_before + 1 || event_log[events_before].code != EVT_SHADOW
          || event_log[events_before].data0[23:0] != 24'h02_0000) begin
        fail($sformatf("%s: shadow event", where));
      end
    end else begin
      expect_action(sent, ACT_ENTER_SHORT, mode == MODE_BOTH_LEGS, where);
      repeat (3) @(negedge clk);
      expect_state(ROW, PAIR_ENTRY_PENDING, where);
      if (event_log.size() != events_before) fail($sformatf("%s: event raised", where));
    end
    command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
  endtask

  task automatic run_absent();
    logic           [1:0] modes  [3];
    tbt_price_sel_e       selects[3];
    int unsigned          sent;
    int                   events_before;
    string                name;

    modes   = '{MODE_LEAD_LEG, MODE_SHADOW, MODE_BOTH_LEGS};
    selects = '{PRICE_SEL_BID, PRICE_SEL_ASK, PRICE_SEL_MID};

    set_limits(ROW, LEG_A, wide_limits());
    set_limits(ROW, LEG_B, wide_limits());
    verdict('0, 1'b1);
    base_epoch = '0;
    foreach (modes[m]) begin
      foreach (selects[s]) begin
        name = $sformatf("mode %0d select %0d", modes[m], selects[s]);
        load_params(ROW, absent_params(modes[m], selects[s], 1'b0));
        swap_banks();
        command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
        send_quote(LEG_B, selects[s], BASE + 1);

        // Leg B one-sided while armed, then leg A crossing
        send_quote(LEG_A, selects[s], BASE + 1);
        expect_armed(1'b1, {name, ", armed"});
        events_before = event_log.size();
        sent = tick;
        send_one_sided(LEG_B, selects[s], BASE + 1);
        send_quote(LEG_A, selects[s], BASE + 2);
        expect_held(sent, events_before, {name, ", leg B one-sided"});
        expect_armed(1'b1, {name, ", still armed"});
        sent = tick;
        send_quote(LEG_B, selects[s], BASE + 1);
        expect_short_entry(modes[m], sent, events_before, {name, ", leg B quoted again"});

        // Leg A one-sided while armed, deciding itself and through a leg B message
        send_quote(LEG_A, selects[s], BASE + 1);
        expect_armed(1'b1, {name, ", armed again"});
        events_before = event_log.size();
        sent = tick;
        send_one_sided(LEG_A, selects[s], BASE + 2);
        send_quote(LEG_B, selects[s], BASE + 1);
        expect_held(sent, events_before, {name, ", leg A one-sided"});
        sent = tick;
        send_quote(LEG_A, selects[s], BASE + 2);
        expect_short_entry(modes[m], sent, events_before, {name, ", leg A quoted again"});

        // Leg B moved to an instrument that was never quoted, then leg A crossing
        send_quote(LEG_A, selects[s], BASE + 1);
        expect_armed(1'b1, {name, ", armed before the remap"});
        events_before = event_log.size();
        remap(ROW, LEG_B);
        set_limits(ROW, LEG_B, wide_limits());
        refresh_leg_b(NEW_INSTRUMENT, '0, '0, '0, '0, base_epoch, 1'b0);
        repeat (2) @(negedge clk);
        sent = tick;
        send_quote(LEG_A, selects[s], BASE + 2);
        expect_held(sent - 3, events_before, {name, ", leg B never quoted"});
        sent = tick;
        send_quote(LEG_B, selects[s], BASE + 1);
        expect_short_entry(modes[m], sent, events_before, {name, ", moved leg B quoted"});

        // No arming while leg B is absent, with z inside the rearm window
        load_params(ROW, absent_params(modes[m], selects[s], 1'b1));
        swap_banks();
        command(ROW, HCMD_FORCE_STATE, PAIR_FLAT);
        send_one_sided(LEG_B, selects[s], BASE + 1);
        send_quote(LEG_A, selects[s], BASE + 1);
        expect_armed(1'b0, {name, ", z in the window with leg B absent"});
        events_before = event_log.size();
        sent = tick;
        send_quote(LEG_A, selects[s], BASE + 2);
        expect_held(sent, events_before, {name, ", crossing after no arming"});
        send_quote(LEG_B, selects[s], BASE + 1);
        send_quote(LEG_A, selects[s], BASE + 1);
        expect_armed(1'b1, {name, ", armed once leg B is quoted"});
        sent = tick;
        send_quote(LEG_A, selects[s], BASE + 2);
        expect_short_entry(modes[m], sent, events_before, {name, ", flat bank"});
      end
    end
    $display("PASS absent: %0d actions, %0d events", action_log.size(), event_log.size());
  endtask

  // A parameter read or pair command that meets a message in every cycle from s + 1 to
  // s + HOST_WAIT_CYCLES - 1 answers in s + HOST_WAIT_CYCLES with an error and changes nothing. A
  // free cycle in s + HOST_WAIT_CYCLES - 1 still serves it, answered two cycles later. Messages of
  // another row fill every cycle from flood_from to flood_to, except flood_hole.
  localparam int FLOOD_ROW = ROW + 1;

  logic        flood_on;
  int unsigned flood_from;
  int unsigned flood_to;
  int unsigned flood_hole;

  always @(negedge clk) begin
    if (flood_on) begin
      book_lane_msg = '0;
      if (tick >= flood_from && tick <= flood_to && tick != flood_hole) begin
        book_lane_msg.valid         = 1'b1;
        book_lane_msg.epoch         = base_epoch;
        book_lane_msg.stamp         = 16'(tick);
        book_lane_msg.instrument    = INST_W'(FLOOD_ROW * 2);
        book_lane_msg.slot.valid    = 1'b1;
        book_lane_msg.slot.row      = ROW_W'(FLOOD_ROW);
        book_lane_msg.slot.leg      = LEG_A;
        book_lane_msg.top.bid_price = BASE + 32'(tick % 7);
        book_lane_msg.top.ask_price = BASE + 32'(tick % 7) + 2;
        book_lane_msg.committed     = book_lane_msg.top;
      end
    end
  end

  // One access under the flood, which starts a cycle before the request. With last_free set the
  // cycle s + HOST_WAIT_CYCLES - 1 is left free.
  task automatic flooded_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                                input logic last_free, output logic [31:0] rdata,
                                output logic error, input string where);
    int unsigned due;
    flood_from = tick - 1;
    flood_to   = tick + HOST_WAIT_CYCLES + 4;
    flood_hole = last_free ? tick + HOST_WAIT_CYCLES - 1 : 0;
    flood_on   = 1'b1;
    host_access(write, addr, wdata, rdata, error);
    due = host_start_tick + HOST_WAIT_CYCLES + (last_free ? 1 : 0);
    if (host_answer_tick != due) begin
      fail($sformatf(
           "%s: answered in s + %0d, expected s + %0d",
           where,
           host_answer_tick - host_start_tick,
           due - host_start_tick
           ));
    end
    if (error != !last_free) fail($sformatf("%s: error %b", where, error));
    while (tick <= flood_to + 1) @(negedge clk);
    flood_on = 1'b0;
    book_lane_msg = '0;
    repeat (LAT_LANE + 3) @(negedge clk);
  endtask

  // Gives up on a command and leaves the pair as it was, then serves it in the last free cycle
  task automatic command_gives_up(input tbt_host_cmd_e cmd, input tbt_pair_state_e state,
                                  input tbt_pair_state_e held, input tbt_pair_state_e served,
                                  input string where);
    tbt_pair_lane_pkg::tbt_lane_versions_t        versions;
    logic                                  [31:0] status_before;
    logic                                  [31:0] status;
    logic                                  [31:0] rdata;
    logic                                         error;
    int                                           events_before;
    int                                           actions_before;

    expect_state(ROW, held, {where, ", before"});
    read_status(ROW, status_before);
    versions       = dut.u_fsm.pair_ver[ROW];
    events_before  = event_log.size();
    actions_before = action_log.size();
    flooded_access(1'b1, pair_reg(ROW, REG_COMMAND), {25'd0, state, 1'b0, cmd}, 1'b0, rdata, error,
                   {where, ", flooded"});
    if (rdata !== '0) fail($sformatf("%s: read data %h on the give-up", where, rdata));
    if (dut.u_fsm.pair_ver[ROW] !== versions) fail({where, ": versions changed on the give-up"});
    read_status(ROW, status);
    if (status !== status_before) begin
      fail($sformatf("%s: status %h after the give-up, %h before", where, status, status_before));
    end
    if (event_log.size() != events_before) fail({where, ": event on the give-up"});
    if (action_log.size() != actions_before) fail({where, ": action on the give-up"});

    flooded_access(1'b1, pair_reg(ROW, REG_COMMAND), {25'd0, state, 1'b0, cmd}, 1'b1, rdata, error,
                   {where, ", free in the last cycle"});
    expect_state(ROW, served, {where, ", served"});
  endtask

  task automatic run_host_wait();
    params_t        p;
    logic    [31:0] rdata;
    logic    [31:0] status;
    logic           error;
    int             events_before;

    p = fsm_params(MODE_BOTH_LEGS);
    p.cooldown = 32'd100_000;
    p.timeout  = 32'd100_000;
    pair_setup(ROW, p);
    closed_epoch_setup();

    // Parameter read
    events_before = event_log.size();
    flooded_access(1'b0, pair_reg(ROW, 4'd0), '0, 1'b0, rdata, error, "PAIR_BETA");
    if (rdata !== '0) fail($sformatf("PAIR_BETA: read data %h on the give-up", rdata));
    flooded_access(1'b0, pair_reg(ROW, 4'd0), '0, 1'b1, rdata, error, "PAIR_BETA");
    if (rdata !== p.beta) fail($sformatf("PAIR_BETA: read %h in the last free cycle", rdata));
    flooded_access(1'b0, pair_reg(ROW, 4'd11), '0, 1'b1, rdata, error, "PAIR_TIMEOUT");
    if (rdata !== p.timeout) fail($sformatf("PAIR_TIMEOUT: read %h in the last free cycle", rdata));
    if (event_log.size() != events_before) fail("event from the flood");

    // Each command kind, from a state that it would change
    command(ROW, HCMD_FORCE_STATE, PAIR_SHORT);
    command(ROW, HCMD_FORCE_STATE, PAIR_ENTRY_PENDING);
    command_gives_up(HCMD_CONFIRM_FILL, PAIR_FLAT, PAIR_ENTRY_PENDING, PAIR_SHORT, "CONFIRM_FILL");
    command(ROW, HCMD_FORCE_STATE, PAIR_ENTRY_PENDING);
    command_gives_up(HCMD_REJECT, PAIR_FLAT, PAIR_ENTRY_PENDING, PAIR_FLAT, "REJECT");
    command(ROW, HCMD_FORCE_STATE, PAIR_LONG);
    command(ROW, HCMD_FORCE_STATE, PAIR_EXIT_PENDING);
    command_gives_up(HCMD_CONFIRM_FILL, PAIR_FLAT, PAIR_EXIT_PENDING, PAIR_FLAT,
                     "CONFIRM_FILL of an exit");
    command(ROW, HCMD_FORCE_STATE, PAIR_HALTED);
    command_gives_up(HCMD_CLEAR_HALT, PAIR_FLAT, PAIR_HALTED, PAIR_FLAT, "CLEAR_HALT");
    command_gives_up(HCMD_FORCE_STATE, PAIR_EXIT_PENDING, PAIR_FLAT, PAIR_EXIT_PENDING,
                     "FORCE_STATE");
    command_gives_up(HCMD_FORCE_STATE, PAIR_HALTED, PAIR_EXIT_PENDING, PAIR_HALTED,
                     "FORCE_STATE HALTED");

    // The lane goes on: a read and a command without traffic, then an entry and its fill
    host_read(pair_reg(ROW, 4'd12), rdata);
    if (rdata !== {22'd0, p.select_b, 2'd0, p.select_a, 2'd0, p.mode}) fail("PAIR_CONFIG after");
    if (host_answer_tick != host_start_tick + 3) fail("quiet read not answered in s + 3");
    command(ROW, HCMD_CLEAR_HALT, PAIR_FLAT);
    expect_state(ROW, PAIR_FLAT, "cleared after the give-ups");
    arm_and_enter(1, ACT_ENTER_SHORT, 1'b1, "entry after the give-ups");
    expect_state(ROW, PAIR_ENTRY_PENDING, "entry after the give-ups");
    command(ROW, HCMD_CONFIRM_FILL, PAIR_FLAT);
    expect_state(ROW, PAIR_SHORT, "fill after the give-ups");
    read_status(ROW, status);
    if (status[23:16] != 8'd0) fail("parity errors counted");
    $display("PASS host_wait: %0d actions, %0d events", action_log.size(), event_log.size());
  endtask

  // Reset between tests, with a host access right behind it
  task automatic reset_lane();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    expect_state(ROW, PAIR_FLAT, "first access after reset");
  endtask

  // Reset, then the test named by +test=
  initial begin
    errors              = 0;
    math_checked        = 0;
    rst_n               = 1'b0;
    host_req            = '0;
    evt_ready           = 1'b1;
    book_lane_msg       = '0;
    book_lane_limit     = '0;
    book_lane_remap     = '0;
    arb_all_verdict     = '0;
    arb_all_chan_status = '0;
    risk_lane_result    = '0;
    risk_lane_pos       = '0;
    ord_all_queue       = '0;
    ord_lane_halt_valid = 1'b0;
    ord_lane_halt_pair  = '0;
    risk_fail_next      = 1'b0;
    random_risk         = 1'b0;
    queue_follow        = 1'b0;
    queue_hold          = '{1, 1};
    command_tick        = 0;
    flood_on            = 1'b0;
    parity_pulses       = 0;
    drops_allowed       = 1'b0;
    base_epoch          = '0;
    closed_ids          = '0;
    result_due          = '0;
    result_dep          = '{'0, '0};
    for (int r = 0; r < NUM_ROWS; r++) position_table[r] = '0;
    for (int r = 0; r < NUM_ROWS; r++) leg_channel[r] = '{'0, '0};
    random_actions = 0;
    random_done    = 1'b0;
    position_read  = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (test_name == "math" || test_name == "all") run_math();
    if (test_name == "all") reset_lane();
    if (test_name == "fsm" || test_name == "all") run_fsm();
    if (test_name == "all") reset_lane();
    if (test_name == "precheck" || test_name == "all") run_precheck();
    if (test_name == "random") run_random();
    if (test_name == "host") run_host();
    if (test_name == "queue_confirm") run_queue_confirm();
    if (test_name == "queue_kill") run_queue_kill();
    if (test_name == "verdict") run_verdict();
    if (test_name == "deadline") run_deadline();
    if (test_name == "queue_credit") run_queue_credit();
    if (test_name == "remap") run_remap();
    if (test_name == "inject") run_inject();
    if (test_name == "collar") run_collar();
    if (test_name == "live_s12") run_live_s12();
    if (test_name == "live_s15") run_live_s15();
    if (test_name == "live_versions") run_live_versions();
    if (test_name == "live_early") run_live_early();
    if (test_name == "live_random") run_live_random();
    if (test_name == "gap") run_gap();
    if (test_name == "remap_hold") run_remap_hold();
    if (test_name == "absent") run_absent();
    if (test_name == "host_wait") run_host_wait();
    if (!(test_name inside {"math", "all", "fsm", "precheck", "random", "host", "queue_confirm",
                            "queue_kill", "verdict", "deadline", "queue_credit", "remap", "inject",
                            "collar", "live_s12", "live_s15", "live_versions", "live_early", "live_random",
                            "gap", "remap_hold", "absent", "host_wait"})) begin
      fail($sformatf("unknown test %s", test_name));
    end

    repeat (10) @(negedge clk);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
