// Order builder and transmit MAC. Issued orders wait in the queue until they are ready and the
// port is free, then go out as one frame each: the session header, the instrument's body with
// side, price, size and order ID patched in, and the FCS. Host frames fill the port when no order
// is ready.
module tbt_order_tx
  import tbt_pkg::*;
  import tbt_order_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS_P = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned NUM_SESSIONS_P    = tbt_pkg::NUM_SESSIONS,
    parameter int unsigned NUM_LANES_P       = tbt_pkg::NUM_LANES
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  tbt_host_req_t                host_req,
    output tbt_host_rsp_t                host_rsp,
    output tbt_event_t                   evt,
    output logic                         evt_valid,
    input  logic                         evt_ready,
    output tbt_unit_drop_t               evt_drop,
    input  logic           [ TIME_W-1:0] time_all_tod,
    input  logic           [STAMP_W-1:0] time_all_cycle,

    input tbt_order_entry_t [2*NUM_LANES_P-1:0] risk_ord_push,
    input logic                                 risk_ord_kill,
    input tbt_verdict_t                         arb_all_verdict,

    input  logic [63:0] s_axis_host_tdata,
    input  logic [ 7:0] s_axis_host_tkeep,
    input  logic        s_axis_host_tlast,
    input  logic [ 2:0] s_axis_host_tuser,
    input  logic        s_axis_host_tvalid,
    output logic        s_axis_host_tready,

    output logic             [     XGMII_DATA_W-1:0] ord_txd,
    output logic             [     XGMII_CTRL_W-1:0] ord_txc,
    output tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    output tbt_order_done_t                          ord_risk_done,
    output logic             [        QUEUE_IDX_W:0] ord_risk_free,
    output logic                                     ord_lane_halt_valid,
    output logic             [           PAIR_W-1:0] ord_lane_halt_pair,
    output logic                                     ord_time_sample_valid,
    output logic             [          STAMP_W-1:0] ord_time_sample_cycles,
    output tbt_order_stat_t                          ord_time_stat
);

  // Queue
  tbt_order_next_t queue_build_next;
  logic queue_build_next_ready;
  logic queue_build_partner_wait;
  logic build_queue_start;
  logic build_queue_remove;

  // Store
  logic build_store_re;
  logic [STORE_ADDR_W-1:0] build_store_addr;
  logic [64:0] store_build_word;
  logic store_build_desc_valid;
  tbt_host_desc_t store_build_desc;
  logic build_store_pop;
  logic build_store_free;
  logic [STORE_ADDR_W:0] build_store_free_words;
  logic store_events_drop;
  logic [SESSION_W-1:0] store_events_drop_session;
  logic [FRAME_LEN_W-1:0] store_events_drop_bytes;
  logic [$clog2(STORE_DESCS):0] store_host_frames;
  logic [STORE_ADDR_W:0] store_host_words;
  logic host_store_inject;
  logic store_host_row_written;

  // Tables
  logic build_host_body_re;
  logic [INST_W-1:0] build_host_body_addr;
  logic [BODY_W+16:0] host_build_body;
  tbt_session_bank_t [NUM_SESSIONS_P-1:0] host_build_bank;
  logic [NUM_SESSIONS_P-1:0][31:0] host_build_snd_nxt;
  logic [NUM_SESSIONS_P-1:0][15:0] host_build_ip_id;
  logic [31:0] host_build_order_id;
  logic [NUM_SESSIONS_P-1:0] build_host_session_busy;
  logic build_host_order_start;
  logic [SESSION_W-1:0] build_host_start_session;
  logic build_host_snd_commit;
  logic [SESSION_W-1:0] build_host_snd_session;
  logic [31:0] build_host_snd_value;

  // Transmit
  tbt_tx_word_t build_mac_word;
  logic build_mac_abort;
  logic mac_build_fcs_done;
  logic mac_build_start_loaded;

  // Results
  logic build_events_end;
  logic build_events_order;
  logic build_events_aborted;
  tbt_abort_e build_events_reason;
  logic [PAIR_W-1:0] build_events_pair;
  logic [INST_W-1:0] build_events_instrument;
  logic [EPOCH_W-1:0] build_events_epoch;
  tbt_emask_t build_events_dep;
  logic [STAMP_W-1:0] build_events_stamp;
  logic [SESSION_W-1:0] build_events_session;
  logic [31:0] build_events_order_id;
  logic [TIME_W-1:0] build_events_tod;
  logic [STAMP_W-1:0] build_events_latency;
  logic events_host_unverified;
  logic end_parity;
  logic end_order_sent;
  logic end_order_aborted;
  logic end_frame_sent;
  logic [QUEUE_IDX_W:0] queue_used;

  tbt_order_queue #(
      .NUM_LANES_P(NUM_LANES_P)
  ) u_queue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .risk_ord_push           (risk_ord_push),
      .risk_ord_kill           (risk_ord_kill),
      .arb_all_verdict         (arb_all_verdict),
      .build_queue_start       (build_queue_start),
      .build_queue_remove      (build_queue_remove),
      .ord_all_queue           (ord_all_queue),
      .ord_risk_free           (ord_risk_free),
      .queue_build_next        (queue_build_next),
      .queue_build_next_ready  (queue_build_next_ready),
      .queue_build_partner_wait(queue_build_partner_wait)
  );

  tbt_order_store u_store (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .s_axis_host_tdata        (s_axis_host_tdata),
      .s_axis_host_tkeep        (s_axis_host_tkeep),
      .s_axis_host_tlast        (s_axis_host_tlast),
      .s_axis_host_tuser        (s_axis_host_tuser),
      .s_axis_host_tvalid       (s_axis_host_tvalid),
      .s_axis_host_tready       (s_axis_host_tready),
      .host_store_inject        (host_store_inject),
      .store_host_row_written   (store_host_row_written),
      .build_store_re           (build_store_re),
      .build_store_addr         (build_store_addr),
      .store_build_word         (store_build_word),
      .store_build_desc_valid   (store_build_desc_valid),
      .store_build_desc         (store_build_desc),
      .build_store_pop          (build_store_pop),
      .build_store_free         (build_store_free),
      .build_store_free_words   (build_store_free_words),
      .store_events_drop        (store_events_drop),
      .store_events_drop_session(store_events_drop_session),
      .store_events_drop_bytes  (store_events_drop_bytes),
      .store_host_frames        (store_host_frames),
      .store_host_words         (store_host_words)
  );

  // Counter pulses
  assign end_order_sent = build_events_end && build_events_order && !build_events_aborted;
  assign end_order_aborted = build_events_end && build_events_order && build_events_aborted;
  assign end_frame_sent = build_events_end && !build_events_order && !build_events_aborted;
  assign queue_used = (QUEUE_IDX_W + 1)'(ORDER_QUEUE_DEPTH) - ord_risk_free;
  assign end_parity = build_events_end && build_events_aborted
      && (build_events_reason != ABORT_VERDICT) && (build_events_reason != ABORT_NO_HEADER);

  // The same pulses for the error counters of time and statistics
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_time_stat <= '0;
    end else begin
      ord_time_stat <= '{
          aborted: end_order_aborted,
          unverified: events_host_unverified,
          parity: end_parity
      };
    end
  end

  tbt_order_host #(
      .NUM_INSTRUMENTS_P(NUM_INSTRUMENTS_P),
      .NUM_SESSIONS_P   (NUM_SESSIONS_P)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .host_req(host_req),
      .host_rsp(host_rsp),
      .build_host_body_re(build_host_body_re),
      .build_host_body_addr(build_host_body_addr),
      .host_build_body(host_build_body),
      .host_build_bank(host_build_bank),
      .host_build_snd_nxt(host_build_snd_nxt),
      .host_build_ip_id(host_build_ip_id),
      .host_build_order_id(host_build_order_id),
      .build_host_session_busy(build_host_session_busy),
      .build_host_order_start(build_host_order_start),
      .build_host_start_session(build_host_start_session),
      .build_host_snd_commit(build_host_snd_commit),
      .build_host_snd_session(build_host_snd_session),
      .build_host_snd_value(build_host_snd_value),
      .build_host_order_sent(end_order_sent),
      .build_host_order_aborted(end_order_aborted),
      .build_host_frame_sent(end_frame_sent),
      .build_host_parity(end_parity),
      .store_host_drop(store_events_drop),
      .events_host_unverified(events_host_unverified),
      .queue_host_used(queue_used),
      .store_host_frames(store_host_frames),
      .store_host_words(store_host_words),
      .host_store_inject(host_store_inject),
      .store_host_row_written(store_host_row_written)
  );

  tbt_order_build #(
      .NUM_SESSIONS_P(NUM_SESSIONS_P)
  ) u_build (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .arb_all_verdict         (arb_all_verdict),
      .time_all_tod            (time_all_tod),
      .time_all_cycle          (time_all_cycle),
      .queue_build_next        (queue_build_next),
      .queue_build_next_ready  (queue_build_next_ready),
      .queue_build_partner_wait(queue_build_partner_wait),
      .build_queue_start       (build_queue_start),
      .build_queue_remove      (build_queue_remove),
      .store_build_desc_valid  (store_build_desc_valid),
      .store_build_desc        (store_build_desc),
      .store_build_word        (store_build_word),
      .build_store_re          (build_store_re),
      .build_store_addr        (build_store_addr),
      .build_store_pop         (build_store_pop),
      .build_store_free        (build_store_free),
      .build_store_free_words  (build_store_free_words),
      .build_host_body_re      (build_host_body_re),
      .build_host_body_addr    (build_host_body_addr),
      .host_build_body         (host_build_body),
      .host_build_bank         (host_build_bank),
      .host_build_snd_nxt      (host_build_snd_nxt),
      .host_build_ip_id        (host_build_ip_id),
      .host_build_order_id     (host_build_order_id),
      .build_host_session_busy (build_host_session_busy),
      .build_host_order_start  (build_host_order_start),
      .build_host_start_session(build_host_start_session),
      .build_host_snd_commit   (build_host_snd_commit),
      .build_host_snd_session  (build_host_snd_session),
      .build_host_snd_value    (build_host_snd_value),
      .build_mac_word          (build_mac_word),
      .build_mac_abort         (build_mac_abort),
      .mac_build_fcs_done      (mac_build_fcs_done),
      .mac_build_start_loaded  (mac_build_start_loaded),
      .ord_risk_done           (ord_risk_done),
      .build_events_end        (build_events_end),
      .build_events_order      (build_events_order),
      .build_events_aborted    (build_events_aborted),
      .build_events_reason     (build_events_reason),
      .build_events_pair       (build_events_pair),
      .build_events_instrument (build_events_instrument),
      .build_events_epoch      (build_events_epoch),
      .build_events_dep        (build_events_dep),
      .build_events_stamp      (build_events_stamp),
      .build_events_session    (build_events_session),
      .build_events_order_id   (build_events_order_id),
      .build_events_tod        (build_events_tod),
      .build_events_latency    (build_events_latency),
      .ord_time_sample_valid   (ord_time_sample_valid),
      .ord_time_sample_cycles  (ord_time_sample_cycles)
  );

  tbt_order_mac u_mac (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .build_mac_word        (build_mac_word),
      .build_mac_abort       (build_mac_abort),
      .mac_build_fcs_done    (mac_build_fcs_done),
      .mac_build_start_loaded(mac_build_start_loaded),
      .ord_txd               (ord_txd),
      .ord_txc               (ord_txc)
  );

  tbt_order_events u_events (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .arb_all_verdict          (arb_all_verdict),
      .build_events_end         (build_events_end),
      .build_events_order       (build_events_order),
      .build_events_aborted     (build_events_aborted),
      .build_events_reason      (build_events_reason),
      .build_events_pair        (build_events_pair),
      .build_events_instrument  (build_events_instrument),
      .build_events_epoch       (build_events_epoch),
      .build_events_dep         (build_events_dep),
      .build_events_stamp       (build_events_stamp),
      .build_events_session     (build_events_session),
      .build_events_order_id    (build_events_order_id),
      .build_events_tod         (build_events_tod),
      .build_events_latency     (build_events_latency),
      .store_events_drop        (store_events_drop),
      .store_events_drop_session(store_events_drop_session),
      .store_events_drop_bytes  (store_events_drop_bytes),
      .ord_lane_halt_valid      (ord_lane_halt_valid),
      .ord_lane_halt_pair       (ord_lane_halt_pair),
      .events_host_unverified   (events_host_unverified),
      .evt                      (evt),
      .evt_valid                (evt_valid),
      .evt_ready                (evt_ready),
      .evt_drop                 (evt_drop)
  );

endmodule
