// AXI4-Lite, host request and event stream rules of tbt_ctrl
module tbt_ctrl_chk
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_LANES_P = NUM_LANES,
    parameter int unsigned SIDE_DEPTH  = 4
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            s_axil_awvalid,
    input logic                            s_axil_awready,
    input logic          [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                            s_axil_wvalid,
    input logic                            s_axil_wready,
    input logic          [           31:0] s_axil_wdata,
    input logic          [            3:0] s_axil_wstrb,
    input logic                            s_axil_bvalid,
    input logic                            s_axil_bready,
    input logic          [            1:0] s_axil_bresp,
    input logic                            s_axil_arvalid,
    input logic                            s_axil_arready,
    input logic          [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                            s_axil_rvalid,
    input logic                            s_axil_rready,
    input logic          [           31:0] s_axil_rdata,
    input logic          [            1:0] s_axil_rresp,
    input tbt_host_req_t [           15:0] ctrl_unit_req,
    input tbt_host_rsp_t [           15:0] unit_ctrl_rsp,
    input tbt_host_req_t [NUM_LANES_P-1:0] ctrl_lane_req,
    input tbt_host_rsp_t [NUM_LANES_P-1:0] lane_ctrl_rsp,
    input logic          [           63:0] m_axis_evt_tdata,
    input logic                            m_axis_evt_tvalid,
    input logic                            m_axis_evt_tready,
    input logic                            m_axis_evt_tlast
);

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic b_fire;
  logic r_fire;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire  = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;
  assign b_fire  = s_axil_bvalid && s_axil_bready;
  assign r_fire  = s_axil_rvalid && s_axil_rready;

  // Ports closed in reset and in the first cycle after
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // A run from a random start state reaches its first clock edge before the first reset has
  // acted on the flops, so that edge is not checked.
  logic past_first_edge;

  initial past_first_edge = 1'b0;

  always @(posedge clk) begin
    past_first_edge <= 1'b1;
  end

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n && past_first_edge |-> !s_axil_awready && !s_axil_wready
                   && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid && !m_axis_evt_tvalid);

  no_ready_after_reset :
  assert property (@(posedge clk) rst_n && !settled |-> !s_axil_awready && !s_axil_wready
                   && !s_axil_arready && !m_axis_evt_tvalid);

  control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axil_awready,
        s_axil_wready,
        s_axil_arready,
        s_axil_bvalid,
        s_axil_rvalid,
        m_axis_evt_tvalid
      }
  ));

  // Master side: valid held with its payload until ready
  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_awvalid && !s_axil_awready
                   |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_wvalid && !s_axil_wready
                   |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));

  ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && !s_axil_arready
                   |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Slave side: responses held until taken
  b_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready
                   |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  r_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready
                   |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // Address and data of a write are taken together
  aw_with_w :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire == w_fire);

  // One access in flight, from its address to its response, and beside it up to SIDE_DEPTH writes
  // to the risk window that wait for their responses
  logic [2:0] writes_open;
  logic       read_open;
  logic       in_flight;
  logic       aw_risk;
  logic       main_open;
  logic       main_write;
  logic [2:0] beside_open;

  assign in_flight   = (writes_open != '0) || read_open;
  assign aw_risk     = s_axil_awaddr[19:16] == WIN_RISK;
  assign beside_open = writes_open - 3'(main_open && main_write);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= '0;
      read_open   <= 1'b0;
      main_open   <= 1'b0;
      main_write  <= 1'b0;
    end else begin
      writes_open <= writes_open + 3'(aw_fire) - 3'(b_fire);
      if (ar_fire) begin
        read_open <= 1'b1;
      end else if (r_fire) begin
        read_open <= 1'b0;
      end
      if (!in_flight && (aw_fire || ar_fire)) begin
        main_open  <= 1'b1;
        main_write <= aw_fire;
      end else if (main_open && (main_write ? b_fire : r_fire)) begin
        main_open <= 1'b0;
      end
    end
  end

  one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_fire && ar_fire));

  only_risk_write_beside :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight |-> !ar_fire
                   && (!aw_fire || (aw_risk && (beside_open < 3'(SIDE_DEPTH)))));

  no_response_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_axil_bvalid && writes_open == '0)
                   && !(s_axil_rvalid && !read_open));

  // Accesses to the risk window that its gate has not answered yet
  logic [2:0] risk_waiting;
  logic       risk_taken;
  logic       risk_answer;

  assign risk_taken  = (aw_fire && aw_risk && (s_axil_wstrb == 4'hF))
      || (ar_fire && (s_axil_araddr[19:16] == WIN_RISK));
  assign risk_answer = ctrl_unit_req[WIN_RISK].valid && unit_ctrl_rsp[WIN_RISK].ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      risk_waiting <= '0;
    end else begin
      risk_waiting <= risk_waiting + 3'(risk_taken) - 3'(risk_answer);
    end
  end

  // A full-word write to the risk window is on its host port in the cycle after its handshake,
  // unless an earlier one still waits for the gate there
  risk_write_next :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire && aw_risk
                   && (s_axil_wstrb == 4'hF) && (risk_waiting == 3'(risk_answer))
                   |=> ctrl_unit_req[WIN_RISK].valid && ctrl_unit_req[WIN_RISK].write
                   && (ctrl_unit_req[WIN_RISK].addr == {$past(
      s_axil_awaddr[15:2]
  ), 2'b00}) && (ctrl_unit_req[WIN_RISK].wdata == $past(
      s_axil_wdata
  )));

  // Risk window writes waiting for the gate go to it one after another
  risk_write_follows :
  assert property (@(posedge clk) disable iff (!rst_n) risk_answer && (risk_waiting > 3'd1)
                   |=> ctrl_unit_req[WIN_RISK].valid);

  // Host requests held until the unit answers
  logic [15:0] unit_valid;
  logic [NUM_LANES_P-1:0] lane_valid;

  always_comb begin
    for (int w = 0; w < 16; w++) begin
      unit_valid[w] = ctrl_unit_req[w].valid;
    end
    for (int l = 0; l < NUM_LANES_P; l++) begin
      lane_valid[l] = ctrl_lane_req[l].valid;
    end
  end

  for (genvar w = 0; w < 16; w++) begin : g_unit
    unit_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctrl_unit_req[w].valid && !unit_ctrl_rsp[w].ready
                     |=> ctrl_unit_req[w].valid && $stable(
        ctrl_unit_req[w]
    ));
  end

  for (genvar l = 0; l < NUM_LANES_P; l++) begin : g_lane
    lane_req_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ctrl_lane_req[l].valid && !lane_ctrl_rsp[l].ready
                     |=> ctrl_lane_req[l].valid && $stable(
        ctrl_lane_req[l]
    ));
  end

  logic [15:0] other_valid;

  always_comb begin
    other_valid = unit_valid;
    other_valid[WIN_RISK] = 1'b0;
  end

  one_unit_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      other_valid
  ) && !(other_valid != '0 && lane_valid != '0));

  requests_only_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) unit_valid != '0 || lane_valid != '0
                   |-> in_flight);

  // Event stream
  logic [1:0] beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat <= '0;
    end else if (m_axis_evt_tvalid && m_axis_evt_tready) begin
      beat <= beat + 2'd1;
    end
  end

  evt_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_evt_tvalid && !m_axis_evt_tready
                   |=> m_axis_evt_tvalid && $stable(
      m_axis_evt_tdata
  ) && $stable(
      m_axis_evt_tlast
  ));

  evt_last_on_fourth :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_evt_tvalid
                   |-> m_axis_evt_tlast == (beat == 2'd3));

endmodule

bind tbt_ctrl tbt_ctrl_chk #(
    .NUM_LANES_P(NUM_LANES_P),
    .SIDE_DEPTH (SIDE_DEPTH)
) u_tbt_ctrl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .ctrl_unit_req    (ctrl_unit_req),
    .unit_ctrl_rsp    (unit_ctrl_rsp),
    .ctrl_lane_req    (ctrl_lane_req),
    .lane_ctrl_rsp    (lane_ctrl_rsp),
    .m_axis_evt_tdata (m_axis_evt_tdata),
    .m_axis_evt_tvalid(m_axis_evt_tvalid),
    .m_axis_evt_tready(m_axis_evt_tready),
    .m_axis_evt_tlast (m_axis_evt_tlast)
);
