// Pre-trade risk gate. The lanes' actions of one cycle are resolved in lane
// order in two cycles. Cycle 21 sums what the lanes' samples could not see and
// what every set of lower lanes would take, and registers what is left. Cycle
// 22 compares that with what each subset of the actions just ahead takes, and
// picks the real subset and set lane by lane once their passes are known.
// Passing legs go to the order queue in cycle 23, in lane order, leg A first.
// Every held action and pushed leg applies the verdict masks in the cycle they
// are shown.
module tbt_risk
  import tbt_pkg::*;
  import tbt_risk_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS = tbt_pkg::NUM_INSTRUMENTS,
    parameter int unsigned NUM_PAIRS       = tbt_pkg::NUM_PAIRS,
    parameter int unsigned NUM_LANES       = tbt_pkg::NUM_LANES
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  tbt_host_req_t                            host_req,
    output tbt_host_rsp_t                            host_rsp,
    output tbt_event_t                               evt,
    output logic                                     evt_valid,
    input  logic                                     evt_ready,
    output tbt_unit_drop_t                           evt_drop,
    input  tbt_verdict_t                             arb_all_verdict,
    input  tbt_chan_status_t [     NUM_CHANNELS-1:0] arb_all_chan_status,
    input  tbt_lane_action_t [        NUM_LANES-1:0] lane_risk_action,
    input  tbt_pos_read_t    [        NUM_LANES-1:0] lane_risk_pos_rd,
    input  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    input  tbt_order_done_t                          ord_risk_done,
    input  logic             [        QUEUE_IDX_W:0] ord_risk_free,
    input  tbt_slot_upd_t                            book_risk_slot_upd,
    output logic                                     risk_book_slot_done,
    output tbt_risk_result_t [        NUM_LANES-1:0] risk_lane_result,
    output tbt_pos_pair_t    [        NUM_LANES-1:0] risk_lane_pos,
    output tbt_order_entry_t [      2*NUM_LANES-1:0] risk_ord_push,
    output logic                                     risk_ord_kill,
    output tbt_risk_stat_t                           risk_time_stat
);

  localparam int unsigned NUM_LEGS = 2 * NUM_LANES;
  localparam int unsigned NUM_LOWER = (1 << NUM_LANES) - 1;
  localparam int unsigned NUM_RECENT = HISTORY * NUM_LEGS;

  // State from the host section
  logic kill_switch;
  logic heartbeat_lapse;
  logic global_inhibit;
  logic [NUM_PAIRS-1:0] pair_inhibit;
  logic [GLOBAL_LEVEL_W-1:0] global_level;
  logic [PAIR_LEVEL_W-1:0] pair_level[NUM_PAIRS];
  logic [NUM_PAIRS-1:0] pair_row_bad;

  // Pushes of the last cycles, for the sums of cycle 21
  tbt_risk_recent_t [NUM_RECENT-1:0] recent;

  // ---------------------------------------------------------------------------
  // Cycle 21: everything but the actions just ahead

  tbt_lane_action_t [NUM_LANES-1:0] b_action;
  logic [NUM_LANES-1:0] b_active;
  logic [NUM_LANES-1:0][LEGS_W-1:0] b_legs;
  logic signed [1:0][NUM_LOWER-1:0][SUM_W-1:0] b_room_left;
  logic [NUM_LANES-1:0][1:0][1:0][SUM_W-1:0] b_recent_qty;
  logic [NUM_LANES-1:0][1:0][NUM_LANES-1:0][SUM_W-1:0] b_ahead_qty;
  logic signed [NUM_LOWER-1:0][TOKEN_W:0] b_global_left;
  logic signed [NUM_LOWER-1:0][SLOT_W:0] b_queue_left;
  logic [NUM_LANES-1:0] b_pair_short;
  logic [NUM_LANES-1:0] b_pair_short_behind;
  logic [NUM_LANES-1:0] b_inhibit;
  tbt_risk_reason_t [NUM_LANES-1:0] b_precheck;

  tbt_risk_sum #(
      .NUM_PAIRS(NUM_PAIRS),
      .NUM_LANES(NUM_LANES)
  ) u_sum (
      .clk                (clk),
      .rst_n              (rst_n),
      .arb_all_verdict    (arb_all_verdict),
      .lane_risk_action   (lane_risk_action),
      .ord_all_queue      (ord_all_queue),
      .ord_risk_free      (ord_risk_free),
      .recent             (recent),
      .global_inhibit     (global_inhibit),
      .pair_inhibit       (pair_inhibit),
      .pair_row_bad       (pair_row_bad),
      .global_level       (global_level),
      .pair_level         (pair_level),
      .b_action           (b_action),
      .b_active           (b_active),
      .b_legs             (b_legs),
      .b_room_left        (b_room_left),
      .b_recent_qty       (b_recent_qty),
      .b_ahead_qty        (b_ahead_qty),
      .b_global_left      (b_global_left),
      .b_queue_left       (b_queue_left),
      .b_pair_short       (b_pair_short),
      .b_pair_short_behind(b_pair_short_behind),
      .b_inhibit          (b_inhibit),
      .b_precheck         (b_precheck)
  );

  // ---------------------------------------------------------------------------
  // Cycle 22: the actions just ahead, then lane order

  logic             [NUM_LANES-1:0] b_live;
  tbt_emask_t       [NUM_LANES-1:0] b_dep;
  logic             [NUM_LANES-1:0] b_pass;
  tbt_risk_reason_t [NUM_LANES-1:0] b_reason;

  tbt_risk_check #(
      .NUM_LANES(NUM_LANES)
  ) u_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .arb_all_verdict    (arb_all_verdict),
      .kill_switch        (kill_switch),
      .heartbeat_lapse    (heartbeat_lapse),
      .b_action           (b_action),
      .b_active           (b_active),
      .b_legs             (b_legs),
      .b_room_left        (b_room_left),
      .b_recent_qty       (b_recent_qty),
      .b_ahead_qty        (b_ahead_qty),
      .b_global_left      (b_global_left),
      .b_queue_left       (b_queue_left),
      .b_pair_short       (b_pair_short),
      .b_pair_short_behind(b_pair_short_behind),
      .b_inhibit          (b_inhibit),
      .b_precheck         (b_precheck),
      .b_live             (b_live),
      .b_dep              (b_dep),
      .b_pass             (b_pass),
      .b_reason           (b_reason)
  );

  // ---------------------------------------------------------------------------
  // Cycle 23: pushes and results

  tbt_risk_push #(
      .NUM_LANES(NUM_LANES)
  ) u_push (
      .clk                (clk),
      .rst_n              (rst_n),
      .arb_all_verdict    (arb_all_verdict),
      .arb_all_chan_status(arb_all_chan_status),
      .b_action           (b_action),
      .b_live             (b_live),
      .b_dep              (b_dep),
      .b_pass             (b_pass),
      .b_reason           (b_reason),
      .risk_lane_result   (risk_lane_result),
      .risk_ord_push      (risk_ord_push),
      .recent             (recent)
  );

  // ---------------------------------------------------------------------------
  // Host window, buckets and positions

  logic [NUM_LANES-1:0] passed;
  logic [NUM_LANES-1:0] failed;
  logic                 parity_error;
  logic                 kill_event;
  logic                 lapse_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed <= '0;
      failed <= '0;
    end else begin
      passed <= b_pass;
      failed <= b_live & ~b_pass;
    end
  end

  tbt_risk_host #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS),
      .NUM_PAIRS      (NUM_PAIRS),
      .NUM_LANES      (NUM_LANES)
  ) u_host (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_req           (host_req),
      .host_rsp           (host_rsp),
      .passed             (passed),
      .failed             (failed),
      .ord_risk_done      (ord_risk_done),
      .lane_risk_pos_rd   (lane_risk_pos_rd),
      .risk_lane_pos      (risk_lane_pos),
      .book_risk_slot_upd (book_risk_slot_upd),
      .risk_book_slot_done(risk_book_slot_done),
      .kill_switch        (kill_switch),
      .heartbeat_lapse    (heartbeat_lapse),
      .global_inhibit     (global_inhibit),
      .pair_inhibit       (pair_inhibit),
      .pair_row_bad       (pair_row_bad),
      .global_level       (global_level),
      .pair_level         (pair_level),
      .parity_error       (parity_error),
      .kill_event         (kill_event),
      .lapse_event        (lapse_event)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      risk_ord_kill <= 1'b0;
    end else begin
      risk_ord_kill <= kill_switch || heartbeat_lapse;
    end
  end

  // ---------------------------------------------------------------------------
  // Events and error counts

  tbt_risk_evt #(
      .NUM_LANES(NUM_LANES)
  ) u_evt (
      .clk             (clk),
      .rst_n           (rst_n),
      .b_action        (b_action),
      .b_live          (b_live),
      .b_dep           (b_dep),
      .b_pass          (b_pass),
      .b_reason        (b_reason),
      .failed          (failed),
      .risk_lane_result(risk_lane_result),
      .parity_error    (parity_error),
      .kill_event      (kill_event),
      .lapse_event     (lapse_event),
      .evt             (evt),
      .evt_valid       (evt_valid),
      .evt_ready       (evt_ready),
      .evt_drop        (evt_drop),
      .risk_time_stat  (risk_time_stat)
  );

endmodule
