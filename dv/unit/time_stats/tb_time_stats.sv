// Unit testbench of tbt_time_stats; +test=NAME picks the sequence
module tb_time_stats #(
    parameter int unsigned ERR_COUNT_W = 32
);

  import tbt_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned ACCESS_TIMEOUT = 200;
  localparam int unsigned HIST_BINS = 32;

  localparam logic [15:0] TIME_TOD_LO = 16'h0000;
  localparam logic [15:0] TIME_TOD_HI = 16'h0004;
  localparam logic [15:0] TIME_TOD_SET_LO = 16'h0008;
  localparam logic [15:0] TIME_TOD_SET_HI = 16'h000C;
  localparam logic [15:0] TIME_INCR_NS = 16'h0010;
  localparam logic [15:0] TIME_INCR_FRAC = 16'h0014;
  localparam logic [15:0] TIME_CYCLE = 16'h0018;
  localparam logic [15:0] TIME_HIST_CTRL = 16'h0020;
  localparam logic [15:0] TIME_HIST_BASE = 16'h0024;
  localparam logic [15:0] TIME_HIST_COUNT = 16'h0028;
  localparam logic [15:0] TIME_HIST_MIN = 16'h002C;
  localparam logic [15:0] TIME_HIST_MAX = 16'h0030;
  localparam logic [15:0] TIME_HIST_BIN = 16'h0100;
  localparam logic [15:0] TIME_ERR_CTRL = 16'h0040;
  localparam logic [15:0] TIME_ERR_FIRST = 16'h0200;
  localparam logic [15:0] TIME_ERR_RISK_FAIL = 16'h0248;
  localparam logic [15:0] TIME_ERR_CHANNEL_MISMATCH = 16'h0274;

  // Counters in register order
  localparam int unsigned ERR_FCS_A = 0;
  localparam int unsigned ERR_HEADER_A = 1;
  localparam int unsigned ERR_RUNT_A = 2;
  localparam int unsigned ERR_LENGTH_A = 3;
  localparam int unsigned ERR_FCS_B = 4;
  localparam int unsigned ERR_HEADER_B = 5;
  localparam int unsigned ERR_RUNT_B = 6;
  localparam int unsigned ERR_LENGTH_B = 7;
  localparam int unsigned ERR_DUPLICATE_A = 8;
  localparam int unsigned ERR_DUPLICATE_B = 9;
  localparam int unsigned ERR_GAP = 10;
  localparam int unsigned ERR_STALE = 11;
  localparam int unsigned ERR_PARITY = 12;
  localparam int unsigned ERR_CROSSED = 13;
  localparam int unsigned ERR_BAND = 14;
  localparam int unsigned ERR_ABORT = 15;
  localparam int unsigned ERR_UNVERIFIED = 16;
  localparam int unsigned ERR_EVT_DROP = 17;
  localparam int unsigned ERR_CHANNEL_MISMATCH = (TIME_ERR_CHANNEL_MISMATCH - TIME_ERR_FIRST) / 4;
  localparam int unsigned NUM_ERR = ERR_CHANNEL_MISMATCH + 1;
  localparam int unsigned EVT_DROP_W = EVT_DROP_SUM_W;
  localparam int unsigned EVT_DROP_MAX = NUM_EVT_SOURCES * 15 + 1;

  localparam logic [7:0] INCR_NS_DEFAULT = 8'd2;
  localparam logic [31:0] INCR_FRAC_DEFAULT = 32'h8F5C_28F6;

  logic                             clk;
  logic                             rst_n;
  tbt_host_req_t                    host_req;
  tbt_host_rsp_t                    host_rsp;
  logic                             ord_time_sample_valid;
  logic            [   STAMP_W-1:0] ord_time_sample_cycles;
  logic            [    TIME_W-1:0] time_all_tod;
  logic            [   STAMP_W-1:0] time_all_cycle;
  tbt_rx_verdict_t                  mac_time_verdict_a;
  tbt_rx_verdict_t                  mac_time_verdict_b;
  tbt_arb_stat_t                    arb_time_stat;
  tbt_book_stat_t                   book_time_stat;
  logic            [ NUM_LANES-1:0] lane_time_parity;
  tbt_risk_stat_t                   risk_time_stat;
  tbt_order_stat_t                  ord_time_stat;
  logic            [EVT_DROP_W-1:0] ctrl_time_evt_drop;

  longint                           cycle = 0;
  int                               errors;
  int                               checks;
  string                            test_name;

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  tbt_time_stats #(
      .ERR_COUNT_W(ERR_COUNT_W)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_req              (host_req),
      .host_rsp              (host_rsp),
      .ord_time_sample_valid (ord_time_sample_valid),
      .ord_time_sample_cycles(ord_time_sample_cycles),
      .mac_time_verdict_a    (mac_time_verdict_a),
      .mac_time_verdict_b    (mac_time_verdict_b),
      .arb_time_stat         (arb_time_stat),
      .book_time_stat        (book_time_stat),
      .lane_time_parity      (lane_time_parity),
      .risk_time_stat        (risk_time_stat),
      .ord_time_stat         (ord_time_stat),
      .ctrl_time_evt_drop    (ctrl_time_evt_drop),
      .time_all_tod          (time_all_tod),
      .time_all_cycle        (time_all_cycle)
  );

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
  endtask

  task automatic expect_eq(input string what, input logic [63:0] seen, input logic [63:0] want);
    checks++;
    if (seen !== want) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, want));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Host port, with the cycles of the request and of the answer

  longint request_cycle;
  longint answer_cycle;
  logic [63:0] tod_at_request;
  logic [63:0] tod_at_answer;
  logic [15:0] stamp_at_request;
  logic [15:0] stamp_at_answer;

  task automatic host_access(input bit write, input logic [15:0] offset, input logic [31:0] data,
                             output logic [31:0] rdata, output logic error);
    int waited;
    host_req.valid <= 1'b1;
    host_req.write <= write;
    host_req.addr  <= offset;
    host_req.wdata <= write ? data : $urandom();
    waited = 0;
    @(posedge clk);
    request_cycle = cycle;
    tod_at_request = time_all_tod;
    stamp_at_request = time_all_cycle;
    while (!host_rsp.ready && waited < ACCESS_TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    answer_cycle = cycle;
    tod_at_answer = time_all_tod;
    stamp_at_answer = time_all_cycle;
    rdata = host_rsp.rdata;
    error = host_rsp.error;
    host_req <= '0;
    if (waited >= ACCESS_TIMEOUT) fail($sformatf("access at 0x%04h not answered", offset));
    // The request drops for at least one cycle between accesses
    if ($urandom_range(1, 0)) wait_cycles($urandom_range(3, 1));
    else @(posedge clk);
  endtask

  task automatic host_write(input logic [15:0] offset, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    host_access(1'b1, offset, data, rdata, error);
    expect_eq($sformatf("error of write 0x%04h", offset), 64'(error), 0);
  endtask

  task automatic host_read(input logic [15:0] offset, output logic [31:0] data);
    logic error;
    host_access(1'b0, offset, '0, data, error);
    expect_eq($sformatf("error of read 0x%04h", offset), 64'(error), 0);
  endtask

  task automatic read_check(input logic [15:0] offset, input logic [31:0] want);
    logic [31:0] data;
    host_read(offset, data);
    expect_eq($sformatf("read 0x%04h", offset), 64'(data), 64'(want));
  endtask

  // ---------------------------------------------------------------------------
  // Time of day model: ns advances by the increment plus the carry of the previous cycle

  logic   [63:0] model_ns;
  logic   [31:0] model_frac;
  logic          model_carry;
  logic   [ 7:0] model_incr_ns;
  logic   [31:0] model_incr_frac;
  bit            model_on;
  longint        tod_checks;

  function automatic void model_step();
    logic [32:0] frac_sum;
    frac_sum = {1'b0, model_frac} + {1'b0, model_incr_frac};
    model_ns = model_ns + 64'(model_incr_ns) + 64'(model_carry);
    model_frac = frac_sum[31:0];
    model_carry = frac_sum[32];
  endfunction

  // Starts from the state of the cycle that ended at this edge
  function automatic void model_start(input logic [63:0] ns, input logic [7:0] incr_ns,
                                      input logic [31:0] incr_frac);
    model_ns = ns;
    model_frac = '0;
    model_carry = 1'b0;
    model_incr_ns = incr_ns;
    model_incr_frac = incr_frac;
    model_step();
    model_on = 1'b1;
  endfunction

  // Compared in the middle of the cycle, away from the edges that the tests wait on
  always @(negedge clk) begin
    if (!rst_n) begin
      model_on = 1'b0;
    end else if (model_on) begin
      tod_checks++;
      if (time_all_tod !== model_ns) begin
        fail($sformatf("time of day %0d, expected %0d", time_all_tod, model_ns));
        model_on = 1'b0;
      end
      model_step();
    end
  end

  // The load shows the loaded value in its first cycle, with the fraction and carry cleared
  bit            watch_on;
  bit            watch_found;
  logic   [63:0] watch_value;
  longint        watch_cycle;

  always @(negedge clk) begin
    if (watch_on && !watch_found && time_all_tod === watch_value) begin
      watch_found = 1'b1;
      watch_cycle = cycle;
    end
  end

  // Loads the time of day and follows it exactly from the cycle of the load
  task automatic set_and_follow(input logic [63:0] value, input logic [7:0] incr_ns,
                                input logic [31:0] incr_frac, input bit hi_twice);
    model_on = 1'b0;
    // A first load far from the value, so that only the last write can show it
    if (hi_twice) begin
      host_write(TIME_TOD_SET_LO, value[31:0] ^ 32'h8000_0000);
      host_write(TIME_TOD_SET_HI, value[63:32]);
    end
    host_write(TIME_TOD_SET_LO, value[31:0]);
    watch_value = value;
    watch_found = 1'b0;
    watch_on = 1'b1;
    host_write(TIME_TOD_SET_HI, value[63:32]);
    wait_cycles(2);
    watch_on = 1'b0;
    checks++;
    if (!watch_found) begin
      fail($sformatf(
           "time of day never showed the loaded 0x%016h (now 0x%016h, upper half of the load 0x%08h)",
           value,
           time_all_tod,
           value[63:32]
           ));
      return;
    end
    model_ns = value;
    model_frac = '0;
    model_carry = 1'b0;
    model_incr_ns = incr_ns;
    model_incr_frac = incr_frac;
    // From the load cycle to the cycle that ended at this edge, then one more for the next
    for (longint step = watch_cycle; step <= cycle; step++) model_step();
    model_on = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_reset_values();
    read_check(TIME_TOD_SET_LO, 32'h0);
    read_check(TIME_TOD_SET_HI, 32'h0);
    read_check(TIME_INCR_NS, 32'h2);
    read_check(TIME_INCR_FRAC, 32'h8F5C_28F6);
    read_check(TIME_HIST_CTRL, 32'h1);
    read_check(TIME_HIST_BASE, 32'h14);
    read_check(TIME_HIST_COUNT, 32'h0);
    read_check(TIME_HIST_MIN, 32'h0000_FFFF);
    read_check(TIME_HIST_MAX, 32'h0);
    for (int bin = 0; bin < HIST_BINS; bin++) read_check(TIME_HIST_BIN + 16'(4 * bin), 32'h0);
    read_check(TIME_ERR_CTRL, 32'h0);
    for (int index = 0; index < NUM_ERR; index++) begin
      read_check(TIME_ERR_FIRST + 16'(4 * index), 32'h0);
    end
  endtask

  // From reset with the default increment: the time of day is zero in the first cycle after reset
  task automatic test_tod_default(input int rounds);
    logic [63:0] expected;
    expect_eq("time of day in the first cycle after reset", time_all_tod, 0);
    model_start(64'd0, INCR_NS_DEFAULT, INCR_FRAC_DEFAULT);
    wait_cycles(rounds);
    // After n cycles exactly floor(n * 2.56) ns, less one while a carry is still on its way
    expected = (64'(rounds) * 64'h2_8F5C_28F6) >> 32;
    checks++;
    if (time_all_tod != expected && time_all_tod != expected - 1) begin
      fail($sformatf(
           "time of day %0d after %0d cycles, expected %0d", time_all_tod, rounds, expected));
    end
    read_check(TIME_INCR_NS, 32'h2);
    read_check(TIME_INCR_FRAC, 32'h8F5C_28F6);
  endtask

  task automatic test_tod_trim(input int rounds);
    for (int round = 0; round < 6; round++) begin
      logic [ 7:0] incr_ns;
      logic [31:0] incr_frac;
      logic [63:0] value;
      model_on = 1'b0;
      case (round)
        0: begin
          incr_ns   = 8'd2;
          incr_frac = 32'h8F5C_28F7;
        end
        1: begin
          incr_ns   = 8'd2;
          incr_frac = 32'h8F5C_28F5;
        end
        2: begin
          incr_ns   = 8'd0;
          incr_frac = 32'hFFFF_FFFF;
        end
        3: begin
          incr_ns   = 8'd255;
          incr_frac = 32'h0;
        end
        default: begin
          incr_ns   = 8'($urandom_range(4, 1));
          incr_frac = $urandom();
        end
      endcase
      host_write(TIME_INCR_NS, 32'(incr_ns));
      host_write(TIME_INCR_FRAC, incr_frac);
      read_check(TIME_INCR_NS, 32'(incr_ns));
      read_check(TIME_INCR_FRAC, incr_frac);
      value = {$urandom(), $urandom()} >> $urandom_range(40, 1);
      set_and_follow(value, incr_ns, incr_frac, 1'b1);
      wait_cycles(rounds);
    end
    if (tod_checks < 6 * rounds) fail($sformatf("only %0d time of day checks", tod_checks));
  endtask

  // One write of TOD_SET_HI loads both halves, whatever the upper half held before
  task automatic test_tod_set(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      logic [63:0] value;
      value = {$urandom(), $urandom()};
      set_and_follow(value, INCR_NS_DEFAULT, INCR_FRAC_DEFAULT, 1'b0);
      wait_cycles($urandom_range(50, 1));
      read_check(TIME_TOD_SET_LO, value[31:0]);
      read_check(TIME_TOD_SET_HI, value[63:32]);
    end
    if (tod_checks < rounds) fail($sformatf("only %0d time of day checks", tod_checks));
  endtask

  // TOD_LO then TOD_HI give one value of the count, across the carry into the upper half
  task automatic test_tod_read(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] low;
      logic [31:0] high;
      logic [63:0] low_request;
      logic [63:0] low_answer;
      if (round % 20 == 0) begin
        set_and_follow({$urandom(), 32'hFFFF_FF00 + 32'($urandom_range(200, 0))}, INCR_NS_DEFAULT,
                       INCR_FRAC_DEFAULT, 1'b1);
      end
      host_read(TIME_TOD_LO, low);
      low_request = tod_at_request;
      low_answer  = tod_at_answer;
      wait_cycles($urandom_range(30, 0));
      host_read(TIME_TOD_HI, high);
      checks++;
      if ({high, low} < low_request || {high, low} > low_answer) begin
        fail($sformatf(
             "TOD read 0x%08h_%08h outside 0x%0h .. 0x%0h", high, low, low_request, low_answer));
      end
    end
  endtask

  task automatic test_cycle(input int rounds);
    logic [15:0] last;
    last = time_all_cycle;
    for (int index = 0; index < 70000; index++) begin
      @(posedge clk);
      if (time_all_cycle !== last + 16'd1) begin
        fail($sformatf("cycle counter %0d after %0d", time_all_cycle, last));
        break;
      end
      last = time_all_cycle;
    end
    checks++;
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] data;
      host_read(TIME_CYCLE, data);
      checks++;
      if (data[31:16] != 0 || 16'(data - 32'(stamp_at_request)) > 16'(stamp_at_answer - stamp_at_request)) begin
        fail($sformatf("TIME_CYCLE %0d outside %0d .. %0d", data, stamp_at_request, stamp_at_answer
             ));
      end
    end
  endtask

  // Histogram model
  int unsigned bin_count[HIST_BINS];
  int unsigned count;
  int unsigned smallest;
  int unsigned largest;
  int unsigned base;
  bit          enabled;

  function automatic void model_clear();
    foreach (bin_count[bin]) bin_count[bin] = 0;
    count = 0;
    smallest = 32'hFFFF;
    largest = 0;
  endfunction

  function automatic void model_sample(input int unsigned latency);
    int unsigned bin;
    if (!enabled) return;
    if (latency < base) bin = 0;
    else if (latency - base >= HIST_BINS - 1) bin = HIST_BINS - 1;
    else bin = latency - base;
    bin_count[bin]++;
    count++;
    if (latency < smallest) smallest = latency;
    if (latency > largest) largest = latency;
  endfunction

  task automatic check_histogram();
    read_check(TIME_HIST_COUNT, count);
    read_check(TIME_HIST_MIN, smallest);
    read_check(TIME_HIST_MAX, largest);
    for (int bin = 0; bin < HIST_BINS; bin++)
      read_check(TIME_HIST_BIN + 16'(4 * bin), bin_count[bin]);
  endtask

  task automatic send_samples(input int number, input int spread);
    for (int index = 0; index < number; index++) begin
      int unsigned latency;
      case ($urandom_range(
          9, 0
      ))
        0: latency = $urandom_range(base, 0);
        1: latency = $urandom_range(16'hFFFF, 0);
        2: latency = base + HIST_BINS - 1 + $urandom_range(2, 0);
        3: latency = base + HIST_BINS - 2;
        default: latency = base + $urandom_range(spread, 0);
      endcase
      latency = latency & 16'hFFFF;
      ord_time_sample_valid  <= 1'b1;
      ord_time_sample_cycles <= 16'(latency);
      model_sample(latency);
      @(posedge clk);
      if ($urandom_range(3, 0) == 0) begin
        ord_time_sample_valid  <= 1'b0;
        ord_time_sample_cycles <= 16'($urandom());
        wait_cycles($urandom_range(3, 1));
      end
    end
    ord_time_sample_valid <= 1'b0;
    wait_cycles(4);
  endtask

  task automatic test_histogram(input int rounds);
    enabled = 1'b1;
    base = 20;
    model_clear();
    // Directed: both edges of every bin at the default base
    for (int latency = 0; latency < 60; latency++) begin
      ord_time_sample_valid  <= 1'b1;
      ord_time_sample_cycles <= 16'(latency);
      model_sample(latency);
      @(posedge clk);
    end
    ord_time_sample_valid <= 1'b0;
    wait_cycles(4);
    check_histogram();

    for (int round = 0; round < rounds; round++) begin
      case ($urandom_range(
          4, 0
      ))
        0: begin
          base = $urandom_range(16'hFFFF, 0);
          host_write(TIME_HIST_BASE, base);
          read_check(TIME_HIST_BASE, base);
        end
        1: begin
          enabled = $urandom_range(1, 0);
          host_write(TIME_HIST_CTRL, 32'(enabled));
          read_check(TIME_HIST_CTRL, 32'(enabled));
        end
        2: begin
          host_write(TIME_HIST_CTRL, {30'd0, 1'b1, enabled});
          model_clear();
          read_check(TIME_HIST_CTRL, 32'(enabled));
        end
        default: begin
          base = $urandom_range(40, 0);
          host_write(TIME_HIST_BASE, base);
        end
      endcase
      send_samples($urandom_range(80, 1), 40);
      check_histogram();
    end
  endtask

  task automatic test_reset_mid(input int rounds);
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] data;
      model_on = 1'b0;
      host_write(TIME_HIST_BASE, 32'd3);
      host_write(TIME_INCR_NS, 32'd7);
      fork
        begin
          fork
            begin
              ord_time_sample_valid  <= 1'b1;
              ord_time_sample_cycles <= 16'd5;
              host_write(TIME_TOD_SET_HI, $urandom());
            end
            wait_cycles($urandom_range(3, 0));
          join_any
          disable fork;
        end
      join
      rst_n <= 1'b0;
      host_req <= '0;
      ord_time_sample_valid <= 1'b0;
      wait_cycles($urandom_range(3, 1));
      rst_n <= 1'b1;
      // An access in the first cycle after reset
      fork
        host_read(TIME_HIST_BASE, data);
        begin
          @(posedge clk);
          expect_eq("time of day in the first cycle after reset", time_all_tod, 0);
          model_start(64'd0, INCR_NS_DEFAULT, INCR_FRAC_DEFAULT);
        end
      join
      expect_eq("TIME_HIST_BASE after reset", 64'(data), 64'h14);
      test_reset_values();
      wait_cycles(20);
    end
  endtask


  // ---------------------------------------------------------------------------
  // Error counters. The model takes the inputs at each edge, adds them one edge later and
  // copies or clears at the edge where the control write is taken.

  longint unsigned err_count     [NUM_ERR];
  longint unsigned err_snapshot  [NUM_ERR];
  longint unsigned err_pending   [NUM_ERR];
  longint unsigned err_total     [NUM_ERR];
  bit              err_traffic;
  int              err_density;
  longint          err_snapshots;
  longint          err_clears;
  longint          err_saturated;

  function automatic longint unsigned err_limit();
    return (longint'(1) << ERR_COUNT_W) - 1;
  endfunction

  function automatic void err_model_reset();
    foreach (err_count[i]) begin
      err_count[i] = 0;
      err_snapshot[i] = 0;
      err_pending[i] = 0;
    end
  endfunction

  // Increments of one sampled cycle, from the table of counters and sources
  function automatic void err_increments(output longint unsigned inc[NUM_ERR]);
    tbt_rx_verdict_t verdict[2];
    verdict[0] = mac_time_verdict_a;
    verdict[1] = mac_time_verdict_b;
    foreach (inc[i]) inc[i] = 0;
    for (int l = 0; l < 2; l++) begin
      if (verdict[l].valid) begin
        inc[ERR_FCS_A+4*l] = verdict[l].reason.fcs | verdict[l].reason.xgmii_error;
        inc[ERR_HEADER_A+4*l] = verdict[l].reason.ip_checksum | verdict[l].reason.ip_header;
        inc[ERR_RUNT_A+4*l] = verdict[l].reason.runt;
        inc[ERR_LENGTH_A+4*l] = verdict[l].reason.udp_length | verdict[l].reason.oversize
            | verdict[l].reason.truncated;
      end
    end
    inc[ERR_DUPLICATE_A] = arb_time_stat.duplicate[0];
    inc[ERR_DUPLICATE_B] = arb_time_stat.duplicate[1];
    inc[ERR_GAP] = arb_time_stat.gap;
    inc[ERR_STALE] = arb_time_stat.stale;
    inc[ERR_PARITY] = book_time_stat.parity + risk_time_stat.parity + ord_time_stat.parity;
    for (int lane = 0; lane < NUM_LANES; lane++) inc[ERR_PARITY] += lane_time_parity[lane];
    inc[ERR_CROSSED] = book_time_stat.crossed;
    inc[ERR_BAND] = book_time_stat.band;
    inc[ERR_CHANNEL_MISMATCH] = book_time_stat.foreign;
    inc[ERR_ABORT] = ord_time_stat.aborted;
    inc[ERR_UNVERIFIED] = ord_time_stat.unverified;
    inc[ERR_EVT_DROP] = ctrl_time_evt_drop;
    for (int r = 0; r < NUM_RISK_REASONS; r++) inc[ERR_EVT_DROP+1+r] = risk_time_stat.fails[r];
  endfunction

  always @(posedge clk) begin
    longint unsigned inc[NUM_ERR];
    bit control;
    if (!rst_n) begin
      err_model_reset();
    end else begin
      control = host_req.valid && host_req.write && !host_rsp.ready
          && (host_req.addr == TIME_ERR_CTRL);
      if (control && host_req.wdata[0]) begin
        err_snapshot = err_count;
        err_snapshots++;
      end
      if (control && host_req.wdata[1]) err_clears++;
      foreach (err_count[i]) begin
        if (control && host_req.wdata[1]) begin
          err_count[i] = (err_pending[i] > err_limit()) ? err_limit() : err_pending[i];
        end else if (err_count[i] + err_pending[i] > err_limit()) err_count[i] = err_limit();
        else err_count[i] += err_pending[i];
        if (err_count[i] == err_limit()) err_saturated++;
      end
      err_increments(inc);
      foreach (inc[i]) begin
        err_pending[i] = inc[i];
        err_total[i] += inc[i];
      end
    end
  end

  // Random reports from every unit, at a density of err_density in 16
  task automatic err_drive_cycle();
    tbt_rx_verdict_t verdict;
    tbt_risk_stat_t  risk;
    for (int l = 0; l < 2; l++) begin
      verdict = '0;
      if ($urandom_range(15, 0) < err_density) begin
        verdict.valid = 1'b1;
        verdict.reason = ($urandom_range(1, 0) == 0) ? 8'(1 << $urandom_range(7, 0)) : 8'($urandom);
        verdict.good = (verdict.reason == '0);
      end
      if (l == 0) mac_time_verdict_a <= verdict;
      else mac_time_verdict_b <= verdict;
    end
    risk = '0;
    for (int r = 0; r < NUM_RISK_REASONS; r++) begin
      if ($urandom_range(15, 0) < err_density) risk.fails[r] = 3'($urandom_range(NUM_LANES, 0));
    end
    risk.parity = ($urandom_range(15, 0) < err_density);
    risk_time_stat <= risk;
    arb_time_stat <= ($urandom_range(15, 0) < err_density) ? 4'($urandom) : '0;
    book_time_stat <= ($urandom_range(15, 0) < err_density) ? 4'($urandom) : '0;
    lane_time_parity <= ($urandom_range(15, 0) < err_density) ? NUM_LANES'($urandom) : '0;
    ord_time_stat <= ($urandom_range(15, 0) < err_density) ? 3'($urandom) : '0;
    ctrl_time_evt_drop <= ($urandom_range(15, 0) < err_density) ?
        EVT_DROP_W'($urandom_range(EVT_DROP_MAX, 0)) : '0;
    @(posedge clk);
  endtask

  task automatic err_drive_idle();
    mac_time_verdict_a <= '0;
    mac_time_verdict_b <= '0;
    arb_time_stat <= '0;
    book_time_stat <= '0;
    lane_time_parity <= '0;
    risk_time_stat <= '0;
    ord_time_stat <= '0;
    ctrl_time_evt_drop <= '0;
  endtask

  task automatic err_check_snapshot();
    logic [31:0] data;
    for (int index = 0; index < NUM_ERR; index++) begin
      host_read(TIME_ERR_FIRST + 16'(4 * index), data);
      expect_eq($sformatf("error counter %0d", index), 64'(data), err_snapshot[index]);
    end
  endtask

  // Snapshots and clears while every unit reports, read back against the model
  task automatic test_err_counters(input int rounds);
    err_density = 4;
    err_traffic = 1'b1;
    fork
      while (err_traffic) err_drive_cycle();
    join_none
    for (int round = 0; round < rounds; round++) begin
      wait_cycles($urandom_range(200, 1));
      if (round % 8 == 7) err_density = $urandom_range(16, 0);
      case ($urandom_range(
          5, 0
      ))
        0: host_write(TIME_ERR_CTRL, 32'h2);
        1, 2: host_write(TIME_ERR_CTRL, 32'h3);
        3: host_write(TIME_ERR_CTRL, {$urandom, 2'b00});
        default: host_write(TIME_ERR_CTRL, 32'h1);
      endcase
      err_check_snapshot();
    end
    err_traffic = 1'b0;
    @(posedge clk);
    err_drive_idle();
    wait_cycles(4);

    // Every error once: snapshot-and-clear pairs lose nothing and count nothing twice
    host_write(TIME_ERR_CTRL, 32'h3);
    err_check_snapshot();
    if (err_snapshots < rounds / 2) fail($sformatf("only %0d snapshots", err_snapshots));
    if (ERR_COUNT_W < 32 && err_saturated == 0) fail("no counter reached saturation");
  endtask

  // Dropped tokens of another channel alone, in bursts, with snapshots and clears
  task automatic test_channel_mismatch(input int rounds);
    tbt_book_stat_t foreign;
    longint unsigned expected;
    logic [31:0] data;
    foreign = '0;
    foreign.foreign = 1'b1;
    expected = 0;
    for (int round = 0; round < rounds; round++) begin
      int pulses;
      // Set at the falling edge, so that single and back-to-back pulses are each seen once
      pulses = 0;
      repeat ($urandom_range(40, 1)) begin
        @(negedge clk);
        book_time_stat = $urandom_range(1, 0) ? foreign : '0;
        pulses += book_time_stat.foreign;
      end
      @(negedge clk);
      book_time_stat = '0;
      expected += pulses;
      wait_cycles(2);
      if (round % 3 == 2) begin
        // Pulses in the cycle of the clear stay counted after it
        @(negedge clk);
        book_time_stat = foreign;
        host_write(TIME_ERR_CTRL, 32'h3);
        @(negedge clk);
        book_time_stat = '0;
        expected = 0;
      end else begin
        host_write(TIME_ERR_CTRL, 32'h1);
      end
      host_read(TIME_ERR_CHANNEL_MISMATCH, data);
      expect_eq("channel mismatch snapshot", 64'(data), err_snapshot[ERR_CHANNEL_MISMATCH]);
      if (round % 3 != 2) expect_eq("channel mismatch count", 64'(data), expected);
      expected = err_count[ERR_CHANNEL_MISMATCH] + err_pending[ERR_CHANNEL_MISMATCH];
      host_read(TIME_ERR_FIRST + 16'(4 * ERR_BAND), data);
      expect_eq("band count beside the mismatches", 64'(data), 0);
    end
    wait_cycles(4);
    host_write(TIME_ERR_CTRL, 32'h1);
    err_check_snapshot();
  endtask

  function automatic longint unsigned err_saturate(input longint unsigned count);
    return (count > err_limit()) ? err_limit() : count;
  endfunction

  // Drop counts above 15 in one cycle, each added whole to TIME_ERR_EVT_DROP
  task automatic test_err_evt_drop(input int rounds);
    longint unsigned expected;
    logic [31:0] data;
    int count;
    expected = 0;
    for (int round = 0; round < rounds; round++) begin
      repeat ($urandom_range(8, 1)) begin
        @(negedge clk);
        case ($urandom_range(3, 0))
          0: count = EVT_DROP_MAX;
          1: count = 25;
          default: count = $urandom_range(EVT_DROP_MAX, 16);
        endcase
        ctrl_time_evt_drop = EVT_DROP_W'(count);
        expected += longint'(count);
      end
      @(negedge clk);
      ctrl_time_evt_drop = '0;
      wait_cycles(2);
      if (round % 4 == 3) begin
        // A count on the port in the cycle of the clear is counted after it
        @(negedge clk);
        fork
          host_write(TIME_ERR_CTRL, 32'h3);
          begin
            ctrl_time_evt_drop = EVT_DROP_W'(EVT_DROP_MAX);
            @(negedge clk);
            ctrl_time_evt_drop = '0;
          end
        join
        host_read(TIME_ERR_FIRST + 16'(4 * ERR_EVT_DROP), data);
        expect_eq("TIME_ERR_EVT_DROP at the clear", 64'(data), err_saturate(expected));
        expected = EVT_DROP_MAX;
      end else begin
        host_write(TIME_ERR_CTRL, 32'h1);
        host_read(TIME_ERR_FIRST + 16'(4 * ERR_EVT_DROP), data);
        expect_eq("TIME_ERR_EVT_DROP", 64'(data), err_saturate(expected));
      end
      expect_eq("TIME_ERR_EVT_DROP against the model", 64'(data), err_snapshot[ERR_EVT_DROP]);
    end
    wait_cycles(4);
    host_write(TIME_ERR_CTRL, 32'h1);
    err_check_snapshot();
  endtask

  // Offsets around the counters
  task automatic test_err_offsets();
    logic [31:0] data;
    logic error;
    host_access(1'b0, TIME_ERR_FIRST + 16'(4 * NUM_ERR) - 16'd4, '0, data, error);
    expect_eq("error of the last counter", 64'(error), 0);
    host_access(1'b0, TIME_ERR_FIRST + 16'(4 * NUM_ERR), '0, data, error);
    expect_eq("error past the last counter", 64'(error), 1);
    host_access(1'b0, TIME_ERR_FIRST - 16'd4, '0, data, error);
    expect_eq("error below the first counter", 64'(error), 1);
    host_access(1'b1, TIME_ERR_FIRST, 32'h1234, data, error);
    expect_eq("write of a snapshot register leaves it", 64'(error), 0);
    read_check(TIME_ERR_FIRST, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Run

  initial begin
    int rounds;
    errors = 0;
    checks = 0;
    tod_checks = 0;
    model_on = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tod_default";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
    // Reset falls after time zero, so the asynchronous reset sees an edge
    rst_n = 1'b1;
    host_req = '0;
    ord_time_sample_valid = 1'b0;
    ord_time_sample_cycles = '0;
    mac_time_verdict_a = '0;
    mac_time_verdict_b = '0;
    arb_time_stat = '0;
    book_time_stat = '0;
    lane_time_parity = '0;
    risk_time_stat = '0;
    ord_time_stat = '0;
    ctrl_time_evt_drop = '0;
    #1ns;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "reset_values": begin
        model_start(64'd0, INCR_NS_DEFAULT, INCR_FRAC_DEFAULT);
        test_reset_values();
      end
      "tod_default": test_tod_default(rounds);
      "tod_trim": test_tod_trim(rounds);
      "tod_read": test_tod_read(rounds);
      "tod_set": test_tod_set(rounds);
      "cycle": test_cycle(rounds);
      "histogram": test_histogram(rounds);
      "reset_mid": test_reset_mid(rounds);
      "err_counters": test_err_counters(rounds);
      "err_offsets": test_err_offsets();
      "channel_mismatch": test_channel_mismatch(rounds);
      "err_evt_drop": test_err_evt_drop(rounds);
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_cycles(10);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s: %0d checks, %0d time of day cycles", test_name, checks, tod_checks);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL %s: %0d errors in %0d checks", test_name, errors, checks);
    end
  end

  initial begin
    wait (cycle >= WATCHDOG_CYCLES);
    $fatal(1, "FAIL %s: watchdog after %0d cycles", test_name, WATCHDOG_CYCLES);
  end

endmodule

// The same bench with 6-bit error counters, so that they saturate within a test
module tb_time_stats_narrow;
  tb_time_stats #(.ERR_COUNT_W(6)) tb ();
endmodule
