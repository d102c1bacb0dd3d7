// Single-port RAM. Arrays of up to 4,096 bits are flops. With TBT_SYNTH_MACROS
// defined, larger arrays are built from tiles of ASAP7 fakeram7 macros.
module tbt_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef TBT_SYNTH_MACROS
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros

    tbt_ram_1rw_tiles #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );

  end else begin : g_flops

    // The array is rounded up to a power of two so that no read passes its end.
    // Rows past DEPTH are never written, so synthesis drops them.
    localparam int unsigned ROWS = 2 ** ADDR_W;

    logic [WIDTH-1:0] mem           [ROWS];
    logic             addr_in_range;

    assign addr_in_range = {1'b0, addr} < (ADDR_W + 1)'(DEPTH);

    always_ff @(posedge clk) begin
      if (en && we && addr_in_range) begin
        mem[addr] <= wdata;
      end
    end

    // Read data holds through a write cycle. The macro leaves it undefined there, so no user
    // may rely on it (the checkers of the units that share a port assert that).
    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end

endmodule
