// Merge of the three contexts' price tokens onto ext_book_token, one a cycle. A
// qualifying token of a live context whose wait queue is empty is live and goes
// straight to the merge register. When both live contexts have one, line A's is
// shown a cycle early from its field register. Every other token waits in its
// context's queue and takes the next cycle with no live token, oldest first. After
// a cycle that shows a token under the book's hold, the merge register takes live
// tokens only, so that the host gets the next cycle no live token takes.
module tbt_msg_extract_merge
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  tbt_verdict_t                                                 verdict,
    input  tbt_msg_token_t [NUM_CTX-1:0][                           1:0] price,
    input  logic           [NUM_CTX-1:0][                           1:0] qualify,
    input  logic           [CTX_BUF-1:0]                                 live_next,
    input  logic                                                         hold,
    output tbt_msg_token_t                                               ext_book_token,
    output logic           [NUM_CTX-1:0][$clog2(WAIT_QUEUE_DEPTH+1)-1:0] wait_count,
    output logic           [        2:0]                                 waited,
    output logic           [NUM_CTX-1:0]                                 overflow
);

  localparam int unsigned COUNT_W = $clog2(WAIT_QUEUE_DEPTH + 1);

  function automatic logic survives(input logic valid, input logic open,
                                    input logic [EPOCH_W-1:0] epoch, input tbt_emask_t bad);
    return valid && !(open && bad[epoch]);
  endfunction

  function automatic tbt_msg_token_t apply(input tbt_msg_token_t token, input tbt_verdict_t now);
    apply = token;
    apply.valid = survives(token.valid, token.open, token.epoch, now.bad);
    if (now.good[token.epoch]) begin
      apply.open = 1'b0;
    end
  endfunction

  // Stamps count cycles, so they order the decisions of different contexts
  function automatic logic older(input logic [STAMP_W-1:0] a, input logic [STAMP_W-1:0] b);
    logic [STAMP_W-1:0] diff;
    diff = a - b;
    return diff[STAMP_W-1];
  endfunction

  tbt_msg_token_t token_q;
  tbt_msg_token_t [NUM_CTX-1:0] head;
  logic [NUM_CTX-1:0][COUNT_W-1:0] count;
  logic [NUM_CTX-1:0] survivor;
  tbt_msg_token_t [NUM_CTX-1:0][1:0] push;
  logic [NUM_CTX-1:0] pop;

  // A token counts as waiting until the end of the cycle in which it is shown, so a live
  // context's queue is empty only when the merge register holds none of its tokens either
  logic [CTX_BUF-1:0] empty;
  logic [CTX_BUF-1:0] live;
  logic early;

  always_comb begin
    for (int c = 0; c < CTX_BUF; c++) begin
      empty[c] = (count[c] == '0) && !(token_q.valid && (token_q.ctx == CTX_W'(c)));
      live[c]  = price[c][0].valid && qualify[c][0] && empty[c];
    end
    early = live[CTX_LIVE_A] && live[CTX_LIVE_B];
  end

  // Both live contexts have a live token in the next cycle. Neither queue can then hold a
  // survivor, and the merge register must stay free for line A's early token.
  logic early_next;

  always_comb begin
    logic [CTX_BUF-1:0] empty_next;
    for (int c = 0; c < CTX_BUF; c++) begin
      empty_next[c] = !survivor[c] &&
          !survives(price[c][1].valid, price[c][1].open, price[c][1].epoch, verdict.bad) &&
          !(survives(price[c][0].valid, price[c][0].open, price[c][0].epoch, verdict.bad) &&
            !(early && (c == CTX_LIVE_A)));
    end
    early_next = &(live_next & empty_next);
  end

  // Oldest waiting token: queue heads by stamp, line A first on a tie, then new tokens
  logic [NUM_CTX-1:0] head_pick;
  tbt_msg_token_t head_token;

  always_comb begin
    head_pick  = '0;
    head_token = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if ((count[c] != '0) && (head_pick == '0 || older(head[c].stamp, head_token.stamp))) begin
        head_pick = '0;
        head_pick[c] = 1'b1;
        head_token = head[c];
      end
    end
  end

  // A cycle under the hold that shows no token is the host's own, so the next one is
  // left to the waiting tokens. Line A's early token always comes with a live token of
  // line B, which wins the register first, so the register's valid bit is enough here.
  logic kept;

  assign kept = hold && token_q.valid;

  tbt_msg_token_t next_token;
  logic [2:0] waiting_new;

  always_comb begin
    logic taken;
    next_token = '0;
    pop = '0;
    push = '0;
    waiting_new = '0;
    taken = 1'b0;
    if (live[CTX_LIVE_B]) begin
      next_token = price[CTX_LIVE_B][0];
      taken = 1'b1;
    end else if (live[CTX_LIVE_A]) begin
      next_token = price[CTX_LIVE_A][0];
      taken = 1'b1;
    end else if (early_next || kept) begin
      taken = 1'b1;
    end else if (head_pick != '0) begin
      next_token = head_token;
      pop = head_pick;
      taken = 1'b1;
    end

    // Everything else joins its own queue in message order
    for (int c = 0; c < NUM_CTX; c++) begin
      for (int s = 0; s < 2; s++) begin
        if (price[c][s].valid && !((s == 0) && (c < CTX_BUF) && live[c])) begin
          waiting_new = waiting_new + 3'd1;
          if (!taken && (count[c] == '0)) begin
            next_token = price[c][s];
            taken = 1'b1;
          end else begin
            push[c][s] = price[c][s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_q <= '0;
    end else begin
      token_q <= apply(next_token, verdict);
    end
  end

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_queue
    tbt_msg_extract_queue #(
        .DEPTH(WAIT_QUEUE_DEPTH)
    ) u_queue (
        .clk     (clk),
        .rst_n   (rst_n),
        .verdict (verdict),
        .push    (push[c]),
        .pop     (pop[c]),
        .head    (head[c]),
        .count   (count[c]),
        .survivor(survivor[c]),
        .overflow(overflow[c])
    );
  end

  always_comb begin
    ext_book_token = token_q;
    if (early) begin
      ext_book_token = price[CTX_LIVE_A][0];
      ext_book_token.early = 1'b1;
    end
  end

  assign wait_count = count;
  assign waited = waiting_new;

endmodule
