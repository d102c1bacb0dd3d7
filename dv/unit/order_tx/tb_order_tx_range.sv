// Order builder at four instruments and two sessions, where the host window can be
// given an instrument or a session past the last one
module tb_order_tx_range;
  import tbt_pkg::*;

  localparam int unsigned INSTRUMENTS = 4;
  localparam int unsigned SESSIONS = 2;
  localparam int unsigned ANSWER_CYCLES = 1000;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam logic [15:0] REG_ORDER_ID = 16'h0004;
  localparam logic [15:0] REG_BODY_COMMIT = 16'h0140;
  localparam logic [15:0] REG_BODY_LOAD = 16'h0144;
  localparam logic [15:0] REG_HEADER_COMMIT = 16'h0240;

  logic clk;
  logic rst_n;
  logic [TIME_W-1:0] time_all_tod;
  logic [STAMP_W-1:0] time_all_cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    time_all_cycle <= time_all_cycle + 1'b1;
    time_all_tod   <= time_all_tod + 64'd3;
  end

  tbt_host_req_t host_req;
  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  tbt_unit_drop_t evt_drop;
  logic s_axis_host_tready;
  logic [63:0] ord_txd;
  logic [7:0] ord_txc;
  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue;
  tbt_order_done_t ord_risk_done;
  logic [QUEUE_IDX_W:0] ord_risk_free;
  logic ord_lane_halt_valid;
  logic [PAIR_W-1:0] ord_lane_halt_pair;
  logic ord_time_sample_valid;
  logic [STAMP_W-1:0] ord_time_sample_cycles;

  tbt_order_tx #(
      .NUM_INSTRUMENTS_P(INSTRUMENTS),
      .NUM_SESSIONS_P   (SESSIONS)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_req              (host_req),
      .host_rsp              (host_rsp),
      .evt                   (evt),
      .evt_valid             (evt_valid),
      .evt_ready             (1'b1),
      .evt_drop              (evt_drop),
      .time_all_tod          (time_all_tod),
      .time_all_cycle        (time_all_cycle),
      .risk_ord_push         ('0),
      .risk_ord_kill         (1'b0),
      .arb_all_verdict       ('0),
      .s_axis_host_tdata     ('0),
      .s_axis_host_tkeep     ('0),
      .s_axis_host_tlast     (1'b0),
      .s_axis_host_tuser     ('0),
      .s_axis_host_tvalid    (1'b0),
      .s_axis_host_tready    (s_axis_host_tready),
      .ord_txd               (ord_txd),
      .ord_txc               (ord_txc),
      .ord_all_queue         (ord_all_queue),
      .ord_risk_done         (ord_risk_done),
      .ord_risk_free         (ord_risk_free),
      .ord_lane_halt_valid   (ord_lane_halt_valid),
      .ord_lane_halt_pair    (ord_lane_halt_pair),
      .ord_time_sample_valid (ord_time_sample_valid),
      .ord_time_sample_cycles(ord_time_sample_cycles)
  );

  int unsigned errors;
  int unsigned checks;

  task automatic fail(input string message);
    errors++;
    $display("FAIL host_range: %s", message);
  endtask

  // One access; an access left unanswered counts as a failure
  task automatic expect_answer(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                               input logic error_expected);
    int unsigned waited;
    @(negedge clk);
    host_req.valid = 1'b1;
    host_req.write = write;
    host_req.addr = addr;
    host_req.wdata = wdata;
    waited = 0;
    do begin
      @(posedge clk);
      #0.1;
      waited++;
    end while (!host_rsp.ready && waited < ANSWER_CYCLES);
    checks++;
    if (!host_rsp.ready) begin
      fail($sformatf("access %h with %0d not answered", addr, wdata));
    end else if (host_rsp.error !== error_expected) begin
      fail($sformatf("access %h with %0d answered with error %b", addr, wdata, host_rsp.error));
    end
    @(posedge clk);
    #0.1;
    host_req = '0;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL watchdog: host_range hung");
  end

  initial begin
    host_req = '0;
    time_all_cycle = '0;
    time_all_tod = '0;
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Instruments and sessions past the last one
    expect_answer(1'b1, REG_BODY_COMMIT, 32'(INSTRUMENTS), 1'b1);
    expect_answer(1'b1, REG_BODY_LOAD, 32'(INSTRUMENTS), 1'b1);
    expect_answer(1'b1, REG_BODY_COMMIT, 32'd1023, 1'b1);
    expect_answer(1'b1, REG_BODY_LOAD, 32'd1023, 1'b1);
    expect_answer(1'b1, REG_HEADER_COMMIT, 32'(SESSIONS), 1'b1);

    // The last ones, and the window still answers after the errors
    expect_answer(1'b1, REG_BODY_COMMIT, 32'(INSTRUMENTS - 1), 1'b0);
    expect_answer(1'b1, REG_BODY_LOAD, 32'(INSTRUMENTS - 1), 1'b0);
    expect_answer(1'b1, REG_HEADER_COMMIT, 32'(SESSIONS - 1), 1'b0);
    expect_answer(1'b0, REG_ORDER_ID, '0, 1'b0);
    if (evt_drop !== '0) fail("event dropped");

    if (errors == 0) begin
      $display("PASS host_range: %0d accesses", checks);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "FAIL host_range: %0d errors", errors);
    end
  end

endmodule
