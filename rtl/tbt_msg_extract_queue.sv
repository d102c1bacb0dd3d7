// Wait queue of one context. Entries stay packed at the bottom, oldest in entry 0,
// so a token dropped by a verdict leaves the queue in the same edge and never
// takes an output cycle.
module tbt_msg_extract_queue
  import tbt_pkg::*;
  import tbt_msg_extract_pkg::*;
#(
    parameter int unsigned DEPTH = WAIT_QUEUE_DEPTH
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  tbt_verdict_t                         verdict,
    input  tbt_msg_token_t [                1:0] push,
    input  logic                                 pop,
    output tbt_msg_token_t                       head,
    output logic           [$clog2(DEPTH+1)-1:0] count,
    output logic                                 survivor,
    output logic                                 overflow
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned SLOTS = DEPTH + 2;
  localparam int unsigned SLOT_W = $clog2(SLOTS + 1);

  tbt_msg_token_t [DEPTH-1:0] entry_q;
  logic [COUNT_W-1:0] count_q;


  // Entries and pushes with this cycle's verdict applied
  tbt_msg_token_t [SLOTS-1:0] slot;
  logic [SLOTS-1:0] keep;
  logic [SLOTS-1:0] alive;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot[i] = (i < DEPTH) ? entry_q[i] : push[i-DEPTH];
      alive[i] = ((i < DEPTH) ? (COUNT_W'(i) < count_q) : push[i-DEPTH].valid)
          && !(slot[i].open && verdict.bad[slot[i].epoch]);
      keep[i] = alive[i] && !((i == 0) && pop);
      if (verdict.good[slot[i].epoch]) begin
        slot[i].open = 1'b0;
      end
    end
  end

  // Compact the kept slots into the bottom entries. More than DEPTH is an overflow, which the
  // checker rules out, so the index needs no guard.
  tbt_msg_token_t [DEPTH-1:0] entry_d;
  logic [SLOT_W-1:0] kept;

  always_comb begin
    entry_d = entry_q;
    kept = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (keep[i]) begin
        entry_d[kept[$clog2(DEPTH)-1:0]] = slot[i];
        kept = kept + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
      count_q <= '0;
    end else begin
      entry_q <= entry_d;
      count_q <= (kept > SLOT_W'(DEPTH)) ? COUNT_W'(DEPTH) : COUNT_W'(kept);
    end
  end

  assign head = entry_q[0];
  assign count = count_q;
  assign survivor = |alive[DEPTH-1:0];
  assign overflow = kept > SLOT_W'(DEPTH);

endmodule
