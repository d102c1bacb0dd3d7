// Trigger state versions of one pair: the committed one and two speculative ones
module tbt_pair_lane_cover
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned NUM_ROWS = NUM_PAIRS / NUM_LANES
) (
    input logic               clk,
    input logic               rst_n,
    input tbt_lane_versions_t versions[NUM_ROWS]
);

  logic three_versions;
  always_comb begin
    three_versions = 1'b0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      three_versions |= versions[row].count == 2'd2;
    end
  end

  pair_three_versions :
  cover property (@(posedge clk) disable iff (!rst_n) three_versions);

endmodule

bind tbt_pair_lane tbt_pair_lane_cover #(
    .NUM_ROWS(NUM_ROWS)
) u_pair_lane_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .versions(u_fsm.pair_ver)
);
