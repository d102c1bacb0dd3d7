// Reset check of the gate-level netlist: every control output known from reset on
`timescale 1ps / 1ps

module tbt_gate_reset_tb;

  localparam int CLOCK_PERIOD_PS = 2560;
  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 256;
  // The outputs settle through the reset synchronizer's flops
  localparam int SETTLE_CYCLES = 4;
  localparam int AXIL_ADDR_W = 20;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;

  // Outputs
  logic [63:0] ord_txd;
  logic [7:0] ord_txc;
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axis_host_tready;
  logic [63:0] m_axis_evt_tdata;
  logic m_axis_evt_tvalid;
  logic m_axis_evt_tlast;
  logic irq;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD_PS / 2) clk = ~clk;
  end

  // Inputs idle, sinks ready
  tbt_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .feed_a_rxd        ({8{8'h07}}),
      .feed_a_rxc        (8'hff),
      .feed_b_rxd        ({8{8'h07}}),
      .feed_b_rxc        (8'hff),
      .ord_txd           (ord_txd),
      .ord_txc           (ord_txc),
      .s_axil_awvalid    (1'b0),
      .s_axil_awready    (s_axil_awready),
      .s_axil_awaddr     (AXIL_ADDR_W'(0)),
      .s_axil_awprot     (3'b000),
      .s_axil_wvalid     (1'b0),
      .s_axil_wready     (s_axil_wready),
      .s_axil_wdata      (32'd0),
      .s_axil_wstrb      (4'h0),
      .s_axil_bvalid     (s_axil_bvalid),
      .s_axil_bready     (1'b1),
      .s_axil_bresp      (s_axil_bresp),
      .s_axil_arvalid    (1'b0),
      .s_axil_arready    (s_axil_arready),
      .s_axil_araddr     (AXIL_ADDR_W'(0)),
      .s_axil_arprot     (3'b000),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (1'b1),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axis_host_tvalid(1'b0),
      .s_axis_host_tready(s_axis_host_tready),
      .s_axis_host_tdata (64'd0),
      .s_axis_host_tkeep (8'h00),
      .s_axis_host_tlast (1'b0),
      .s_axis_host_tuser (3'b000),
      .m_axis_evt_tdata  (m_axis_evt_tdata),
      .m_axis_evt_tvalid (m_axis_evt_tvalid),
      .m_axis_evt_tready (1'b1),
      .m_axis_evt_tlast  (m_axis_evt_tlast),
      .irq               (irq)
  );

  // Sampled on the falling edge, away from the register updates
  always @(negedge clk) begin
    if (cycle >= SETTLE_CYCLES && $isunknown(
            {
              ord_txc,
              s_axil_awready,
              s_axil_wready,
              s_axil_bvalid,
              s_axil_arready,
              s_axil_rvalid,
              s_axis_host_tready,
              m_axis_evt_tvalid,
              irq
            }
        )) begin
      errors++;
      if (errors <= 8) begin
        $display("FAIL cycle %0d (reset %0b): ord_txc %b awready %b wready %b bvalid %b", cycle,
                 rst_n, ord_txc, s_axil_awready, s_axil_wready, s_axil_bvalid);
        $display("  arready %b rvalid %b host tready %b event tvalid %b irq %b", s_axil_arready,
                 s_axil_rvalid, s_axis_host_tready, m_axis_evt_tvalid, irq);
      end
    end
  end

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    repeat (RUN_CYCLES) begin
      @(posedge clk);
      cycle++;
    end
    if (errors != 0) begin
      $error("TEST FAILED: %0d cycles with an unknown control output", errors);
    end else begin
      $display("TEST PASSED: control outputs known from cycle %0d to %0d", SETTLE_CYCLES, cycle);
    end
    $finish;
  end

endmodule
