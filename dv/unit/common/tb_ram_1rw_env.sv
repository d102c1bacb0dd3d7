// Random traffic and reference model for one tbt_ram_1rw configuration
module tb_ram_1rw_env #(
    parameter  int unsigned DEPTH  = 48,
    parameter  int unsigned WIDTH  = 20,
    parameter  int unsigned CYCLES = 20000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  tbt_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  string name;

  initial begin
    name = $sformatf("ram_1rw DEPTH=%0d WIDTH=%0d", DEPTH, WIDTH);
  end

  // Reference contents
  logic        [WIDTH-1:0] model         [DEPTH];
  bit                      written       [DEPTH];

  // Word that rdata must show at the next check, if read_known
  bit                      read_known;
  logic        [WIDTH-1:0] read_value;
  int unsigned             reads_checked;
  int unsigned             holds_checked;

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) begin
      $display("FAIL %s: %s at %0t", name, what, $time);
    end
  endtask

  // Address mix: mostly a small window to revisit rows, sometimes the whole range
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
    read_known = 1'b0;
    foreach (written[i]) written[i] = 1'b0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    // Fill every row once so that the random phase reads known data
    for (int unsigned row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = ADDR_W'(row);
      wdata = WIDTH'({$urandom, $urandom, $urandom});
      model[row] = wdata;
      written[row] = 1'b1;
    end

    repeat (CYCLES) begin
      @(negedge clk);

      // Result of the previous cycle
      if (read_known) begin
        if (rdata !== read_value) begin
          fail($sformatf("rdata %h, expected %h", rdata, read_value));
        end
      end

      // Next operation: read, write or idle
      case ($urandom_range(
          9
      ))
        0, 1, 2: begin
          en = 1'b1;
          we = 1'b1;
          addr = pick_addr();
          wdata = WIDTH'({$urandom, $urandom, $urandom});
          model[addr] = wdata;
          written[addr] = 1'b1;
          read_known = 1'b0;
        end
        3, 4: begin
          en = 1'b0;
          we = 1'($urandom_range(1));
          addr = pick_addr();
          wdata = WIDTH'({$urandom, $urandom, $urandom});
          if (read_known) holds_checked++;
        end
        default: begin
          en = 1'b1;
          we = 1'b0;
          addr = pick_addr();
          read_known = written[addr];
          read_value = model[addr];
          if (read_known) reads_checked++;
        end
      endcase
    end

    @(negedge clk);
    en = 1'b0;
    if (reads_checked < CYCLES / 4 || holds_checked == 0) begin
      fail($sformatf("coverage: %0d reads, %0d holds", reads_checked, holds_checked));
    end
    if (errors == 0) begin
      $display("PASS %s: %0d reads, %0d holds", name, reads_checked, holds_checked);
    end
    done = 1'b1;
  end

endmodule
