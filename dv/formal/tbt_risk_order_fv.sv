// Risk gate and order builder together: kill and heartbeat stop bounds (PROOF 5), passed orders
// only and one pending action a pair (PROOF 3)
module tbt_risk_order_fv
  import tbt_pkg::*;
#(
    parameter int unsigned PROOF             = 5,
    parameter int unsigned NUM_INSTRUMENTS_P = 4,
    parameter int unsigned NUM_PAIRS_P       = 2,
    parameter int unsigned NUM_SESSIONS_P    = 2,
    parameter int unsigned NUM_LANES_P       = 4
) (
    input logic                                clk,
    input tbt_host_req_t                       risk_host_req,
    input tbt_host_req_t                       ord_host_req,
    input logic                                risk_evt_ready,
    input logic                                ord_evt_ready,
    input logic             [      TIME_W-1:0] time_all_tod,
    input logic             [     STAMP_W-1:0] time_all_cycle,
    input tbt_verdict_t                        arb_all_verdict,
    input tbt_chan_status_t [NUM_CHANNELS-1:0] arb_all_chan_status,
    input tbt_lane_action_t [ NUM_LANES_P-1:0] lane_risk_action,
    input tbt_pos_read_t    [ NUM_LANES_P-1:0] lane_risk_pos_rd,
    input tbt_slot_upd_t                       book_risk_slot_upd
);

  localparam int unsigned KILL_START_BOUND = 2;
  localparam int unsigned KILL_WORD_BOUND = 4;
  localparam int unsigned OUT_W = 6;

  logic rst_n;
  logic started_q;

  // Risk gate
  tbt_host_rsp_t risk_host_rsp;
  tbt_event_t risk_evt;
  logic risk_evt_valid;
  tbt_unit_drop_t risk_evt_drop;
  logic risk_book_slot_done;
  tbt_risk_result_t [NUM_LANES_P-1:0] risk_lane_result;
  tbt_pos_pair_t [NUM_LANES_P-1:0] risk_lane_pos;
  tbt_order_entry_t [2*NUM_LANES_P-1:0] risk_ord_push;
  logic risk_ord_kill;
  tbt_risk_stat_t risk_time_stat;

  // Order builder
  tbt_host_rsp_t ord_host_rsp;
  tbt_event_t ord_evt;
  logic ord_evt_valid;
  tbt_unit_drop_t ord_evt_drop;
  logic s_axis_host_tready;
  logic [XGMII_DATA_W-1:0] ord_txd;
  logic [XGMII_CTRL_W-1:0] ord_txc;
  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue;
  tbt_order_done_t ord_risk_done;
  logic [QUEUE_IDX_W:0] ord_risk_free;
  logic ord_lane_halt_valid;
  logic [PAIR_W-1:0] ord_lane_halt_pair;
  logic ord_time_sample_valid;
  logic [STAMP_W-1:0] ord_time_sample_cycles;
  tbt_order_stat_t ord_time_stat;

  tbt_risk #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS_P),
      .NUM_PAIRS      (NUM_PAIRS_P),
      .NUM_LANES      (NUM_LANES_P)
  ) u_risk (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_req           (risk_host_req),
      .host_rsp           (risk_host_rsp),
      .evt                (risk_evt),
      .evt_valid          (risk_evt_valid),
      .evt_ready          (risk_evt_ready),
      .evt_drop           (risk_evt_drop),
      .arb_all_verdict    (arb_all_verdict),
      .arb_all_chan_status(arb_all_chan_status),
      .lane_risk_action   (lane_risk_action),
      .lane_risk_pos_rd   (lane_risk_pos_rd),
      .ord_all_queue      (ord_all_queue),
      .ord_risk_done      (ord_risk_done),
      .ord_risk_free      (ord_risk_free),
      .book_risk_slot_upd (book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .risk_lane_result   (risk_lane_result),
      .risk_lane_pos      (risk_lane_pos),
      .risk_ord_push      (risk_ord_push),
      .risk_ord_kill      (risk_ord_kill),
      .risk_time_stat     (risk_time_stat)
  );

  tbt_order_tx #(
      .NUM_INSTRUMENTS_P(NUM_INSTRUMENTS_P),
      .NUM_SESSIONS_P   (NUM_SESSIONS_P),
      .NUM_LANES_P      (NUM_LANES_P)
  ) u_order (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .host_req              (ord_host_req),
      .host_rsp              (ord_host_rsp),
      .evt                   (ord_evt),
      .evt_valid             (ord_evt_valid),
      .evt_ready             (ord_evt_ready),
      .evt_drop              (ord_evt_drop),
      .time_all_tod          (time_all_tod),
      .time_all_cycle        (time_all_cycle),
      .risk_ord_push         (risk_ord_push),
      .risk_ord_kill         (risk_ord_kill),
      .arb_all_verdict       (arb_all_verdict),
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
      .ord_time_sample_cycles(ord_time_sample_cycles),
      .ord_time_stat         (ord_time_stat)
  );

  // Reset in the first cycle only
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Host requests hold until answered
  logic risk_wait_q;
  logic ord_wait_q;
  tbt_host_req_t risk_req_q;
  tbt_host_req_t ord_req_q;

  always_ff @(posedge clk) begin
    risk_wait_q <= rst_n && risk_host_req.valid && !risk_host_rsp.ready;
    ord_wait_q  <= rst_n && ord_host_req.valid && !ord_host_rsp.ready;
    risk_req_q  <= risk_host_req;
    ord_req_q   <= ord_host_req;
  end

  // Slot updates: at most one outstanding
  logic slot_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_open_q <= 1'b0;
    end else if (book_risk_slot_upd.valid) begin
      slot_open_q <= 1'b1;
    end else if (risk_book_slot_done) begin
      slot_open_q <= 1'b0;
    end
  end

  // Lane actions: a lane's own pairs, one action in flight a pair
  localparam int unsigned WINDOW = 3;

  logic [NUM_PAIRS_P-1:0] acted;
  tbt_emask_t [NUM_PAIRS_P-1:0] acted_dep;
  logic [NUM_PAIRS_P-1:0] listed;
  logic [NUM_PAIRS_P-1:0] listed_q;

  always_comb begin
    acted     = '0;
    acted_dep = '0;
    listed    = '0;
    for (int lane = 0; lane < NUM_LANES_P; lane++) begin
      for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
        if (lane_risk_action[lane].valid && lane_risk_action[lane].pair == PAIR_W'(pair)) begin
          acted[pair] = 1'b1;
          acted_dep[pair] |= lane_risk_action[lane].dep;
        end
      end
    end
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
        listed[pair] |= ord_all_queue[i].valid && ord_all_queue[i].pair == PAIR_W'(pair);
      end
    end
  end

  always_ff @(posedge clk) begin
    listed_q <= rst_n ? listed : '0;
  end

  // Actions of the last three cycles that no bad verdict has removed, good ids cleared as they come
  logic [WINDOW-1:0][NUM_PAIRS_P-1:0] pending_q;
  tbt_emask_t [WINDOW-1:0][NUM_PAIRS_P-1:0] pending_dep_q;

  always_ff @(posedge clk) begin
    for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
      if (!rst_n) begin
        for (int age = 0; age < WINDOW; age++) begin
          pending_q[age][pair] <= 1'b0;
          pending_dep_q[age][pair] <= '0;
        end
      end else begin
        pending_q[0][pair] <= acted[pair] && ((acted_dep[pair] & arb_all_verdict.bad) == '0);
        pending_dep_q[0][pair] <= acted_dep[pair] & ~arb_all_verdict.good;
        for (int age = 1; age < WINDOW; age++) begin
          pending_q[age][pair] <= pending_q[age-1][pair]
              && ((pending_dep_q[age-1][pair] & arb_all_verdict.bad) == '0);
          pending_dep_q[age][pair] <= pending_dep_q[age-1][pair] & ~arb_all_verdict.good;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((arb_all_verdict.good & arb_all_verdict.bad) == '0);
      if (risk_wait_q) begin
        assume (risk_host_req == risk_req_q);
      end
      if (ord_wait_q) begin
        assume (ord_host_req == ord_req_q);
      end
      assume (!(slot_open_q && book_risk_slot_upd.valid && !risk_book_slot_done));
      for (int lane = 0; lane < NUM_LANES_P; lane++) begin
        if (lane_risk_action[lane].valid) begin
          assume (lane_risk_action[lane].pair < PAIR_W'(NUM_PAIRS_P));
          assume (lane_risk_action[lane].pair[LANE_W-1:0] == LANE_W'(lane));
          for (int leg = 0; leg < 2; leg++) begin
            assume (lane_risk_action[lane].leg[leg].instrument < INST_W'(NUM_INSTRUMENTS_P));
            assume (lane_risk_action[lane].leg[leg].session < SESSION_W'(NUM_SESSIONS_P));
          end
        end
      end
      if (PROOF == 3) begin
        assume ((acted & (pending_q[0] | pending_q[1] | pending_q[2] | listed_q)) == '0);
      end
    end
  end

  generate
    if (PROOF == 5) begin : g_stop
      // Kill: w is the cycle the window takes a CONTROL write with bit 0 set
      logic kill_write;
      logic control_write;
      logic kill_armed_q;
      logic [2:0] kill_age_q;
      logic order_start_q;
      logic order_start_2q;
      logic start_word;

      assign control_write = u_risk.u_host.host_write
          && risk_host_req.addr == u_risk.u_host.CONTROL;
      assign kill_write = control_write && risk_host_req.wdata[0];
      assign start_word = (ord_txc == 8'h01) && (ord_txd[7:0] == XGMII_START);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          kill_armed_q <= 1'b0;
          kill_age_q   <= '0;
        end else if (control_write) begin
          kill_armed_q <= kill_write;
          kill_age_q   <= 3'd1;
        end else if (kill_armed_q && kill_age_q != '1) begin
          kill_age_q <= kill_age_q + 3'd1;
        end
      end

      always_ff @(posedge clk) begin
        order_start_q  <= rst_n && u_order.u_build.start_order;
        order_start_2q <= rst_n && order_start_q;
      end

      // Heartbeat: h is the cycle of the last HEARTBEAT write taken, W the window
      logic heartbeat_write;
      logic enable_q;
      logic [31:0] window_q;
      logic [31:0] count_q;
      logic lapse_q;
      logic [3:0] lapse_age_q;

      assign heartbeat_write = u_risk.u_host.host_write
          && risk_host_req.addr == u_risk.u_host.HEARTBEAT;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          enable_q <= 1'b0;
          window_q <= '0;
        end else if (u_risk.u_host.host_write) begin
          if (control_write) begin
            enable_q <= risk_host_req.wdata[1];
          end
          if (risk_host_req.addr == u_risk.u_host.HEARTBEAT_WINDOW) begin
            window_q <= risk_host_req.wdata;
          end
        end
      end

      always_ff @(posedge clk) begin
        if (!rst_n || heartbeat_write || !enable_q) begin
          count_q <= '0;
          lapse_q <= 1'b0;
          lapse_age_q <= '0;
        end else begin
          if (count_q != '1) begin
            count_q <= count_q + 32'd1;
          end
          if (count_q >= window_q) begin
            lapse_q <= 1'b1;
          end
          if (lapse_q && lapse_age_q != '1) begin
            lapse_age_q <= lapse_age_q + 4'd1;
          end
        end
      end

      // Invariants the induction needs
      always_comb begin
        if (rst_n) begin
          kill_mirror : assert (!kill_armed_q || u_risk.kill_switch);
          kill_output : assert (!(kill_armed_q && kill_age_q >= 3'd2) || risk_ord_kill);
          enable_mirror : assert (enable_q == u_risk.u_host.heartbeat_enable);
          window_mirror : assert (window_q == u_risk.u_host.heartbeat_window);
          count_mirror : assert (count_q == u_risk.u_host.heartbeat_count);
          lapse_mirror : assert (lapse_q == u_risk.heartbeat_lapse);
          lapse_age_zero : assert (lapse_q || lapse_age_q == '0);
          lapse_output : assert (!(lapse_q && lapse_age_q >= 4'd1) || risk_ord_kill);
        end
      end

      // Stop bounds: no order start from w+2 (h+W+3), no order start word from w+4 (h+W+5)
      always_comb begin
        if (rst_n) begin
          kill_no_start :
          assert (!(kill_armed_q && kill_age_q >= 3'(KILL_START_BOUND)
                    && u_order.u_build.start_order));
          kill_no_start_word :
          assert (!(kill_armed_q && kill_age_q >= 3'(KILL_WORD_BOUND) && start_word
                    && order_start_2q));
          lapse_no_start :
          assert (!(lapse_q && lapse_age_q >= 4'd1 && u_order.u_build.start_order));
          lapse_no_start_word :
          assert (!(lapse_q && lapse_age_q >= 4'd3 && start_word && order_start_2q));
        end
      end
    end

    if (PROOF == 3) begin : g_pass
      // Legs passed by the gate less legs sent, per pair
      logic [NUM_PAIRS_P-1:0][OUT_W-1:0] outstanding_q;
      logic [NUM_PAIRS_P-1:0][4:0] listed_count;
      logic [NUM_PAIRS_P-1:0][3:0] pushed_count;

      always_comb begin
        listed_count = '0;
        pushed_count = '0;
        for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
          for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
            listed_count[pair] += 5'(ord_all_queue[i].valid
                                     && ord_all_queue[i].pair == PAIR_W'(pair));
          end
          for (int slot = 0; slot < 2 * NUM_LANES_P; slot++) begin
            pushed_count[pair] += 4'(risk_ord_push[slot].valid
                                     && risk_ord_push[slot].pair == PAIR_W'(pair));
          end
        end
      end

      always_ff @(posedge clk) begin
        for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
          logic [OUT_W:0] next;
          next = {1'b0, outstanding_q[pair]} + (OUT_W + 1)'(pushed_count[pair]);
          if (ord_risk_done.valid && !ord_risk_done.aborted
              && ord_risk_done.pair == PAIR_W'(pair) && next != '0) begin
            next = next - 1'b1;
          end
          if (!rst_n) begin
            outstanding_q[pair] <= '0;
          end else begin
            outstanding_q[pair] <= next[OUT_W] ? '1 : next[OUT_W-1:0];
          end
        end
      end

      // Invariants the induction needs: the order on the wire and a done are listed as started
      function automatic logic started_listed(input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] queue,
                                              input logic [PAIR_W-1:0] pair);
        logic found;
        found = 1'b0;
        for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
          found |= queue[i].valid && queue[i].started && queue[i].pair == pair;
        end
        return found;
      endfunction

      logic [QUEUE_IDX_W:0] started_count;

      always_comb begin
        started_count = '0;
        for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
          started_count += (QUEUE_IDX_W + 1)'(ord_all_queue[i].valid && ord_all_queue[i].started);
        end
      end

      always_comb begin
        if (rst_n) begin
          one_started : assert (started_count <= 1);
          no_host_frame :
          assert (u_order.u_store.desc_count_q == '0 && !u_order.u_store.pending_q.valid);
          order_context : assert (!u_order.u_build.busy_q || u_order.u_build.ctx_order_q);
          order_live : assert (u_order.u_build.busy_q || !u_order.u_build.live_q);
          order_length :
          assert (!u_order.u_build.busy_q
                  || (u_order.u_build.last_q == tbt_order_pkg::ORDER_LAST_WORD
                      && u_order.u_build.last_bytes_q == tbt_order_pkg::ORDER_LAST_BYTES
                      && u_order.u_build.word_q <= tbt_order_pkg::ORDER_LAST_WORD + 2));
          start_held :
          assert (u_order.u_build.build_mac_word.kind != tbt_order_pkg::WORD_START
                  || (u_order.u_build.busy_q && u_order.u_build.live_q
                      && u_order.u_build.word_q == 1));
          mac_with_builder :
          assert (!u_order.u_mac.in_frame_q
                  || (u_order.u_build.busy_q && u_order.u_build.live_q
                      && u_order.u_build.word_q >= 2
                      && u_order.u_build.word_q <= tbt_order_pkg::ORDER_LAST_WORD + 2));
          mac_pending : assert (u_order.u_mac.pending_q == '0 || u_order.u_mac.pending_q == 3'd2);
          mac_tail :
          assert (u_order.u_mac.pending_q == '0
                  || (u_order.u_build.build_mac_word.kind == tbt_order_pkg::WORD_TAIL
                      && u_order.u_build.word_q == tbt_order_pkg::ORDER_LAST_WORD + 2));
          mac_in_data :
          assert (!u_order.u_mac.in_frame_q || u_order.u_mac.pending_q != '0
                  || u_order.u_build.build_mac_word.kind == tbt_order_pkg::WORD_DATA);
          word_from_one : assert (!u_order.u_build.busy_q || u_order.u_build.word_q >= 1);
          live_first :
          assert (!(u_order.u_build.live_q && u_order.u_build.word_q == 1)
                  || u_order.u_build.build_mac_word.kind == tbt_order_pkg::WORD_START);
          live_on_port :
          assert (!(u_order.u_build.live_q && u_order.u_build.word_q >= 2)
                  || u_order.u_mac.in_frame_q);
          started_owned :
          assert (started_count == '0 || ord_risk_done.valid
                  || (u_order.u_build.live_q && u_order.u_build.ctx_order_q));
          builder_listed :
          assert (!(u_order.u_build.live_q && u_order.u_build.ctx_order_q) || started_listed(
              ord_all_queue, u_order.u_build.ctx_pair_q
          ));
          done_listed :
          assert (!ord_risk_done.valid || started_listed(ord_all_queue, ord_risk_done.pair));
        end
      end

      // The gate's pipeline holds only actions the harness has seen and no bad verdict removed
      for (genvar lane = 0; lane < NUM_LANES_P; lane++) begin : g_stage
        always_comb begin
          if (rst_n && u_risk.b_active[lane]) begin
            stage_seen :
            assert (u_risk.b_action[lane].pair < PAIR_W'(NUM_PAIRS_P)
                    && pending_q[0][u_risk.b_action[lane].pair[0]]);
          end
        end
      end

      for (genvar slot = 0; slot < 2 * NUM_LANES_P; slot++) begin : g_slot
        always_comb begin
          if (rst_n && risk_ord_push[slot].valid) begin
            push_seen :
            assert (risk_ord_push[slot].pair < PAIR_W'(NUM_PAIRS_P)
                    && pending_q[1][risk_ord_push[slot].pair[0]]
                    && risk_ord_push[slot].pair == u_risk.u_push.push_body[slot^1].pair);
          end
        end
        always_comb begin
          if (rst_n) begin
            push_passed :
            assert (!risk_ord_push[slot].valid
                    || (risk_lane_result[slot/2].valid && risk_lane_result[slot/2].pass));
          end
        end
      end

      for (genvar pair = 0; pair < NUM_PAIRS_P; pair++) begin : g_pair
        always_comb begin
          if (rst_n) begin
            sent_passed :
            assert (!(ord_risk_done.valid && !ord_risk_done.aborted
                      && ord_risk_done.pair == PAIR_W'(pair)) || outstanding_q[pair] != '0);
            listed_passed :
            assert ((OUT_W + 1)'(listed_count[pair]) <= (OUT_W + 1)'(outstanding_q[pair]));
            one_pending : assert (listed_count[pair] + 5'(pushed_count[pair]) <= 5'd2);
          end
        end
      end
    end
  endgenerate

endmodule
