// Cover points of the top-level tests, bound into the design and read from the coverage data
module tbt_tb_cover
  import tbt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    // Block ports
    input logic [63:0] feed_a_rxd,
    input logic [ 7:0] feed_a_rxc,
    input logic [63:0] feed_b_rxd,
    input logic [ 7:0] feed_b_rxc,
    input logic [63:0] ord_txd,
    input logic [ 7:0] ord_txc,
    input logic        s_axil_awvalid,
    input logic        s_axil_wvalid,
    input logic        s_axil_bvalid,
    input logic        s_axil_arvalid,
    input logic        s_axis_host_tvalid,
    input logic        s_axis_host_tready,
    input logic        s_axis_host_tlast,
    input logic        m_axis_evt_tvalid,
    input logic        m_axis_evt_tready,
    input logic        m_axis_evt_tlast,

    // Unit ports
    input tbt_event_t       [NUM_EVT_SOURCES-1:0] unit_ctrl_evt,
    input logic             [NUM_EVT_SOURCES-1:0] unit_ctrl_evt_valid,
    input logic             [NUM_EVT_SOURCES-1:0] ctrl_unit_evt_ready,
    input logic                                   ctrl_time_evt_drop_any,
    input tbt_rx_verdict_t                        mac_arb_verdict_a,
    input tbt_rx_verdict_t                        mac_arb_verdict_b,
    input tbt_rx_seq_t                            mac_arb_seq_a,
    input tbt_rx_seq_t                            mac_arb_seq_b,
    input tbt_verdict_t                           arb_all_verdict,
    input tbt_mrg_beat_t                          arb_ext_beat,
    input tbt_msg_token_t                         ext_book_token
);

  // Frames on the feed lines and the order port
  function automatic logic has_start(input logic [63:0] data, input logic [7:0] ctrl);
    return (ctrl[0] && data[7:0] == XGMII_START) || (ctrl[4] && data[39:32] == XGMII_START);
  endfunction

  function automatic logic has_end(input logic [63:0] data, input logic [7:0] ctrl);
    logic found;
    found = 1'b0;
    for (int b = 0; b < 8; b++) begin
      found |= ctrl[b] && (data[8*b+:8] == XGMII_TERM || data[8*b+:8] == XGMII_ERROR);
    end
    return found;
  endfunction

  logic feed_a_in_frame;
  logic feed_b_in_frame;
  logic ord_start;
  logic ord_on_wire;
  logic host_in_frame;
  logic evt_in_record;

  assign ord_start = ord_txc == 8'h01 && ord_txd[7:0] == XGMII_START;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      feed_a_in_frame <= 1'b0;
      feed_b_in_frame <= 1'b0;
      ord_on_wire <= 1'b0;
      host_in_frame <= 1'b0;
      evt_in_record <= 1'b0;
    end else begin
      if (has_start(feed_a_rxd, feed_a_rxc)) feed_a_in_frame <= 1'b1;
      else if (has_end(feed_a_rxd, feed_a_rxc)) feed_a_in_frame <= 1'b0;
      if (has_start(feed_b_rxd, feed_b_rxc)) feed_b_in_frame <= 1'b1;
      else if (has_end(feed_b_rxd, feed_b_rxc)) feed_b_in_frame <= 1'b0;
      if (ord_start) ord_on_wire <= 1'b1;
      else if (ord_txc != '0) ord_on_wire <= 1'b0;
      if (s_axis_host_tvalid && s_axis_host_tready) host_in_frame <= !s_axis_host_tlast;
      if (m_axis_evt_tvalid && m_axis_evt_tready) evt_in_record <= !m_axis_evt_tlast;
    end
  end

  // Events as the control unit takes them
  function automatic logic taken(input int unsigned source, input tbt_evt_code_e code);
    return unit_ctrl_evt_valid[source] && ctrl_unit_evt_ready[source]
        && unit_ctrl_evt[source].code == code;
  endfunction

  // Sequence numbers at the wrap, per channel and line
  logic [NUM_CHANNELS-1:0] seq_top_a;
  logic [NUM_CHANNELS-1:0] seq_top_b;
  logic seq_wrapped;

  assign seq_wrapped = (mac_arb_seq_a.valid && mac_arb_seq_a.seq == '0
      && seq_top_a[mac_arb_seq_a.channel]) || (mac_arb_seq_b.valid && mac_arb_seq_b.seq == '0
      && seq_top_b[mac_arb_seq_b.channel]);

  always_ff @(posedge clk) begin
    if (!rst_sync_n) begin
      seq_top_a <= '0;
      seq_top_b <= '0;
    end else begin
      if (mac_arb_seq_a.valid) seq_top_a[mac_arb_seq_a.channel] <= mac_arb_seq_a.seq == '1;
      if (mac_arb_seq_b.valid) seq_top_b[mac_arb_seq_b.channel] <= mac_arb_seq_b.seq == '1;
    end
  end

  // Both lines live
  live_prices_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ext_book_token.valid
      && ext_book_token.early);

  verdicts_a_good_b_bad :
  cover property (@(posedge clk) disable iff (!rst_sync_n) mac_arb_verdict_a.valid
      && mac_arb_verdict_b.valid && mac_arb_verdict_a.good && !mac_arb_verdict_b.good);

  verdicts_a_bad_b_good :
  cover property (@(posedge clk) disable iff (!rst_sync_n) mac_arb_verdict_a.valid
      && mac_arb_verdict_b.valid && !mac_arb_verdict_a.good && mac_arb_verdict_b.good);

  verdicts_good_and_bad_one_cycle :
  cover property (@(posedge clk) disable iff (!rst_sync_n) arb_all_verdict.good != '0
      && arb_all_verdict.bad != '0);

  replay_beside_live_lines :
  cover property (@(posedge clk) disable iff (!rst_sync_n) arb_ext_beat[CTX_BUF].valid
      && arb_ext_beat[CTX_BUF].replay && arb_ext_beat[CTX_LIVE_A].valid
      && arb_ext_beat[CTX_LIVE_B].valid);

  // Feed
  seq_wrap :
  cover property (@(posedge clk) disable iff (!rst_sync_n) seq_wrapped);

  gap_window_expired :
  cover property (@(posedge clk) disable iff (!rst_sync_n) taken(EVT_SRC_ARB, EVT_GAP)
      && !unit_ctrl_evt[EVT_SRC_ARB].flags[0]);

  gap_declared_early :
  cover property (@(posedge clk) disable iff (!rst_sync_n) taken(EVT_SRC_ARB, EVT_GAP)
      && unit_ctrl_evt[EVT_SRC_ARB].flags[0]);

  silence_stale :
  cover property (@(posedge clk) disable iff (!rst_sync_n) taken(EVT_SRC_ARB, EVT_STALE));

  // Kill and heartbeat lapse while an order is on the wire
  kill_on_wire :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ord_on_wire && taken(
      EVT_SRC_RISK, EVT_KILL
  ));

  heartbeat_lapse_on_wire :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ord_on_wire && taken(
      EVT_SRC_RISK, EVT_HEARTBEAT_LAPSE
  ));

  // Full queues
  event_queue_full :
  cover property (@(posedge clk) disable iff (!rst_sync_n) ctrl_time_evt_drop_any);

  // Reset asserted during traffic
  reset_mid_feed :
  cover property (@(posedge clk) (rst_n && feed_a_in_frame && feed_b_in_frame) ##1 !rst_n);

  reset_mid_order :
  cover property (@(posedge clk) (rst_n && ord_on_wire) ##1 !rst_n);

  reset_order_start :
  cover property (@(posedge clk) (rst_n && ord_start) ##1 !rst_n);

  reset_mid_host :
  cover property (@(posedge clk) (rst_n && host_in_frame) ##1 !rst_n);

  reset_mid_axil :
  cover property (@(posedge clk) (rst_n && (s_axil_awvalid || s_axil_wvalid || s_axil_bvalid))
      ##1 !rst_n);

  reset_events_waiting :
  cover property (@(posedge clk) (rst_n && m_axis_evt_tvalid && !m_axis_evt_tready) ##1 !rst_n);

  reset_mid_replay :
  cover property (@(posedge clk) (rst_n && arb_ext_beat[CTX_BUF].valid
      && arb_ext_beat[CTX_BUF].replay && evt_in_record) ##1 !rst_n);

  // Accesses in the first cycle in which the ports may accept: with rst_n high from cycle r,
  // that is cycle r+3
  first_cycle_axil :
  cover property (@(posedge clk) $rose(rst_n) ##3 (s_axil_awvalid || s_axil_arvalid));

  first_cycle_host :
  cover property (@(posedge clk) $rose(rst_n) ##3 s_axis_host_tvalid);

  first_cycle_feed :
  cover property (@(posedge clk) $rose(rst_n) ##3 (has_start(feed_a_rxd, feed_a_rxc)
      || has_start(feed_b_rxd, feed_b_rxc)));

endmodule

bind tbt_top tbt_tb_cover u_tb_cover (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .rst_sync_n            (rst_sync_n),
    .feed_a_rxd            (feed_a_rxd),
    .feed_a_rxc            (feed_a_rxc),
    .feed_b_rxd            (feed_b_rxd),
    .feed_b_rxc            (feed_b_rxc),
    .ord_txd               (ord_txd),
    .ord_txc               (ord_txc),
    .s_axil_awvalid        (s_axil_awvalid),
    .s_axil_wvalid         (s_axil_wvalid),
    .s_axil_bvalid         (s_axil_bvalid),
    .s_axil_arvalid        (s_axil_arvalid),
    .s_axis_host_tvalid    (s_axis_host_tvalid),
    .s_axis_host_tready    (s_axis_host_tready),
    .s_axis_host_tlast     (s_axis_host_tlast),
    .m_axis_evt_tvalid     (m_axis_evt_tvalid),
    .m_axis_evt_tready     (m_axis_evt_tready),
    .m_axis_evt_tlast      (m_axis_evt_tlast),
    .unit_ctrl_evt         (unit_ctrl_evt),
    .unit_ctrl_evt_valid   (unit_ctrl_evt_valid),
    .ctrl_unit_evt_ready   (ctrl_unit_evt_ready),
    .ctrl_time_evt_drop_any(ctrl_time_evt_drop != '0),
    .mac_arb_verdict_a     (mac_arb_verdict_a),
    .mac_arb_verdict_b     (mac_arb_verdict_b),
    .mac_arb_seq_a         (mac_arb_seq_a),
    .mac_arb_seq_b         (mac_arb_seq_b),
    .arb_all_verdict       (arb_all_verdict),
    .arb_ext_beat          (arb_ext_beat_c3),
    .ext_book_token        (ext_book_token_c6)
);
