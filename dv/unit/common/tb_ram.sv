// Unit test of the RAM wrappers, whose large arrays use macros when they are on
module tb_ram;

  localparam int unsigned NUM_ENVS = 10;
  localparam int unsigned WATCHDOG_CYCLES = 100000;

  logic                clk;
  logic [NUM_ENVS-1:0] done;
  int                  errors[NUM_ENVS];

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  tb_ram_1rw_env #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_1rw_1x8 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_1rw_env #(
      .DEPTH(48),
      .WIDTH(20)
  ) u_1rw_48x20 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_1rw_env #(
      .DEPTH(600),
      .WIDTH(70)
  ) u_1rw_600x70 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_1rw_env #(
      .DEPTH(1000),
      .WIDTH(300)
  ) u_1rw_1000x300 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_1rw_env #(
      .DEPTH(40),
      .WIDTH(200)
  ) u_1rw_40x200 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_1r1w_env #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_1r1w_1x8 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  tb_ram_1r1w_env #(
      .DEPTH(48),
      .WIDTH(20)
  ) u_1r1w_48x20 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  tb_ram_1r1w_env #(
      .DEPTH(300),
      .WIDTH(100)
  ) u_1r1w_300x100 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  tb_ram_1r1w_env #(
      .DEPTH(64),
      .WIDTH(200)
  ) u_1r1w_64x200 (
      .clk   (clk),
      .done  (done[8]),
      .errors(errors[8])
  );

  tb_ram_1r1w_env #(
      .DEPTH(32),
      .WIDTH(138)
  ) u_1r1w_32x138 (
      .clk   (clk),
      .done  (done[9]),
      .errors(errors[9])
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
      $display("FAIL tb_ram: %0d errors", total);
      $fatal(1, "tb_ram failed");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
