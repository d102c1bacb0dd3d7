// Size skid: every context's size tokens in decision order (line A, line B, then
// the buffer, older message first), one a cycle onto ext_book_size through a
// register. A token dropped by a verdict stays in its entry and leaves as an
// empty cycle.
module tbt_msg_extract_size
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  tbt_verdict_t                                         verdict,
    input  tbt_size_token_t [                  NUM_CTX-1:0][1:0] size,
    output tbt_size_token_t                                      ext_book_size,
    output logic            [$clog2(SIZE_SKID_DEPTH+1)-1:0]      skid_count,
    output logic                                                 overflow
);

  localparam int unsigned PTR_W = $clog2(SIZE_SKID_DEPTH);
  localparam int unsigned COUNT_W = $clog2(SIZE_SKID_DEPTH + 1);
  localparam int unsigned PUSHES = 2 * NUM_CTX;

  function automatic tbt_size_token_t apply(input tbt_size_token_t token, input tbt_verdict_t now);
    apply = token;
    if (token.open && now.bad[token.epoch]) begin
      apply.valid = 1'b0;
    end
    if (now.good[token.epoch]) begin
      apply.open = 1'b0;
    end
  endfunction

  tbt_size_token_t [SIZE_SKID_DEPTH-1:0] entry_q;
  logic [PTR_W-1:0] read_q;
  logic [COUNT_W-1:0] count_q;
  tbt_size_token_t out_q;

  // New tokens in order, packed to the front
  tbt_size_token_t [PUSHES-1:0] fresh;
  logic [$clog2(PUSHES+1)-1:0] fresh_count;

  always_comb begin
    tbt_size_token_t candidate;
    fresh = '0;
    fresh_count = '0;
    for (int i = 0; i < PUSHES; i++) begin
      candidate = size[i/2][i%2];
      if (candidate.valid) begin
        fresh[fresh_count[$clog2(PUSHES)-1:0]] = apply(candidate, verdict);
        fresh_count = fresh_count + 1'b1;
      end
    end
  end

  // The register takes the oldest held token, or the first new one when none is held
  logic from_skid;
  logic from_fresh;
  logic [COUNT_W-1:0] stored;
  logic [COUNT_W:0] total;

  always_comb begin
    from_skid = count_q != '0;
    from_fresh = !from_skid && (fresh_count != '0);
    stored = from_fresh ? COUNT_W'(fresh_count - 1'b1) : COUNT_W'(fresh_count);
    total = {1'b0, count_q} + (COUNT_W + 1)'(stored) - (COUNT_W + 1)'(from_skid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      read_q  <= '0;
      count_q <= '0;
      out_q   <= '0;
    end else begin
      for (int e = 0; e < SIZE_SKID_DEPTH; e++) begin
        entry_q[e] <= apply(entry_q[e], verdict);
      end
      for (int i = 0; i < PUSHES; i++) begin
        if ((i < int'(fresh_count)) && (!from_fresh || (i > 0))) begin
          entry_q[read_q+PTR_W'(count_q)+PTR_W'(i)-PTR_W'(from_fresh)] <= fresh[i];
        end
      end
      if (from_skid) begin
        out_q  <= apply(entry_q[read_q], verdict);
        read_q <= read_q + 1'b1;
      end else begin
        out_q <= from_fresh ? fresh[0] : '0;
      end
      count_q <= (total > (COUNT_W + 1)'(SIZE_SKID_DEPTH)) ? COUNT_W'(SIZE_SKID_DEPTH)
          : COUNT_W'(total);
    end
  end

  assign ext_book_size = out_q;
  assign skid_count = count_q;
  assign overflow = total > (COUNT_W + 1)'(SIZE_SKID_DEPTH);

endmodule
