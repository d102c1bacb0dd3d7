// Risk gate: fail reasons, a full order queue and parity by table
module tbt_risk_cover
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_LANES = tbt_pkg::NUM_LANES
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input tbt_host_req_t                        host_req,
    input tbt_event_t                           evt,
    input logic                                 evt_valid,
    input logic                                 evt_ready,
    input logic             [    QUEUE_IDX_W:0] ord_risk_free,
    input tbt_risk_result_t [NUM_LANES-1:0] risk_lane_result
);

  localparam logic [HOST_ADDR_W-1:0] PARITY_INJECT = 16'h0014;
  localparam int unsigned NUM_TABLES = 5;

  tbt_risk_reason_t fails;
  always_comb begin
    fails = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (risk_lane_result[lane].valid && !risk_lane_result[lane].pass) begin
        fails |= risk_lane_result[lane].reason;
      end
    end
  end

  // The parity event does not name the table, so it is credited to the bits written last
  logic [NUM_TABLES-1:0] injected;
  logic [NUM_TABLES-1:0] parity_tables;
  logic parity_taken;

  assign parity_taken = evt_valid && evt_ready && evt.code == EVT_PARITY;
  assign parity_tables = parity_taken ? injected : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      injected <= '0;
    end else if (host_req.valid && host_req.write && host_req.addr == PARITY_INJECT) begin
      injected <= host_req.wdata[NUM_TABLES-1:0];
    end else if (parity_taken) begin
      injected <= '0;
    end
  end

  // Fail reasons
  risk_fail_inhibit :
  cover property (@(posedge clk) disable iff (!rst_n) fails.inhibit);

  risk_fail_price :
  cover property (@(posedge clk) disable iff (!rst_n) fails.price);

  risk_fail_qty :
  cover property (@(posedge clk) disable iff (!rst_n) fails.qty);

  risk_fail_notional :
  cover property (@(posedge clk) disable iff (!rst_n) fails.notional);

  risk_fail_collar :
  cover property (@(posedge clk) disable iff (!rst_n) fails.collar);

  risk_fail_position :
  cover property (@(posedge clk) disable iff (!rst_n) fails.position);

  risk_fail_pair_tokens :
  cover property (@(posedge clk) disable iff (!rst_n) fails.pair_tokens);

  risk_fail_global_tokens :
  cover property (@(posedge clk) disable iff (!rst_n) fails.global_tokens);

  risk_fail_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) fails.queue_full);

  risk_fail_kill :
  cover property (@(posedge clk) disable iff (!rst_n) fails.kill);

  risk_fail_heartbeat :
  cover property (@(posedge clk) disable iff (!rst_n) fails.heartbeat);

  order_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) ord_risk_free == '0);

  // Parity, by table
  parity_risk_positions :
  cover property (@(posedge clk) disable iff (!rst_n) parity_tables[0]);

  parity_risk_slots :
  cover property (@(posedge clk) disable iff (!rst_n) parity_tables[1]);

  parity_risk_mirrors :
  cover property (@(posedge clk) disable iff (!rst_n) parity_tables[2]);

  parity_risk_pair_table :
  cover property (@(posedge clk) disable iff (!rst_n) parity_tables[3]);

  parity_risk_global_bucket :
  cover property (@(posedge clk) disable iff (!rst_n) parity_tables[4]);

endmodule

bind tbt_risk tbt_risk_cover #(
    .NUM_LANES(NUM_LANES)
) u_risk_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .host_req        (host_req),
    .evt             (evt),
    .evt_valid       (evt_valid),
    .evt_ready       (evt_ready),
    .ord_risk_free   (ord_risk_free),
    .risk_lane_result(risk_lane_result)
);
