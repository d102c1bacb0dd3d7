// Pair lane: trigger state versions, parity by table, the saturated shadow report and the remap hold
module tbt_pair_lane_cover
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned NUM_ROWS = NUM_PAIRS / NUM_LANES
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input tbt_event_t                             evt,
    input logic                                   evt_valid,
    input logic                                   evt_ready,
    input tbt_lane_versions_t                     versions  [NUM_ROWS],
    input tbt_emask_t         [NUM_ROWS-1:0]      remap_wait,
    input logic               [NUM_ROWS-1:0][1:0] remap_mark
);

  // A pair holding its committed version and two speculative ones
  logic three_versions;
  always_comb begin
    three_versions = 1'b0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      three_versions |= versions[row].count == 2'd2;
    end
  end

  pair_three_versions :
  cover property (@(posedge clk) disable iff (!rst_n) three_versions);

  // A pair held after its refresh cleared the mark, for frames open at the move
  logic remap_held;
  always_comb begin
    remap_held = 1'b0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      remap_held |= (remap_wait[row] != '0) && (remap_mark[row] == '0);
    end
  end

  pair_remap_held :
  cover property (@(posedge clk) disable iff (!rst_n) remap_held);

  // Parity: aux bit 0 mirror, 1 parameters, 2 limits
  logic [2:0] parity_tables;
  assign parity_tables = (evt_valid && evt_ready && evt.code == EVT_PARITY) ? evt.aux[2:0] : '0;

  parity_lane_mirror :
  cover property (@(posedge clk) disable iff (!rst_n) parity_tables[0]);

  parity_lane_bank :
  cover property (@(posedge clk) disable iff (!rst_n) parity_tables[1]);

  parity_lane_limits :
  cover property (@(posedge clk) disable iff (!rst_n) parity_tables[2]);

  z_saturated_report :
  cover property (@(posedge clk) disable iff (!rst_n) evt_valid && evt_ready
      && evt.code == EVT_SHADOW && evt.flags[0]);

endmodule

bind tbt_pair_lane tbt_pair_lane_cover #(
    .NUM_ROWS(NUM_ROWS)
) u_pair_lane_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .evt       (evt),
    .evt_valid (evt_valid),
    .evt_ready (evt_ready),
    .versions  (u_fsm.pair_ver),
    .remap_wait(u_remap.remap_wait),
    .remap_mark(u_remap.remap_mark)
);
