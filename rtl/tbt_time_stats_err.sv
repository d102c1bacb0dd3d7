// Error counters of time and statistics.
// Every unit reports its errors of one cycle as pulses or small counts. We register them, add
// each cycle's increments to saturating counters one cycle later, and copy all counters at once
// into a snapshot that the host reads, so one snapshot holds the counts of one cycle.
module tbt_time_stats_err
  import tbt_pkg::*;
#(
    parameter int unsigned COUNT_W = 32,
    parameter int unsigned EVT_DROP_W = EVT_DROP_SUM_W,
    parameter int unsigned NUM_ERR_COUNTERS = 19 + NUM_RISK_REASONS
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  tbt_rx_verdict_t                                     mac_time_verdict_a,
    input  tbt_rx_verdict_t                                     mac_time_verdict_b,
    input  tbt_arb_stat_t                                       arb_time_stat,
    input  tbt_book_stat_t                                      book_time_stat,
    input  logic            [       NUM_LANES-1:0]              lane_time_parity,
    input  tbt_risk_stat_t                                      risk_time_stat,
    input  tbt_order_stat_t                                     ord_time_stat,
    input  logic            [      EVT_DROP_W-1:0]              ctrl_time_evt_drop,
    input  logic                                                host_err_snapshot,
    input  logic                                                host_err_clear,
    output logic            [NUM_ERR_COUNTERS-1:0][COUNT_W-1:0] err_host_snapshot
);

  // Counter order, which is also the register order
  localparam int unsigned CNT_FCS_A = 0;
  localparam int unsigned CNT_HEADER_A = 1;
  localparam int unsigned CNT_RUNT_A = 2;
  localparam int unsigned CNT_LENGTH_A = 3;
  localparam int unsigned CNT_FCS_B = 4;
  localparam int unsigned CNT_DUPLICATE_A = 8;
  localparam int unsigned CNT_DUPLICATE_B = 9;
  localparam int unsigned CNT_GAP = 10;
  localparam int unsigned CNT_STALE = 11;
  localparam int unsigned CNT_PARITY = 12;
  localparam int unsigned CNT_CROSSED = 13;
  localparam int unsigned CNT_BAND = 14;
  localparam int unsigned CNT_ABORT = 15;
  localparam int unsigned CNT_UNVERIFIED = 16;
  localparam int unsigned CNT_EVT_DROP = 17;
  localparam int unsigned CNT_RISK_FAIL = 18;
  localparam int unsigned CNT_CHANNEL_MISMATCH = CNT_RISK_FAIL + NUM_RISK_REASONS;
  localparam int unsigned LINE_STRIDE = CNT_FCS_B - CNT_FCS_A;

  // Widest increment of one cycle: the event drops, seven parity pulses or four risk fails
  localparam int unsigned PARITY_SOURCES = NUM_LANES + 3;
  localparam int unsigned PARITY_COUNT_W = $clog2(PARITY_SOURCES + 1);
  localparam int unsigned SMALL_W = (PARITY_COUNT_W > LANE_W + 1) ? PARITY_COUNT_W : LANE_W + 1;
  localparam int unsigned INC_W = (EVT_DROP_W > SMALL_W) ? EVT_DROP_W : SMALL_W;

  // Input stage
  tbt_rx_verdict_t [1:0] verdict_s1;
  tbt_arb_stat_t arb_s1;
  tbt_book_stat_t book_s1;
  logic [NUM_LANES-1:0] lane_parity_s1;
  tbt_risk_stat_t risk_s1;
  tbt_order_stat_t order_s1;
  logic [EVT_DROP_W-1:0] evt_drop_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_s1 <= '0;
      arb_s1 <= '0;
      book_s1 <= '0;
      lane_parity_s1 <= '0;
      risk_s1 <= '0;
      order_s1 <= '0;
      evt_drop_s1 <= '0;
    end else begin
      verdict_s1 <= {mac_time_verdict_b, mac_time_verdict_a};
      arb_s1 <= arb_time_stat;
      book_s1 <= book_time_stat;
      lane_parity_s1 <= lane_time_parity;
      risk_s1 <= risk_time_stat;
      order_s1 <= ord_time_stat;
      evt_drop_s1 <= ctrl_time_evt_drop;
    end
  end

  // Increments of the registered cycle
  logic [NUM_ERR_COUNTERS-1:0][INC_W-1:0] increment;
  logic [PARITY_SOURCES-1:0] parity_pulses;

  assign parity_pulses = {lane_parity_s1, book_s1.parity, risk_s1.parity, order_s1.parity};

  always_comb begin
    increment = '0;

    // Receive verdicts, one group of reason bits per counter
    for (int l = 0; l < 2; l++) begin
      if (verdict_s1[l].valid) begin
        increment[CNT_FCS_A+LINE_STRIDE*l] = INC_W'(verdict_s1[l].reason.fcs
                                          || verdict_s1[l].reason.xgmii_error);
        increment[CNT_HEADER_A+LINE_STRIDE*l] = INC_W'(verdict_s1[l].reason.ip_checksum
                                             || verdict_s1[l].reason.ip_header);
        increment[CNT_RUNT_A+LINE_STRIDE*l] = INC_W'(verdict_s1[l].reason.runt);
        increment[CNT_LENGTH_A+LINE_STRIDE*l] = INC_W'(verdict_s1[l].reason.udp_length
                                             || verdict_s1[l].reason.oversize
                                             || verdict_s1[l].reason.truncated);
      end
    end

    // Arbiter, book, order builder and event queue
    increment[CNT_DUPLICATE_A] = INC_W'(arb_s1.duplicate[0]);
    increment[CNT_DUPLICATE_B] = INC_W'(arb_s1.duplicate[1]);
    increment[CNT_GAP] = INC_W'(arb_s1.gap);
    increment[CNT_STALE] = INC_W'(arb_s1.stale);
    for (int p = 0; p < PARITY_SOURCES; p++) begin
      increment[CNT_PARITY] = increment[CNT_PARITY] + INC_W'(parity_pulses[p]);
    end
    increment[CNT_CROSSED] = INC_W'(book_s1.crossed);
    increment[CNT_BAND] = INC_W'(book_s1.band);
    increment[CNT_CHANNEL_MISMATCH] = INC_W'(book_s1.foreign);
    increment[CNT_ABORT] = INC_W'(order_s1.aborted);
    increment[CNT_UNVERIFIED] = INC_W'(order_s1.unverified);
    increment[CNT_EVT_DROP] = INC_W'(evt_drop_s1);

    // Risk fails, one counter per reason bit
    for (int r = 0; r < NUM_RISK_REASONS; r++) begin
      increment[CNT_RISK_FAIL+r] = INC_W'(risk_s1.fails[r]);
    end
  end

  // Saturating counters. A clear keeps the increment of its own cycle, so a snapshot taken
  // with the clear and the counts after it add up to every error seen. The sum is one bit wider
  // than the wider of counter and increment, because a narrow counter can see a drop count above
  // its own limit in one cycle.
  localparam int unsigned SUM_W = ((COUNT_W > INC_W) ? COUNT_W : INC_W) + 1;

  logic [NUM_ERR_COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_ERR_COUNTERS-1:0][COUNT_W-1:0] count_d;
  logic [NUM_ERR_COUNTERS-1:0][COUNT_W-1:0] count_base;
  logic [NUM_ERR_COUNTERS-1:0][  SUM_W-1:0] count_sum;

  always_comb begin
    for (int i = 0; i < NUM_ERR_COUNTERS; i++) begin
      count_base[i] = host_err_clear ? '0 : count_q[i];
      count_sum[i]  = SUM_W'(count_base[i]) + SUM_W'(increment[i]);
      if (count_sum[i][SUM_W-1:COUNT_W] != '0) begin
        count_d[i] = '1;
      end else begin
        count_d[i] = count_sum[i][COUNT_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{verdict_s1[0].good, verdict_s1[1].good};

  // Snapshot for the host
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_host_snapshot <= '0;
    end else if (host_err_snapshot) begin
      err_host_snapshot <= count_q;
    end
  end

endmodule
