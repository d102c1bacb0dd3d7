// Behaviour shared by the simulation models of the fakeram7 macros
module fakeram7_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [ WIDTH-1:0] wd_in,
    output logic [ WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  // The output holds while ce_in is low and is undefined after a write
  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= we_in ? {WIDTH{1'bx}} : mem[addr_in];
    end
  end

endmodule
