// Risk gate tables and buckets: a bad frame's orders leave the positions, slot rows, lane
// mirrors and bucket levels as they were (PROOF 2)
module tbt_risk_host_fv
  import tbt_pkg::*;
#(
    parameter int unsigned NUM_INSTRUMENTS_P = 4,
    parameter int unsigned NUM_PAIRS_P       = 2,
    parameter int unsigned NUM_LANES_P       = 4
) (
    input logic                                 clk,
    input tbt_host_req_t                        host_req,
    input logic            [   NUM_LANES_P-1:0] passed,
    input logic            [   NUM_LANES_P-1:0] failed,
    input tbt_order_done_t                      ord_risk_done,
    input tbt_pos_read_t   [   NUM_LANES_P-1:0] lane_risk_pos_rd,
    input tbt_slot_upd_t                        book_risk_slot_upd,
    input logic                                 frame_open,
    input logic                                 frame_close
);

  localparam int unsigned PAIR_LEVEL_W = 8;
  localparam int unsigned GLOBAL_LEVEL_W = 16;

  logic rst_n;
  logic started_q;

  tbt_host_rsp_t host_rsp;
  tbt_pos_pair_t [NUM_LANES_P-1:0] risk_lane_pos;
  logic risk_book_slot_done;
  logic kill_switch;
  logic heartbeat_lapse;
  logic global_inhibit;
  logic [NUM_PAIRS_P-1:0] pair_inhibit;
  logic [NUM_PAIRS_P-1:0] pair_row_bad;
  logic [GLOBAL_LEVEL_W-1:0] global_level;
  logic [PAIR_LEVEL_W-1:0] pair_level[NUM_PAIRS_P];
  logic parity_error;
  logic kill_event;
  logic lapse_event;

  tbt_risk_host #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS_P),
      .NUM_PAIRS      (NUM_PAIRS_P),
      .NUM_LANES      (NUM_LANES_P)
  ) u_dut (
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
      if (host_wait_q) begin
        assume (host_req == host_req_q);
      end
      assume (!ord_risk_done.valid || ord_risk_done.pair < PAIR_W'(NUM_PAIRS_P));
      assume (!ord_risk_done.valid || ord_risk_done.instrument < INST_W'(NUM_INSTRUMENTS_P));
    end
  end

  // Bad frame window. It opens at a cycle the solver picks in which the position update stage
  // and the host window are idle, and it lasts until the solver closes it, at the earliest two
  // cycles after the frame's bad verdict. In the window every done order is aborted (the frame's
  // orders are dropped or aborted), and the host and the book's slot copies are quiet.
  logic window_q;
  logic opening;
  logic in_window;
  logic [PAIR_LEVEL_W-1:0] pair_level_q[NUM_PAIRS_P];
  logic [GLOBAL_LEVEL_W-1:0] global_level_q;
  logic stage_idle;

  assign stage_idle = !u_dut.u_pos.slot_pending && !u_dut.u_pos.u1_valid && !u_dut.u_pos.u2_valid
      && u_dut.state == '0;
  assign opening = !window_q && frame_open && stage_idle;
  assign in_window = opening || window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q <= 1'b0;
    end else if (in_window) begin
      window_q <= !frame_close;
    end
  end

  always_ff @(posedge clk) begin
    global_level_q <= global_level;
    for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
      pair_level_q[pair] <= pair_level[pair];
    end
  end

  always_comb begin
    if (rst_n && in_window) begin
      assume (!ord_risk_done.valid || ord_risk_done.aborted);
      assume (!host_req.valid);
      assume (!book_risk_slot_upd.valid);
    end
  end

  // In the window no write reaches the position table, the slot table or a lane mirror, and no
  // mirror row is dropped. The RAMs and valid bits change only on those writes.
  logic window_age_q;

  always_ff @(posedge clk) window_age_q <= rst_n && window_q;

  always_comb begin
    if (rst_n && window_q) begin
      window_stage : assert (stage_idle);
      no_position_write : assert (!u_dut.u_pos.pos_we);
      no_slot_write : assert (!u_dut.u_pos.slot_we);
      no_mirror_write : assert (!u_dut.u_pos.mirror_we_any);
      no_done_taken : assert (!u_dut.u_pos.u1_valid && !u_dut.u_pos.u2_valid);
    end
  end

  // Bucket levels only refill in the window, or fall to the depth the host set before it
  always_comb begin
    if (rst_n && window_q) begin
      global_no_charge :
      assert (global_level >= global_level_q || global_level == u_dut.global_depth);
    end
  end

  for (genvar pair = 0; pair < NUM_PAIRS_P; pair++) begin : g_pair
    always_comb begin
      if (rst_n && window_q) begin
        pair_no_charge :
        assert (pair_level[pair] >= pair_level_q[pair]
                || pair_level[pair] == u_dut.u_bucket.pair_row[pair][PAIR_LEVEL_W+15:16]);
      end
    end
  end

  // The window takes an aborted done with tokens in the global bucket
  logic aborted_q;

  always_ff @(posedge clk) begin
    aborted_q <= rst_n && (aborted_q || (window_q && ord_risk_done.valid));
  end

  always_comb begin
    if (rst_n) begin
      window_with_abort : cover (window_q && aborted_q && global_level != '0 && frame_close);
    end
  end

endmodule
