// Tabiteuea-T2T top level: two feed lines in, one order port out, AXI4-Lite for tables and
// registers, AXI4-Stream for host frames and events.
module tbt_top
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS_P = NUM_INSTRUMENTS,
    parameter int unsigned NUM_PAIRS_P = NUM_PAIRS,
    parameter int unsigned NUM_LANES_P = NUM_LANES,
    parameter int unsigned NUM_SESSIONS_P = NUM_SESSIONS,
    parameter int unsigned NUM_CHANNELS_P = NUM_CHANNELS,
    parameter int unsigned REPLAY_BYTES_P = REPLAY_BYTES,
    parameter int unsigned REPLAY_FRAMES_P = REPLAY_FRAMES,
    parameter int unsigned NUM_TEMPLATES_P = NUM_TEMPLATES
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Feed line A
    input  logic [           63:0] feed_a_rxd,
    input  logic [            7:0] feed_a_rxc,
    // Feed line B
    input  logic [           63:0] feed_b_rxd,
    input  logic [            7:0] feed_b_rxc,
    // Order port
    output logic [           63:0] ord_txd,
    output logic [            7:0] ord_txc,
    // Tables and registers
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [           31:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [           31:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    // Host frames
    input  logic                   s_axis_host_tvalid,
    output logic                   s_axis_host_tready,
    input  logic [           63:0] s_axis_host_tdata,
    input  logic [            7:0] s_axis_host_tkeep,
    input  logic                   s_axis_host_tlast,
    input  logic [            2:0] s_axis_host_tuser,
    // Events
    output logic [           63:0] m_axis_evt_tdata,
    output logic                   m_axis_evt_tvalid,
    input  logic                   m_axis_evt_tready,
    output logic                   m_axis_evt_tlast,
    output logic                   irq
);

  localparam int unsigned NUM_ROWS = (NUM_PAIRS_P + NUM_LANES_P - 1) / NUM_LANES_P;

  // Reset release
  logic rst_sync_n;

  tbt_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_out_n(rst_sync_n)
  );

  // Host windows
  tbt_host_req_t [15:0] ctrl_unit_req;
  tbt_host_rsp_t [15:0] unit_ctrl_rsp;
  tbt_host_req_t [NUM_LANES_P-1:0] ctrl_lane_req;
  tbt_host_rsp_t [NUM_LANES_P-1:0] lane_ctrl_rsp;

  // Events
  tbt_event_t [NUM_EVT_SOURCES-1:0] unit_ctrl_evt;
  logic [NUM_EVT_SOURCES-1:0] unit_ctrl_evt_valid;
  logic [NUM_EVT_SOURCES-1:0] ctrl_unit_evt_ready;
  tbt_unit_drop_t [NUM_EVT_SOURCES-1:0] unit_ctrl_evt_drop;

  // Time
  logic [TIME_W-1:0] time_all_tod;
  logic [STAMP_W-1:0] time_all_cycle;
  logic ord_time_sample_valid;
  logic [STAMP_W-1:0] ord_time_sample_cycles;

  // Error counts of each cycle
  tbt_arb_stat_t arb_time_stat;
  tbt_risk_stat_t risk_time_stat;
  tbt_order_stat_t ord_time_stat;
  logic [EVT_DROP_SUM_W-1:0] ctrl_time_evt_drop;

  // Receive path
  tbt_seq_cfg_t ext_mac_seq_cfg;
  tbt_rx_beat_t mac_arb_beat_a_c2;
  tbt_rx_beat_t mac_arb_beat_b_c2;
  tbt_rx_seq_t mac_arb_seq_a;
  tbt_rx_seq_t mac_arb_seq_b;
  tbt_rx_verdict_t mac_arb_verdict_a;
  tbt_rx_verdict_t mac_arb_verdict_b;
  logic mac_arb_frame_start_a;
  logic mac_arb_frame_start_b;
  tbt_mrg_beat_t arb_ext_beat_c3;
  logic ext_arb_ready;
  tbt_verdict_t arb_all_verdict;
  tbt_chan_status_t [NUM_CHANNELS_P-1:0] arb_all_chan_status;
  tbt_msg_token_t ext_book_token_c6;
  tbt_size_token_t ext_book_size;
  logic book_ext_hold;

  // Decision path
  tbt_book_lane_t [NUM_LANES_P-1:0] book_lane_msg_c8;
  tbt_limit_upd_t [NUM_LANES_P-1:0] book_lane_limit;
  tbt_remap_t [NUM_LANES_P-1:0] book_lane_remap;
  logic [NUM_LANES_P-1:0] lane_time_parity;
  tbt_slot_upd_t book_risk_slot_upd;
  logic risk_book_slot_done;
  tbt_book_stat_t book_time_stat;
  tbt_lane_action_t [NUM_LANES_P-1:0] lane_risk_action_c21;
  tbt_pos_read_t [NUM_LANES_P-1:0] lane_risk_pos_rd;
  tbt_pos_pair_t [NUM_LANES_P-1:0] risk_lane_pos;
  tbt_risk_result_t [NUM_LANES_P-1:0] risk_lane_result;
  tbt_order_entry_t [2*NUM_LANES_P-1:0] risk_ord_push_c23;
  logic risk_ord_kill;

  // Order path
  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue;
  tbt_order_done_t ord_risk_done;
  logic [QUEUE_IDX_W:0] ord_risk_free;
  logic ord_lane_halt_valid;
  logic [PAIR_W-1:0] ord_lane_halt_pair;

  // Control and events
  tbt_ctrl #(
      .NUM_LANES_P      (NUM_LANES_P),
      .NUM_INSTRUMENTS_P(NUM_INSTRUMENTS_P),
      .NUM_PAIRS_P      (NUM_PAIRS_P),
      .NUM_SESSIONS_P   (NUM_SESSIONS_P),
      .NUM_CHANNELS_P   (NUM_CHANNELS_P),
      .NUM_TEMPLATES_P  (NUM_TEMPLATES_P)
  ) u_ctrl (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .ctrl_unit_req      (ctrl_unit_req),
      .unit_ctrl_rsp      (unit_ctrl_rsp),
      .ctrl_lane_req      (ctrl_lane_req),
      .lane_ctrl_rsp      (lane_ctrl_rsp),
      .unit_ctrl_evt      (unit_ctrl_evt),
      .unit_ctrl_evt_valid(unit_ctrl_evt_valid),
      .ctrl_unit_evt_ready(ctrl_unit_evt_ready),
      .unit_ctrl_evt_drop (unit_ctrl_evt_drop),
      .time_all_tod       (time_all_tod),
      .ctrl_time_evt_drop (ctrl_time_evt_drop),
      .m_axis_evt_tdata   (m_axis_evt_tdata),
      .m_axis_evt_tvalid  (m_axis_evt_tvalid),
      .m_axis_evt_tready  (m_axis_evt_tready),
      .m_axis_evt_tlast   (m_axis_evt_tlast),
      .irq                (irq)
  );

  // Time and statistics
  tbt_host_rsp_t time_ctrl_rsp;

  tbt_time_stats u_time_stats (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .host_req              (ctrl_unit_req[WIN_TIME]),
      .host_rsp              (time_ctrl_rsp),
      .ord_time_sample_valid (ord_time_sample_valid),
      .ord_time_sample_cycles(ord_time_sample_cycles),
      .mac_time_verdict_a    (mac_arb_verdict_a),
      .mac_time_verdict_b    (mac_arb_verdict_b),
      .arb_time_stat         (arb_time_stat),
      .book_time_stat        (book_time_stat),
      .lane_time_parity      (lane_time_parity),
      .risk_time_stat        (risk_time_stat),
      .ord_time_stat         (ord_time_stat),
      .ctrl_time_evt_drop    (ctrl_time_evt_drop),
      .time_all_tod          (time_all_tod),
      .time_all_cycle        (time_all_cycle)
  );

  // Feed receive, lines A and B
  tbt_host_rsp_t rx_a_ctrl_rsp;
  tbt_host_rsp_t rx_b_ctrl_rsp;

  tbt_rx_mac #(
      .LINE(0)
  ) u_rx_mac_a (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .host_req           (ctrl_unit_req[WIN_RX_A]),
      .host_rsp           (rx_a_ctrl_rsp),
      .feed_rxd           (feed_a_rxd),
      .feed_rxc           (feed_a_rxc),
      .ext_mac_seq_cfg    (ext_mac_seq_cfg),
      .mac_arb_beat       (mac_arb_beat_a_c2),
      .mac_arb_seq        (mac_arb_seq_a),
      .mac_arb_verdict    (mac_arb_verdict_a),
      .mac_arb_frame_start(mac_arb_frame_start_a)
  );

  tbt_rx_mac #(
      .LINE(1)
  ) u_rx_mac_b (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .host_req           (ctrl_unit_req[WIN_RX_B]),
      .host_rsp           (rx_b_ctrl_rsp),
      .feed_rxd           (feed_b_rxd),
      .feed_rxc           (feed_b_rxc),
      .ext_mac_seq_cfg    (ext_mac_seq_cfg),
      .mac_arb_beat       (mac_arb_beat_b_c2),
      .mac_arb_seq        (mac_arb_seq_b),
      .mac_arb_verdict    (mac_arb_verdict_b),
      .mac_arb_frame_start(mac_arb_frame_start_b)
  );

  // Line arbiter and sequence tracker
  tbt_host_rsp_t arb_ctrl_rsp;
  tbt_chan_status_t arb_chan_status[NUM_CHANNELS_P];

  tbt_line_arb #(
      .NUM_CHANNELS (NUM_CHANNELS_P),
      .REPLAY_BYTES (REPLAY_BYTES_P),
      .REPLAY_FRAMES(REPLAY_FRAMES_P)
  ) u_line_arb (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .host_req             (ctrl_unit_req[WIN_ARB]),
      .host_rsp             (arb_ctrl_rsp),
      .evt                  (unit_ctrl_evt[EVT_SRC_ARB]),
      .evt_valid            (unit_ctrl_evt_valid[EVT_SRC_ARB]),
      .evt_ready            (ctrl_unit_evt_ready[EVT_SRC_ARB]),
      .evt_drop             (unit_ctrl_evt_drop[EVT_SRC_ARB]),
      .mac_arb_beat_a_c2    (mac_arb_beat_a_c2),
      .mac_arb_beat_b_c2    (mac_arb_beat_b_c2),
      .mac_arb_seq_a        (mac_arb_seq_a),
      .mac_arb_seq_b        (mac_arb_seq_b),
      .mac_arb_verdict_a    (mac_arb_verdict_a),
      .mac_arb_verdict_b    (mac_arb_verdict_b),
      .mac_arb_frame_start_a(mac_arb_frame_start_a),
      .mac_arb_frame_start_b(mac_arb_frame_start_b),
      .ext_arb_ready        (ext_arb_ready),
      .arb_ext_beat_c3      (arb_ext_beat_c3),
      .arb_all_verdict      (arb_all_verdict),
      .arb_all_chan_status  (arb_chan_status),
      .arb_time_stat        (arb_time_stat)
  );

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS_P; c++) begin
      arb_all_chan_status[c] = arb_chan_status[c];
    end
  end

  // Message extractor
  tbt_host_rsp_t ext_ctrl_rsp;
  logic ext_evt_drop;

  tbt_msg_extract #(
      .NUM_TEMPLATES  (NUM_TEMPLATES_P),
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS_P)
  ) u_msg_extract (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .host_req       (ctrl_unit_req[WIN_EXTRACT]),
      .host_rsp       (ext_ctrl_rsp),
      .evt            (unit_ctrl_evt[EVT_SRC_EXTRACT]),
      .evt_valid      (unit_ctrl_evt_valid[EVT_SRC_EXTRACT]),
      .evt_ready      (ctrl_unit_evt_ready[EVT_SRC_EXTRACT]),
      .evt_drop       (ext_evt_drop),
      .time_all_cycle (time_all_cycle),
      .arb_all_verdict(arb_all_verdict),
      .arb_ext_beat   (arb_ext_beat_c3),
      .ext_arb_ready  (ext_arb_ready),
      .ext_book_token (ext_book_token_c6),
      .ext_book_size  (ext_book_size),
      .book_ext_hold  (book_ext_hold),
      .ext_mac_seq_cfg(ext_mac_seq_cfg)
  );

  assign unit_ctrl_evt_drop[EVT_SRC_EXTRACT] = tbt_unit_drop_t'(ext_evt_drop);

  // Speculative top of book
  tbt_host_rsp_t book_ctrl_rsp;

  tbt_book #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS_P),
      .NUM_LANES      (NUM_LANES_P)
  ) u_book (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .host_req           (ctrl_unit_req[WIN_BOOK]),
      .host_rsp           (book_ctrl_rsp),
      .evt                (unit_ctrl_evt[EVT_SRC_BOOK]),
      .evt_valid          (unit_ctrl_evt_valid[EVT_SRC_BOOK]),
      .evt_ready          (ctrl_unit_evt_ready[EVT_SRC_BOOK]),
      .evt_drop           (unit_ctrl_evt_drop[EVT_SRC_BOOK]),
      .ext_book_token     (ext_book_token_c6),
      .ext_book_size      (ext_book_size),
      .book_ext_hold      (book_ext_hold),
      .arb_all_verdict    (arb_all_verdict),
      .book_lane_msg      (book_lane_msg_c8),
      .book_lane_limit    (book_lane_limit),
      .book_lane_remap    (book_lane_remap),
      .book_risk_slot_upd (book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .book_time_stat     (book_time_stat)
  );

  // Pair lanes
  logic [NUM_LANES_P-1:0] lane_evt_drop;

  for (genvar lane = 0; lane < NUM_LANES_P; lane++) begin : g_lane
    tbt_pair_lane #(
        .LANE    (lane),
        .NUM_ROWS(NUM_ROWS)
    ) u_pair_lane (
        .clk                (clk),
        .rst_n              (rst_sync_n),
        .host_req           (ctrl_lane_req[lane]),
        .host_rsp           (lane_ctrl_rsp[lane]),
        .evt                (unit_ctrl_evt[EVT_SRC_LANE0+lane]),
        .evt_valid          (unit_ctrl_evt_valid[EVT_SRC_LANE0+lane]),
        .evt_ready          (ctrl_unit_evt_ready[EVT_SRC_LANE0+lane]),
        .evt_drop           (lane_evt_drop[lane]),
        .book_lane_msg      (book_lane_msg_c8[lane]),
        .book_lane_limit    (book_lane_limit[lane]),
        .book_lane_remap    (book_lane_remap[lane]),
        .arb_all_verdict    (arb_all_verdict),
        .arb_all_chan_status(arb_all_chan_status),
        .risk_lane_result   (risk_lane_result[lane]),
        .risk_lane_pos      (risk_lane_pos[lane]),
        .ord_all_queue      (ord_all_queue),
        .ord_lane_halt_valid(ord_lane_halt_valid),
        .ord_lane_halt_pair (ord_lane_halt_pair),
        .lane_risk_action   (lane_risk_action_c21[lane]),
        .lane_risk_pos_rd   (lane_risk_pos_rd[lane]),
        .lane_time_parity   (lane_time_parity[lane])
    );

    assign unit_ctrl_evt_drop[EVT_SRC_LANE0+lane] = tbt_unit_drop_t'(lane_evt_drop[lane]);
  end

  // Pre-trade risk gate
  tbt_host_rsp_t risk_ctrl_rsp;

  tbt_risk #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS_P),
      .NUM_PAIRS      (NUM_PAIRS_P),
      .NUM_LANES      (NUM_LANES_P)
  ) u_risk (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .host_req           (ctrl_unit_req[WIN_RISK]),
      .host_rsp           (risk_ctrl_rsp),
      .evt                (unit_ctrl_evt[EVT_SRC_RISK]),
      .evt_valid          (unit_ctrl_evt_valid[EVT_SRC_RISK]),
      .evt_ready          (ctrl_unit_evt_ready[EVT_SRC_RISK]),
      .evt_drop           (unit_ctrl_evt_drop[EVT_SRC_RISK]),
      .arb_all_verdict    (arb_all_verdict),
      .arb_all_chan_status(arb_all_chan_status),
      .lane_risk_action   (lane_risk_action_c21),
      .lane_risk_pos_rd   (lane_risk_pos_rd),
      .ord_all_queue      (ord_all_queue),
      .ord_risk_done      (ord_risk_done),
      .ord_risk_free      (ord_risk_free),
      .book_risk_slot_upd (book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .risk_lane_result   (risk_lane_result),
      .risk_lane_pos      (risk_lane_pos),
      .risk_ord_push      (risk_ord_push_c23),
      .risk_ord_kill      (risk_ord_kill),
      .risk_time_stat     (risk_time_stat)
  );

  // Order builder and transmit MAC
  tbt_host_rsp_t ord_ctrl_rsp;

  tbt_order_tx #(
      .NUM_INSTRUMENTS_P(NUM_INSTRUMENTS_P),
      .NUM_SESSIONS_P   (NUM_SESSIONS_P),
      .NUM_LANES_P      (NUM_LANES_P)
  ) u_order_tx (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .host_req              (ctrl_unit_req[WIN_ORDER]),
      .host_rsp              (ord_ctrl_rsp),
      .evt                   (unit_ctrl_evt[EVT_SRC_ORDER]),
      .evt_valid             (unit_ctrl_evt_valid[EVT_SRC_ORDER]),
      .evt_ready             (ctrl_unit_evt_ready[EVT_SRC_ORDER]),
      .evt_drop              (unit_ctrl_evt_drop[EVT_SRC_ORDER]),
      .time_all_tod          (time_all_tod),
      .time_all_cycle        (time_all_cycle),
      .risk_ord_push         (risk_ord_push_c23),
      .risk_ord_kill         (risk_ord_kill),
      .arb_all_verdict       (arb_all_verdict),
      .s_axis_host_tdata     (s_axis_host_tdata),
      .s_axis_host_tkeep     (s_axis_host_tkeep),
      .s_axis_host_tlast     (s_axis_host_tlast),
      .s_axis_host_tuser     (s_axis_host_tuser),
      .s_axis_host_tvalid    (s_axis_host_tvalid),
      .s_axis_host_tready    (s_axis_host_tready),
      .ord_txd               (ord_txd),
      .ord_txc               (ord_txc),
      .ord_all_queue         (ord_all_queue),
      .ord_risk_done         (ord_risk_done),
      .ord_risk_free         (ord_risk_free),
      .ord_lane_halt_valid   (ord_lane_halt_valid),
      .ord_lane_halt_pair    (ord_lane_halt_pair),
      .ord_time_sample_valid (ord_time_sample_valid),
      .ord_time_sample_cycles(ord_time_sample_cycles),
      .ord_time_stat         (ord_time_stat)
  );

  // The receive MACs raise no events of their own
  assign unit_ctrl_evt[EVT_SRC_RX_A] = '0;
  assign unit_ctrl_evt_valid[EVT_SRC_RX_A] = 1'b0;
  assign unit_ctrl_evt_drop[EVT_SRC_RX_A] = '0;
  assign unit_ctrl_evt[EVT_SRC_RX_B] = '0;
  assign unit_ctrl_evt_valid[EVT_SRC_RX_B] = 1'b0;
  assign unit_ctrl_evt_drop[EVT_SRC_RX_B] = '0;

  // Answers per window; a window with no unit answers at once with an error

  always_comb begin
    for (int w = 0; w < 16; w++) begin
      unit_ctrl_rsp[w] = '{ready: ctrl_unit_req[w].valid, error: 1'b1, rdata: 32'd0};
    end
    unit_ctrl_rsp[WIN_RX_A] = rx_a_ctrl_rsp;
    unit_ctrl_rsp[WIN_RX_B] = rx_b_ctrl_rsp;
    unit_ctrl_rsp[WIN_ARB] = arb_ctrl_rsp;
    unit_ctrl_rsp[WIN_EXTRACT] = ext_ctrl_rsp;
    unit_ctrl_rsp[WIN_BOOK] = book_ctrl_rsp;
    unit_ctrl_rsp[WIN_RISK] = risk_ctrl_rsp;
    unit_ctrl_rsp[WIN_ORDER] = ord_ctrl_rsp;
    unit_ctrl_rsp[WIN_TIME] = time_ctrl_rsp;
  end

endmodule
