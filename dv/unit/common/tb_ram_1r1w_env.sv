// Random traffic and reference model for one tbt_ram_1r1w configuration
module tb_ram_1r1w_env #(
    parameter  int unsigned DEPTH  = 48,
    parameter  int unsigned WIDTH  = 20,
    parameter  int unsigned CYCLES = 20000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  tbt_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  string name;

  initial begin
    name = $sformatf("ram_1r1w DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);
  end

  logic        [WIDTH-1:0] model         [DEPTH];

  bit                      read_known;
  logic        [WIDTH-1:0] read_value;
  int unsigned             reads_checked;
  int unsigned             holds_checked;
  int unsigned             collisions;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s: %s at %0t", name, what, $time);
    end
  endtask

  function automatic logic [ADDR_W-1:0] pick_addr();
    if ($urandom_range(3) == 0) begin
      return ADDR_W'($urandom_range(DEPTH - 1));
    end
    return ADDR_W'($urandom_range(DEPTH - 1, (DEPTH > 16) ? DEPTH - 16 : 0));
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    holds_checked = 0;
    collisions = 0;
    read_known = 1'b0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;

    // Fill every row once, reading the row behind the one being written
    for (int unsigned row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      if (read_known && rdata !== read_value) begin
        fail($sformatf("rdata %h during fill, expected %h", rdata, read_value));
      end
      we = 1'b1;
      waddr = ADDR_W'(row);
      wdata = WIDTH'({$urandom, $urandom, $urandom});
      re = row > 0;
      raddr = ADDR_W'(row - 1);
      read_known = row > 0;
      if (row > 0) read_value = model[row-1];
      model[row] = wdata;
    end

    repeat (CYCLES) begin
      @(negedge clk);

      if (read_known && rdata !== read_value) begin
        fail($sformatf("rdata %h, expected %h", rdata, read_value));
      end

      // Read port: a read, or idle with the last word held
      re = $urandom_range(3) != 0;
      raddr = pick_addr();
      if (re) begin
        read_known = 1'b1;
        read_value = model[raddr];
        reads_checked++;
      end else if (read_known) begin
        holds_checked++;
      end

      // Write port, often on the row being read, which still returns the old word
      we = $urandom_range(1) != 0;
      waddr = ($urandom_range(2) == 0) ? raddr : pick_addr();
      wdata = WIDTH'({$urandom, $urandom, $urandom});
      if (we) begin
        if (re && waddr == raddr) collisions++;
        model[waddr] = wdata;
      end
    end

    @(negedge clk);
    if (read_known && rdata !== read_value) begin
      fail($sformatf("rdata %h, expected %h", rdata, read_value));
    end
    we = 1'b0;
    re = 1'b0;
    if (reads_checked < CYCLES / 2 || holds_checked == 0 || collisions == 0) begin
      fail(
          $sformatf(
          "coverage: %0d reads, %0d holds, %0d collisions", reads_checked, holds_checked, collisions
          ));
    end
    if (errors == 0) begin
      $display("PASS %s: %0d reads, %0d holds, %0d same-row read and write", name, reads_checked,
               holds_checked, collisions);
    end
    done = 1'b1;
  end

endmodule
