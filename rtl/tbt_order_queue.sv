// Order queue: a flop table of issued leg orders, oldest in slot 0. Every cycle
// we close up the gaps left in the previous cycle, drop the head in the cycle
// after its frame ends and append this cycle's pushes in lane order. Verdicts
// and kill clear entries in place, because they arrive late in the cycle; the
// gaps they leave are closed up on the next cycle. Only the oldest entry can be
// on the wire.
module tbt_order_queue
  import tbt_pkg::*;
  import tbt_order_pkg::*;
#(
    parameter int unsigned NUM_LANES_P = tbt_pkg::NUM_LANES,
    parameter int unsigned DEPTH       = ORDER_QUEUE_DEPTH
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tbt_order_entry_t [2*NUM_LANES_P-1:0] risk_ord_push,
    input  logic                                 risk_ord_kill,
    input  tbt_verdict_t                         arb_all_verdict,
    input  logic                                 build_queue_start,
    input  logic                                 build_queue_remove,
    output tbt_order_entry_t [        DEPTH-1:0] ord_all_queue,
    output logic             [  $clog2(DEPTH):0] ord_risk_free,
    output tbt_order_next_t                      queue_build_next,
    output logic                                 queue_build_next_ready,
    output logic                                 queue_build_next_verified
);

  localparam int unsigned PUSHES = 2 * NUM_LANES_P;
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;
  localparam int unsigned HALF_EPOCHS = 2 ** (EPOCH_W - 1);

  tbt_order_entry_t [  DEPTH-1:0]              queue_q;
  tbt_order_entry_t [  DEPTH-1:0]              packed_entries;
  tbt_order_entry_t [  DEPTH-1:0]              appended;
  logic             [ PUSHES-1:0][COUNT_W-1:0] push_slot;
  tbt_order_entry_t [  DEPTH-1:0]              queue_d;
  logic             [COUNT_W-1:0]              used;
  logic             [COUNT_W-2:0]              start_slot;

  // Last verdict seen, so a late push from a closed epoch is not held forever
  logic                                        closed_valid_q;
  logic             [EPOCH_W-1:0]              closed_epoch_q;
  logic                                        closed_good_q;

  logic                                        head_leave_q;

  logic                                        verdict_good;
  logic                                        verdict_bad;
  logic                                        next_index;
  tbt_order_entry_t                            next_entry;

  assign verdict_good = arb_all_verdict.valid && arb_all_verdict.good;
  assign verdict_bad  = arb_all_verdict.valid && !arb_all_verdict.good;

  function automatic logic epoch_closed(input logic [EPOCH_W-1:0] epoch);
    logic [EPOCH_W-1:0] behind;
    behind = closed_epoch_q - epoch;
    return closed_valid_q && (32'(behind) < HALF_EPOCHS);
  endfunction

  // Verdict and kill act on each entry where it comes from, so they pass only the last mux
  function automatic tbt_order_entry_t judged(input tbt_order_entry_t entry);
    tbt_order_entry_t result;
    logic same_epoch;
    result = entry;
    same_epoch = entry.epoch == arb_all_verdict.epoch;
    if (verdict_good && same_epoch) begin
      result.verified = 1'b1;
    end
    if (!entry.started && (risk_ord_kill || (verdict_bad && same_epoch))) begin
      result.valid = 1'b0;
    end
    return result;
  endfunction

  // Close up the gaps; the moves depend on flops only
  always_comb begin
    logic [COUNT_W-1:0] fill;
    packed_entries = '0;
    fill = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (queue_q[i].valid) begin
        packed_entries[fill[COUNT_W-2:0]] = judged(queue_q[i]);
        fill = fill + 1'b1;
      end
    end
    used = fill;
  end

  // The next order is in slot 0, or in slot 1 behind a started head that is not leaving
  assign start_slot = (next_index && !head_leave_q) ? (COUNT_W - 1)'(1) : '0;

  // Append the pushes behind the packed entries
  always_comb begin
    logic [COUNT_W-1:0] ahead;
    tbt_order_entry_t entry;
    entry = '0;
    appended = packed_entries;
    for (int p = 0; p < PUSHES; p++) begin
      ahead = used;
      for (int q = 0; q < p; q++) begin
        ahead = ahead + COUNT_W'(risk_ord_push[q].valid);
      end
      push_slot[p] = ahead;
    end
    for (int j = 0; j < DEPTH; j++) begin
      for (int p = 0; p < PUSHES; p++) begin
        if (risk_ord_push[p].valid && (push_slot[p] == COUNT_W'(j))) begin
          entry = risk_ord_push[p];
          entry.started = 1'b0;
          entry.verified = epoch_closed(risk_ord_push[p].epoch);
          if (epoch_closed(
                  risk_ord_push[p].epoch
              ) && !closed_good_q && (risk_ord_push[p].epoch == closed_epoch_q)) begin
            entry.valid = 1'b0;
          end
          appended[j] = judged(entry);
        end
      end
    end
  end

  // The head leaves when its frame has ended; it is always started and in slot 0
  always_comb begin
    queue_d = appended;
    if (head_leave_q) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        queue_d[i] = appended[i+1];
      end
      queue_d[DEPTH-1] = '0;
    end
    if (build_queue_start) begin
      queue_d[start_slot].started = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
    end else begin
      queue_q <= queue_d;
    end
  end

  // The head stays listed through the cycle in which ord_risk_done shows it, because the
  // risk gate's position read includes that done only from the next cycle on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_leave_q <= 1'b0;
    end else begin
      head_leave_q <= build_queue_remove;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_valid_q <= 1'b0;
      closed_epoch_q <= '0;
      closed_good_q  <= 1'b0;
    end else if (arb_all_verdict.valid) begin
      closed_valid_q <= 1'b1;
      closed_epoch_q <= arb_all_verdict.epoch;
      closed_good_q  <= arb_all_verdict.good;
    end
  end

  // Next order to start; right after a verdict it may sit behind a gap for a cycle
  always_comb begin
    logic same_epoch;
    next_index = queue_q[0].valid && queue_q[0].started;
    next_entry = queue_q[next_index];
    same_epoch = next_entry.epoch == arb_all_verdict.epoch;
    queue_build_next_verified = next_entry.verified || (verdict_good && same_epoch);
    queue_build_next_ready = next_entry.valid && !next_entry.started && !risk_ord_kill
        && !(verdict_bad && same_epoch) && (!next_entry.verify || queue_build_next_verified);
    queue_build_next.instrument = next_entry.instrument;
    queue_build_next.qty = next_entry.qty;
    queue_build_next.price = next_entry.price;
    queue_build_next.pair = next_entry.pair;
    queue_build_next.session = next_entry.session;
    queue_build_next.epoch = next_entry.epoch;
    queue_build_next.stamp = next_entry.stamp;
  end

  assign ord_all_queue = queue_q;
  assign ord_risk_free = COUNT_W'(DEPTH) - used;

endmodule
