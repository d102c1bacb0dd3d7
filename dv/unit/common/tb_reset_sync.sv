// Unit test of tbt_reset_sync with two and three stages
module tb_reset_sync;

  localparam int unsigned TRIALS = 400;
  localparam int unsigned WATCHDOG_CYCLES = 50000;

  logic clk;
  logic rst_n;
  logic rst_sync_2_n;
  logic rst_sync_3_n;
  int   errors;

  initial begin
    clk = 1'b0;
    forever #1.28ns clk = !clk;
  end

  tbt_reset_sync #(
      .STAGES(2)
  ) u_sync_2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_out_n(rst_sync_2_n)
  );

  tbt_reset_sync #(
      .STAGES(3)
  ) u_sync_3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_out_n(rst_sync_3_n)
  );

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL reset_sync: %s at %0t", what, $time);
    end
  endtask

  // Rising edges seen since the release, counted on the edge itself
  int unsigned edges_since_release;
  int unsigned release_edge_2;
  int unsigned release_edge_3;

  always @(posedge clk) begin
    edges_since_release <= edges_since_release + 1;
  end

  always @(posedge rst_sync_2_n) begin
    release_edge_2 = edges_since_release;
  end

  always @(posedge rst_sync_3_n) begin
    release_edge_3 = edges_since_release;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL watchdog: %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "watchdog expired");
  end

  initial begin
    errors = 0;
    edges_since_release = 0;
    rst_n = 1'b0;

    for (int trial = 0; trial < TRIALS; trial++) begin
      // Assert at a random point, also in the middle of a release
      #($urandom_range(1, 2559) * 1ps);
      rst_n = 1'b0;
      #1ps;
      if (rst_sync_2_n !== 1'b0 || rst_sync_3_n !== 1'b0) begin
        fail("output not asserted at once");
      end

      // Hold for a few cycles, then release away from the clock edge
      repeat ($urandom_range(1, 4)) @(posedge clk);
      #($urandom_range(100, 2400) * 1ps);
      if (rst_sync_2_n !== 1'b0 || rst_sync_3_n !== 1'b0) begin
        fail("output released during reset");
      end
      rst_n = 1'b1;
      edges_since_release = 0;
      release_edge_2 = 0;
      release_edge_3 = 0;

      // Every other trial cuts the release short
      if (trial % 2 == 0) begin
        repeat (4) @(posedge clk);
        #1ps;
        if (release_edge_2 != 2 || release_edge_3 != 3) begin
          fail($sformatf(
               "released on edges %0d and %0d, expected 2 and 3", release_edge_2, release_edge_3));
        end
        if (rst_sync_2_n !== 1'b1 || rst_sync_3_n !== 1'b1) begin
          fail("output not released");
        end
      end else begin
        repeat ($urandom_range(0, 2)) @(posedge clk);
      end
    end

    if (errors != 0) begin
      $display("FAIL tb_reset_sync: %0d errors", errors);
      $fatal(1, "tb_reset_sync failed");
    end
    $display("PASS reset_sync: %0d trials with 2 and 3 stages", TRIALS);
    $display("TEST PASSED");
    $finish;
  end

endmodule
