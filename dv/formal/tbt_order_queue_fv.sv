// Order queue: two cycles after a bad frame's verdict the queue lists nothing of it, so it is as
// before the frame (PROOF 2)
module tbt_order_queue_fv
  import tbt_pkg::*;
  import tbt_order_pkg::*;
#(
    parameter int unsigned NUM_LANES_P = 4
) (
    input logic                                 clk,
    input tbt_order_entry_t [2*NUM_LANES_P-1:0] risk_ord_push,
    input logic                                 risk_ord_kill,
    input tbt_verdict_t                         arb_all_verdict,
    input logic                                 events_queue_room,
    input logic                                 build_queue_start,
    input logic                                 build_queue_remove,
    input logic                                 frame_open
);

  localparam int unsigned COUNT_W = $clog2(ORDER_QUEUE_DEPTH) + 1;

  logic rst_n;
  logic started_q;

  tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue;
  logic [COUNT_W-1:0] ord_risk_free;
  tbt_order_next_t queue_build_next;
  logic queue_build_next_ready;
  logic queue_build_partner_wait;

  tbt_order_queue #(
      .NUM_LANES_P(NUM_LANES_P)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .risk_ord_push           (risk_ord_push),
      .risk_ord_kill           (risk_ord_kill),
      .arb_all_verdict         (arb_all_verdict),
      .events_queue_room       (events_queue_room),
      .build_queue_start       (build_queue_start),
      .build_queue_remove      (build_queue_remove),
      .ord_all_queue           (ord_all_queue),
      .ord_risk_free           (ord_risk_free),
      .queue_build_next        (queue_build_next),
      .queue_build_next_ready  (queue_build_next_ready),
      .queue_build_partner_wait(queue_build_partner_wait)
  );

  // Reset in the first cycle only
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Started entries listed, and those whose dep meets this cycle's bad mask
  logic [COUNT_W-1:0] started_count;
  logic started_bad;
  logic [COUNT_W-1:0] pushes;

  always_comb begin
    started_count = '0;
    started_bad = 1'b0;
    for (int i = 0; i < ORDER_QUEUE_DEPTH; i++) begin
      started_count += COUNT_W'(ord_all_queue[i].valid && ord_all_queue[i].started);
      started_bad |= ord_all_queue[i].valid && ord_all_queue[i].started
          && (ord_all_queue[i].dep & arb_all_verdict.bad) != '0;
    end
    pushes = '0;
    for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
      pushes += COUNT_W'(risk_ord_push[p].valid);
    end
  end

  // The builder as the queue sees it: it starts the queue's choice only with no other order
  // listed as started, except one it removes in that cycle, it removes only a started order, and
  // it aborts the started order in the cycle a bad verdict meets its dep, because the order in
  // flight applies the verdict in the cycle it is shown. The risk gate pushes within the free
  // slots, and at 2 pairs only lanes 0 and 1 push.
  always_comb begin
    if (rst_n) begin
      assume ((arb_all_verdict.good & arb_all_verdict.bad) == '0);
      assume (pushes <= ord_risk_free);
      assume (!risk_ord_kill || pushes == '0);
      for (int p = 4; p < 2 * NUM_LANES_P; p++) begin
        assume (!risk_ord_push[p].valid);
      end
      assume (!build_queue_start
              || (queue_build_next_ready && (started_count == '0 || u_dut.remove_q)));
      assume (!build_queue_remove || (started_count != '0 && !u_dut.remove_q));
      assume (!started_bad || build_queue_remove || u_dut.remove_q);
    end
  end

  // Bad frame window, as in the builder harness: it opens with the queue empty, lets only the
  // frame's pushes in, no good verdict for the frame comes, and it closes at the first bad
  // verdict on the frame (V). Nothing is pushed from V+1. The queue treats every frame id alike,
  // so the frame is id 0, which keeps the id out of the solver's search.
  localparam int unsigned FRAME = 0;

  typedef enum logic [1:0] {
    ROLL_IDLE,
    ROLL_OPEN,
    ROLL_CHECK,
    ROLL_DONE
  } roll_e;

  roll_e roll_q;
  logic [1:0] check_age_q;
  logic opening;
  logic in_window;
  logic bad_seen;

  assign opening = roll_q == ROLL_IDLE && frame_open && ord_risk_free == COUNT_W'(ORDER_QUEUE_DEPTH);
  assign in_window = opening || roll_q == ROLL_OPEN;
  assign bad_seen = arb_all_verdict.bad[FRAME];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      roll_q <= ROLL_IDLE;
      check_age_q <= '0;
    end else begin
      case (roll_q)
        ROLL_IDLE: begin
          roll_q <= opening ? (bad_seen ? ROLL_CHECK : ROLL_OPEN) : ROLL_IDLE;
          check_age_q <= '0;
        end
        ROLL_OPEN: begin
          roll_q <= bad_seen ? ROLL_CHECK : ROLL_OPEN;
          check_age_q <= '0;
        end
        ROLL_CHECK: begin
          check_age_q <= check_age_q + 2'd1;
          if (check_age_q == 2'd1) begin
            roll_q <= ROLL_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    if (rst_n) begin
      if (in_window) begin
        assume (!arb_all_verdict.good[FRAME]);
        for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
          assume (!risk_ord_push[p].valid || risk_ord_push[p].dep[FRAME]);
        end
      end
      if (roll_q == ROLL_CHECK) begin
        for (int p = 0; p < 2 * NUM_LANES_P; p++) begin
          assume (!risk_ord_push[p].valid);
        end
      end
    end
  end

  // Invariants: one started entry at most, a pending removal always has its started entry, and
  // in the window every listed entry belongs to the frame
  always_comb begin
    if (rst_n) begin
      check_age :
      assert (roll_q == ROLL_DONE
              || (roll_q == ROLL_CHECK ? check_age_q <= 2'd1 : check_age_q == '0));
      one_started : assert (started_count <= 1);
      remove_started : assert (!u_dut.remove_q || started_count != '0);
    end
  end

  // A cycle after the bad verdict only the started order is left, and it is being removed
  for (genvar i = 0; i < ORDER_QUEUE_DEPTH; i++) begin : g_entry
    always_comb begin
      if (rst_n && roll_q == ROLL_OPEN) begin
        window_entry : assert (!ord_all_queue[i].valid || ord_all_queue[i].dep[FRAME]);
      end
      if (rst_n && roll_q == ROLL_CHECK && check_age_q == '0) begin
        after_started :
        assert (!ord_all_queue[i].valid || (ord_all_queue[i].started && u_dut.remove_q));
      end
    end
  end

  // Two cycles after the bad verdict the queue is empty again
  always_comb begin
    if (rst_n && roll_q == ROLL_CHECK && check_age_q == 2'd1) begin
      after_queue : assert (ord_risk_free == COUNT_W'(ORDER_QUEUE_DEPTH));
    end
  end

  // The window reaches a rollback with a started order
  logic started_seen_q;

  always_ff @(posedge clk) begin
    started_seen_q <= rst_n && (started_seen_q || (roll_q == ROLL_OPEN && started_count != '0));
  end

  always_comb begin
    if (rst_n) begin
      rollback_with_start :
      cover (roll_q == ROLL_CHECK && check_age_q == 2'd1 && started_seen_q);
    end
  end

endmodule
