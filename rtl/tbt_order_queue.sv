// Order queue: a flop table of issued leg orders in issue order, oldest in slot 0. Each cycle we
// close up the gaps left in the previous cycle and append this cycle's pushes in lane order.
// Verdicts, kill and the removal of a finished order clear entries in place, because they arrive
// late in the cycle, and the gaps they leave are closed up on the next cycle. Any entry can start
// once it is ready, so we pick the oldest ready one, except that the partner of a started first
// leg goes next.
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
    output logic                                 queue_build_partner_wait
);

  localparam int unsigned PUSHES = 2 * NUM_LANES_P;
  localparam int unsigned COUNT_W = $clog2(DEPTH) + 1;

  // The entry's early bit doubles as its hold, which lasts exactly one cycle in the queue
  if (LAT_EARLY_HOLD != 1) begin : g_hold_check
    $error("the order queue holds an early entry for exactly one cycle");
  end

  tbt_order_entry_t [  DEPTH-1:0]              queue_q;
  logic             [  DEPTH-1:0]              partner_q;
  logic                                        remove_q;

  tbt_order_entry_t [  DEPTH-1:0]              judged_entries;
  logic             [  DEPTH-1:0]              judged_partner;
  tbt_order_entry_t [  DEPTH-1:0]              queue_d;
  logic             [  DEPTH-1:0]              partner_d;
  logic             [ PUSHES-1:0][COUNT_W-1:0] push_slot;
  logic             [COUNT_W-1:0]              used;

  logic             [  DEPTH-1:0]              ready;
  logic             [  DEPTH-1:0]              partner_open;
  logic             [  DEPTH-1:0]              candidate;
  logic             [  DEPTH-1:0]              select;
  tbt_order_entry_t                            next_entry;

  // Verdict and kill act on each entry where it comes from, so they pass only the last mux
  function automatic tbt_order_entry_t judged(input tbt_order_entry_t entry);
    tbt_order_entry_t result;
    result = entry;
    result.dep = entry.dep & ~arb_all_verdict.good;
    if (!entry.started && (risk_ord_kill || ((entry.dep & arb_all_verdict.bad) != '0))) begin
      result.valid = 1'b0;
    end
    return result;
  endfunction

  // Start choice, from the flops and this cycle's verdict
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      logic squashed;
      logic waits;
      squashed = (queue_q[i].dep & arb_all_verdict.bad) != '0;
      waits = (queue_q[i].dep & ~arb_all_verdict.good) != '0;
      ready[i] = queue_q[i].valid && !queue_q[i].started && !queue_q[i].early && !risk_ord_kill
          && !squashed && (!waits || !queue_q[i].verify);
      partner_open[i] = partner_q[i] && queue_q[i].valid && !queue_q[i].started;
    end
    candidate = (partner_open != '0) ? (ready & partner_open) : ready;
    select = candidate & ~(candidate - 1'b1);
  end

  always_comb begin
    next_entry = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (select[i]) begin
        next_entry = next_entry | queue_q[i];
      end
    end
  end

  assign queue_build_next_ready = candidate != '0;
  assign queue_build_partner_wait = partner_open != '0;
  assign queue_build_next.instrument = next_entry.instrument;
  assign queue_build_next.qty = next_entry.qty;
  assign queue_build_next.price = next_entry.price;
  assign queue_build_next.pair = next_entry.pair;
  assign queue_build_next.session = next_entry.session;
  assign queue_build_next.epoch = next_entry.epoch;
  assign queue_build_next.stamp = next_entry.stamp;
  assign queue_build_next.dep = next_entry.dep & ~arb_all_verdict.good;
  assign queue_build_next.replay = next_entry.replay;

  // Updates in place: verdicts, hold, start marks and the removal of a finished order. A first
  // leg's partner is the entry right behind it, because both legs are pushed in one cycle.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      judged_entries[i] = judged(queue_q[i]);
      judged_entries[i].early = 1'b0;
      judged_partner[i] = partner_q[i];
      if (build_queue_start && select[i]) begin
        judged_entries[i].started = 1'b1;
      end
      if (build_queue_start && (i > 0) && select[(i+DEPTH-1)%DEPTH]
          && !queue_q[(i+DEPTH-1)%DEPTH].last_leg) begin
        judged_partner[i] = 1'b1;
      end
      if (remove_q && queue_q[i].started) begin
        judged_entries[i].valid = 1'b0;
      end
    end
  end

  // Close up the gaps and append the pushes; the moves depend on flops only
  always_comb begin
    logic [COUNT_W-1:0] fill;
    queue_d = '0;
    partner_d = '0;
    fill = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (queue_q[i].valid) begin
        queue_d[fill[COUNT_W-2:0]] = judged_entries[i];
        partner_d[fill[COUNT_W-2:0]] = judged_partner[i];
        fill = fill + 1'b1;
      end
    end
    used = fill;

    for (int p = 0; p < PUSHES; p++) begin
      push_slot[p] = used;
      for (int q = 0; q < p; q++) begin
        push_slot[p] = push_slot[p] + COUNT_W'(risk_ord_push[q].valid);
      end
    end
    for (int j = 0; j < DEPTH; j++) begin
      for (int p = 0; p < PUSHES; p++) begin
        if (risk_ord_push[p].valid && (push_slot[p] == COUNT_W'(j))) begin
          queue_d[j] = risk_ord_push[p];
          queue_d[j].started = 1'b0;
          queue_d[j] = judged(queue_d[j]);
          partner_d[j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q   <= '0;
      partner_q <= '0;
    end else begin
      queue_q   <= queue_d;
      partner_q <= partner_d;
    end
  end

  // A finished order stays listed through the cycle in which ord_risk_done shows it, because
  // the risk gate's position read includes that done only from the next cycle on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remove_q <= 1'b0;
    end else begin
      remove_q <= build_queue_remove;
    end
  end

  assign ord_all_queue = queue_q;
  assign ord_risk_free = COUNT_W'(DEPTH) - used;

endmodule
