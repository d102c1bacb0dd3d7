// Stimulus and scoreboard for one tbt_fifo configuration
module tb_fifo_env #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned WIDTH   = 16,
    parameter bit          USE_RAM = 1'b0,
    parameter int unsigned CYCLES  = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic               rst_n;
  logic               push_valid;
  logic               push_ready;
  logic [  WIDTH-1:0] push_data;
  logic               pop_valid;
  logic               pop_ready;
  logic [  WIDTH-1:0] pop_data;
  logic [COUNT_W-1:0] count;

  tbt_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .USE_RAM(USE_RAM)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count)
  );

  string name;

  initial begin
    name = $sformatf("fifo DEPTH=%0d WIDTH=%0d USE_RAM=%0d", DEPTH, WIDTH, USE_RAM);
  end

  // Reference queue
  logic        [WIDTH-1:0] expected      [$];
  int unsigned             pushed;
  int unsigned             popped;
  int unsigned             full_cycles;
  int unsigned             empty_pops;
  int unsigned             stall_cycles;
  int unsigned             hidden_cycles;
  int unsigned             resets;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s: %s at %0t", name, what, $time);
    end
  endtask

  // Push and pop rates in percent, changed per phase
  int unsigned push_rate;
  int unsigned pop_rate;
  bit          hold_push;
  bit          first_cycle;
  bit          offer_refused;

  // Outputs depend on state alone, so we check and drive at the falling edge
  // and apply the transfers of the coming rising edge to the reference at once.
  task automatic check_outputs();
    if (count != COUNT_W'(expected.size())) begin
      fail($sformatf("count %0d, expected %0d", count, expected.size()));
    end
    if (push_ready != (expected.size() < DEPTH && !first_cycle)) begin
      fail($sformatf("push_ready %0b with %0d stored", push_ready, expected.size()));
    end
    if (pop_valid && expected.size() == 0) begin
      fail("pop_valid while empty");
    end
    if (pop_valid && expected.size() != 0 && pop_data !== expected[0]) begin
      fail($sformatf("pop_data %h, expected %h", pop_data, expected[0]));
    end

    // A stored word must show within two cycles
    if (expected.size() != 0 && !pop_valid) begin
      hidden_cycles++;
      if (hidden_cycles > 2) begin
        fail("stored word not presented");
      end
    end else begin
      hidden_cycles = 0;
    end
    first_cycle = 1'b0;
  endtask

  task automatic drive_inputs();
    if (!(offer_refused && hold_push)) begin
      push_valid = $urandom_range(99) < push_rate;
      push_data  = WIDTH'({$urandom, $urandom});
    end
    pop_ready = $urandom_range(99) < pop_rate;
  endtask

  task automatic apply_transfers();
    if (pop_valid && pop_ready) begin
      void'(expected.pop_front());
      popped++;
    end
    if (push_valid && push_ready) begin
      expected.push_back(push_data);
      pushed++;
    end
    offer_refused = push_valid && !push_ready;
    if (expected.size() == DEPTH) full_cycles++;
    if (pop_ready && expected.size() == 0) empty_pops++;
    if (pop_valid && !pop_ready) stall_cycles++;
  endtask

  task automatic run_phase(input int unsigned cycles, input int unsigned push_percent,
                           input int unsigned pop_percent);
    push_rate = push_percent;
    pop_rate  = pop_percent;
    repeat (cycles) begin
      @(negedge clk);
      check_outputs();
      drive_inputs();
      apply_transfers();
    end
  endtask

  // Reset at a random point between the falling and the rising edge. The inputs
  // keep their values, and the reference forgets the transfers it expected.
  task automatic apply_reset(input int unsigned cycles);
    #($urandom_range(1, 1200) * 1ps);
    rst_n = 1'b0;
    expected.delete();
    hidden_cycles = 0;
    #1ps;
    if (count != '0 || pop_valid || push_ready) begin
      fail("outputs not cleared in reset");
    end
    repeat (cycles) @(posedge clk);
    #($urandom_range(1, 1200) * 1ps);
    rst_n = 1'b1;
    first_cycle = 1'b1;
    resets++;
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    pushed = 0;
    popped = 0;
    full_cycles = 0;
    empty_pops = 0;
    stall_cycles = 0;
    hidden_cycles = 0;
    resets = 0;
    hold_push = 1'b1;
    first_cycle = 1'b1;
    offer_refused = 1'b0;
    rst_n = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;

    repeat (3) @(posedge clk);
    #1ns;
    rst_n = 1'b1;

    // Pushes and pops in the first cycle out of reset
    run_phase(4, 100, 100);

    // Fill to full, then drain
    run_phase(DEPTH + 8, 100, 0);
    run_phase(DEPTH + 8, 0, 100);

    // Full with both sides busy, and empty with both sides busy
    run_phase(DEPTH + 8, 100, 0);
    run_phase(64, 100, 100);
    run_phase(DEPTH + 8, 0, 100);
    run_phase(64, 100, 100);

    // Random phases, with resets in the middle of traffic
    for (int phase = 0; phase < 24; phase++) begin
      hold_push = 1'($urandom_range(1));
      run_phase(CYCLES / 24, $urandom_range(100), $urandom_range(100));
      if (phase % 8 == 7) begin
        apply_reset($urandom_range(1, 3));
        run_phase(2, 100, 100);
      end
    end

    if (pushed == 0 || popped == 0 || full_cycles == 0 || empty_pops == 0 || resets == 0) begin
      fail($sformatf(
           "coverage: pushed %0d popped %0d full %0d empty pops %0d resets %0d",
           pushed,
           popped,
           full_cycles,
           empty_pops,
           resets
           ));
    end
    if (errors == 0) begin
      $display("PASS %s: %0d words, %0d full cycles, %0d stalls, %0d resets", name, popped,
               full_cycles, stall_cycles, resets);
    end
    done = 1'b1;
  end

endmodule
