// Unit test of tbt_fifo in both storage forms and at several depths
module tb_fifo;

  localparam int unsigned NUM_ENVS = 7;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic                clk;
  logic [NUM_ENVS-1:0] done;
  int                  errors[NUM_ENVS];

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  // Configurations
  tb_fifo_env #(
      .DEPTH  (1),
      .WIDTH  (8),
      .USE_RAM(1'b0)
  ) u_flop_1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_fifo_env #(
      .DEPTH  (4),
      .WIDTH  (16),
      .USE_RAM(1'b0)
  ) u_flop_4 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_fifo_env #(
      .DEPTH  (5),
      .WIDTH  (33),
      .USE_RAM(1'b0)
  ) u_flop_5 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_fifo_env #(
      .DEPTH  (2),
      .WIDTH  (8),
      .USE_RAM(1'b1)
  ) u_ram_2 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_fifo_env #(
      .DEPTH  (16),
      .WIDTH  (32),
      .USE_RAM(1'b1)
  ) u_ram_16 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_fifo_env #(
      .DEPTH  (37),
      .WIDTH  (20),
      .USE_RAM(1'b1)
  ) u_ram_37 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // Over 4,096 bits, so this one is built from macros when they are on
  tb_fifo_env #(
      .DEPTH  (300),
      .WIDTH  (40),
      .USE_RAM(1'b1)
  ) u_ram_300 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: %0d cycles, done %b", WATCHDOG_CYCLES, done);
    $fatal(1, "watchdog expired");
  end

  initial begin
    int total;

    wait (done == '1);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $display("FAIL tb_fifo: %0d errors", total);
      $fatal(1, "tb_fifo failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
