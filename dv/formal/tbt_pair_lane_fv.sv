// Pair lane alone: no action of a pair while an earlier action of it is pending
module tbt_pair_lane_fv
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
#(
    parameter int unsigned LANE_P     = 1,
    parameter int unsigned NUM_ROWS_P = 1
) (
    input logic                                     clk,
    input tbt_host_req_t                            host_req,
    input logic                                     evt_ready,
    input tbt_book_lane_t                           book_lane_msg,
    input tbt_limit_upd_t                           book_lane_limit,
    input tbt_remap_t                               book_lane_remap,
    input tbt_verdict_t                             arb_all_verdict,
    input tbt_chan_status_t [     NUM_CHANNELS-1:0] arb_all_chan_status,
    input tbt_risk_result_t                         risk_lane_result,
    input tbt_pos_pair_t                            risk_lane_pos,
    input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    input logic                                     ord_lane_halt_valid,
    input logic             [           PAIR_W-1:0] ord_lane_halt_pair
);

  localparam int unsigned WINDOW = 3;

  logic rst_n;
  logic started_q;

  tbt_host_rsp_t host_rsp;
  tbt_event_t evt;
  logic evt_valid;
  logic evt_drop;
  tbt_lane_action_t lane_risk_action;
  tbt_pos_read_t lane_risk_pos_rd;
  logic lane_time_parity;

  tbt_pair_lane #(
      .LANE    (LANE_P),
      .NUM_ROWS(NUM_ROWS_P)
  ) u_lane (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_req           (host_req),
      .host_rsp           (host_rsp),
      .evt                (evt),
      .evt_valid          (evt_valid),
      .evt_ready          (evt_ready),
      .evt_drop           (evt_drop),
      .book_lane_msg      (book_lane_msg),
      .book_lane_limit    (book_lane_limit),
      .book_lane_remap    (book_lane_remap),
      .arb_all_verdict    (arb_all_verdict),
      .arb_all_chan_status(arb_all_chan_status),
      .risk_lane_result   (risk_lane_result),
      .risk_lane_pos      (risk_lane_pos),
      .ord_all_queue      (ord_all_queue),
      .ord_lane_halt_valid(ord_lane_halt_valid),
      .ord_lane_halt_pair (ord_lane_halt_pair),
      .lane_risk_action   (lane_risk_action),
      .lane_risk_pos_rd   (lane_risk_pos_rd),
      .lane_time_parity   (lane_time_parity)
  );

  // Reset in the first cycle only
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Input rules
  logic host_wait_q;
  tbt_host_req_t host_req_q;

  always_ff @(posedge clk) begin
    host_wait_q <= rst_n && host_req.valid && !host_rsp.ready;
    host_req_q  <= host_req;
  end

  always_comb begin
    if (rst_n) begin
      assume ((arb_all_verdict.good & arb_all_verdict.bad) == '0);
      if (host_wait_q) begin
        assume (host_req == host_req_q);
      end
    end
  end

  // Pair rows and the queue one cycle back
  function automatic logic [PAIR_W-1:0] pair_of(input int unsigned row);
    return PAIR_W'(row * NUM_LANES + LANE_P);
  endfunction

  logic [NUM_ROWS_P-1:0] listed;
  logic [NUM_ROWS_P-1:0] listed_q;

  always_comb begin
    listed = '0;
    for (int row = 0; row < NUM_ROWS_P; row++) begin
      for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
        listed[row] |= ord_all_queue[i].valid && ord_all_queue[i].pair == pair_of(row);
      end
    end
  end

  always_ff @(posedge clk) begin
    listed_q <= rst_n ? listed : '0;
  end

  // Actions of the last three cycles that no bad verdict has removed, good ids cleared as they come
  typedef struct packed {
    logic              valid;
    logic [PAIR_W-1:0] pair;
    tbt_emask_t        dep;
  } recent_t;

  function automatic recent_t after_verdict(input recent_t entry, input tbt_verdict_t verdict);
    recent_t next;
    next = entry;
    if ((entry.dep & verdict.bad) != '0) begin
      next.valid = 1'b0;
    end
    next.dep = entry.dep & ~verdict.good;
    return next;
  endfunction

  recent_t action_now;
  recent_t recent_q[WINDOW];

  assign action_now = '{
          valid: lane_risk_action.valid,
          pair: lane_risk_action.pair,
          dep: lane_risk_action.dep
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int age = 0; age < WINDOW; age++) begin
        recent_q[age] <= '0;
      end
    end else begin
      recent_q[0] <= after_verdict(action_now, arb_all_verdict);
      for (int age = 1; age < WINDOW; age++) begin
        recent_q[age] <= after_verdict(recent_q[age-1], arb_all_verdict);
      end
    end
  end

  logic [PAIR_W-LANE_W-1:0] action_row;

  assign action_row = lane_risk_action.pair[PAIR_W-1:LANE_W];

  always_comb begin
    if (rst_n && lane_risk_action.valid) begin
      own_pair :
      assert (lane_risk_action.pair[LANE_W-1:0] == LANE_W'(LANE_P) && 32'(action_row) < NUM_ROWS_P);
      not_listed : assert (!listed_q[action_row]);
    end
  end

  for (genvar age = 0; age < WINDOW; age++) begin : g_age
    always_comb begin
      if (rst_n && lane_risk_action.valid) begin
        one_in_flight :
        assert (!(recent_q[age].valid && recent_q[age].pair == lane_risk_action.pair));
      end
    end
  end

  // Reachability: an action, a second one of its pair within the window after a bad verdict
  // removed the first, and a decision held back by the queue alone
  logic [WINDOW-1:0] shown_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shown_q <= '0;
    end else begin
      shown_q <= {shown_q[WINDOW-2:0], lane_risk_action.valid};
    end
  end

  logic queue_block;

  assign queue_block = u_lane.u_fsm.u_decide.valid_now && !u_lane.u_fsm.u_decide.inhibit
      && (u_lane.u_fsm.ctx_s12.mode == MODE_BOTH_LEGS) && !u_lane.u_fsm.u_decide.view_in_flight
      && !u_lane.u_fsm.u_decide.halted
      && (u_lane.u_fsm.u_decide.enter_short || u_lane.u_fsm.u_decide.enter_long
          || u_lane.u_fsm.u_decide.leave)
      && u_lane.pair_queued_s12;

  always_comb begin
    if (rst_n) begin
      action_shown : cover (lane_risk_action.valid);
      listed_blocks : cover (queue_block);
    end
  end

  for (genvar age = 0; age < WINDOW; age++) begin : g_cover
    always_comb begin
      if (rst_n) begin
        second_after_bad :
        cover (lane_risk_action.valid && shown_q[age] && !recent_q[age].valid
               && recent_q[age].pair == lane_risk_action.pair);
      end
    end
  end

endmodule
