// Two-port RAM with one write and one read port on the same clock. Arrays of
// up to 4,096 bits are flops. With TBT_SYNTH_MACROS defined, larger arrays are
// built from tiles of ASAP7 fakeregfile macros.
module tbt_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

`ifdef TBT_SYNTH_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros

    tbt_ram_1r1w_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk  (clk),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata)
    );

  end else begin : g_flops

    // The array is rounded up to a power of two so that no read passes its end.
    // Rows past DEPTH are never written, so synthesis drops them.
    localparam int unsigned ROWS = 2 ** ADDR_W;

    logic [WIDTH-1:0] mem            [ROWS];
    logic             waddr_in_range;

    assign waddr_in_range = {1'b0, waddr} < (ADDR_W + 1)'(DEPTH);

    always_ff @(posedge clk) begin
      if (we && waddr_in_range) begin
        mem[waddr] <= wdata;
      end
    end

    // A read of the row written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end

endmodule
