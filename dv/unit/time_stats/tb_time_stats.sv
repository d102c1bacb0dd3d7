// Unit testbench of tbt_time_stats; +test=NAME picks the sequence
module tb_time_stats;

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

  localparam logic [7:0] INCR_NS_DEFAULT = 8'd2;
  localparam logic [31:0] INCR_FRAC_DEFAULT = 32'h8F5C_28F6;

  logic                        clk;
  logic                        rst_n;
  tbt_host_req_t               host_req;
  tbt_host_rsp_t               host_rsp;
  logic                        ord_time_sample_valid;
  logic          [STAMP_W-1:0] ord_time_sample_cycles;
  logic          [ TIME_W-1:0] time_all_tod;
  logic          [STAMP_W-1:0] time_all_cycle;

  longint                      cycle = 0;
  int                          errors;
  int                          checks;
  string                       test_name;

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  tbt_time_stats dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_req              (host_req),
      .host_rsp              (host_rsp),
      .ord_time_sample_valid (ord_time_sample_valid),
      .ord_time_sample_cycles(ord_time_sample_cycles),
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
