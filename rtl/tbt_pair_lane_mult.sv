// Pipelined a * b + c + d, modulo 2^OUT_W, four cycles from operands to product.
// Signed a and unsigned b are cut into 16-bit chunks, every chunk pair is one 16x16
// multiplier in the first stage, a carry-save chain folds the partial products and the
// two addends in the second, and the final add is split over the last two stages.
module tbt_pair_lane_mult #(
    parameter int unsigned A_W   = 33,
    parameter int unsigned B_W   = 33,
    parameter int unsigned OUT_W = 66
) (
    input  logic                    clk,
    input  logic signed [  A_W-1:0] a,
    input  logic        [  B_W-1:0] b,
    input  logic        [OUT_W-1:0] addend_c,
    input  logic        [OUT_W-1:0] addend_d,
    output logic        [OUT_W-1:0] product
);

  localparam int unsigned CHUNK = 16;
  localparam int unsigned A_CHUNKS = (A_W + CHUNK - 1) / CHUNK;
  localparam int unsigned B_CHUNKS = (B_W + CHUNK - 1) / CHUNK;
  localparam int unsigned NUM_PP = A_CHUNKS * B_CHUNKS;
  localparam int unsigned LOW_W = OUT_W / 2;
  localparam int unsigned HIGH_W = OUT_W - LOW_W;
  localparam int unsigned PROD_W = 2 * CHUNK + 2;

  logic signed [A_CHUNKS*CHUNK-1:0] a_wide;
  logic        [B_CHUNKS*CHUNK-1:0] b_wide;

  assign a_wide = (A_CHUNKS * CHUNK)'(a);
  assign b_wide = (B_CHUNKS * CHUNK)'(b);

  // Partial products
  logic [OUT_W-1:0] partial_s1  [NUM_PP];
  logic [OUT_W-1:0] addend_c_s1;
  logic [OUT_W-1:0] addend_d_s1;

  for (genvar i = 0; i < A_CHUNKS; i++) begin : g_a
    for (genvar j = 0; j < B_CHUNKS; j++) begin : g_b
      logic [OUT_W-1:0] chunk_wide;

      // Only the top chunk of a carries the sign, the others are plain 16x16 products
      if (i == A_CHUNKS - 1) begin : g_signed
        logic signed [CHUNK:0] a_chunk;
        logic signed [CHUNK:0] b_chunk;
        logic signed [PROD_W-1:0] chunk_product;

        assign a_chunk       = {a_wide[CHUNK*i+CHUNK-1], a_wide[CHUNK*i+:CHUNK]};
        assign b_chunk       = {1'b0, b_wide[CHUNK*j+:CHUNK]};
        assign chunk_product = PROD_W'(a_chunk) * PROD_W'(b_chunk);
        assign chunk_wide    = OUT_W'(chunk_product) << (CHUNK * (i + j));
      end else begin : g_unsigned
        logic [2*CHUNK-1:0] chunk_product;

        assign chunk_product = a_wide[CHUNK*i+:CHUNK] * b_wide[CHUNK*j+:CHUNK];
        assign chunk_wide    = OUT_W'(chunk_product) << (CHUNK * (i + j));
      end

      always_ff @(posedge clk) begin
        partial_s1[i*B_CHUNKS+j] <= chunk_wide;
      end
    end
  end

  always_ff @(posedge clk) begin
    addend_c_s1 <= addend_c;
    addend_d_s1 <= addend_d;
  end

  // Carry-save fold
  logic [OUT_W-1:0] sum_s2;
  logic [OUT_W-1:0] carry_s2;
  logic [OUT_W-1:0] fold_sum;
  logic [OUT_W-1:0] fold_carry;

  always_comb begin
    logic [OUT_W-1:0] next_sum;
    fold_sum   = addend_c_s1;
    fold_carry = addend_d_s1;
    for (int k = 0; k < NUM_PP; k++) begin
      next_sum = fold_sum ^ fold_carry ^ partial_s1[k];
      fold_carry = ((fold_sum & fold_carry) | (fold_sum & partial_s1[k])
                   | (fold_carry & partial_s1[k])) << 1;
      fold_sum = next_sum;
    end
  end

  always_ff @(posedge clk) begin
    sum_s2   <= fold_sum;
    carry_s2 <= fold_carry;
  end

  // Final add, low half then high half
  logic [ LOW_W-1:0] low_s3;
  logic              low_carry_s3;
  logic [HIGH_W-1:0] high_sum_s3;
  logic [HIGH_W-1:0] high_carry_s3;
  logic [   LOW_W:0] low_add;

  assign low_add = {1'b0, sum_s2[LOW_W-1:0]} + {1'b0, carry_s2[LOW_W-1:0]};

  always_ff @(posedge clk) begin
    low_s3        <= low_add[LOW_W-1:0];
    low_carry_s3  <= low_add[LOW_W];
    high_sum_s3   <= sum_s2[OUT_W-1:LOW_W];
    high_carry_s3 <= carry_s2[OUT_W-1:LOW_W];
  end

  always_ff @(posedge clk) begin
    product <= {high_sum_s3 + high_carry_s3 + HIGH_W'(low_carry_s3), low_s3};
  end

endmodule
