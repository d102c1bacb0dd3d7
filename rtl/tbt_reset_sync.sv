// Reset synchronizer. It asserts with rst_n and releases on the STAGES-th clock
// edge after it. Swap the flops for the library's synchronizer cell here once
// the PDK has one.
module tbt_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_out_n
);

  if (STAGES < 2 || STAGES > 3) begin : g_stages_check
    $error("tbt_reset_sync: STAGES must be 2 or 3");
  end

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_out_n = sync_q[STAGES-1];

endmodule
