// Pipelined a * b + c + d, modulo 2^OUT_W, NUM_STAGES cycles from operands to product.
// Signed a and unsigned b are cut into 16-bit chunks, and every chunk pair is one 16x16
// product in the first stage. The second stage adds the shifted chunk products and the two
// addends in one sum, so that synthesis builds its adder tree and carry network, and the stages
// after it only delay the result.
module tbt_pair_lane_mult #(
    parameter int unsigned A_W        = 33,
    parameter int unsigned B_W        = 33,
    parameter int unsigned OUT_W      = 66,
    parameter int unsigned NUM_STAGES = 4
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
  localparam int unsigned PROD_W = 2 * CHUNK + 2;
  localparam int unsigned SUM_STAGES = NUM_STAGES - 1;

  if (NUM_STAGES < 2) begin : g_bad_stages
    $error("tbt_pair_lane_mult needs at least two stages");
  end

  logic signed [A_CHUNKS*CHUNK-1:0] a_wide;
  logic        [B_CHUNKS*CHUNK-1:0] b_wide;

  assign a_wide = (A_CHUNKS * CHUNK)'(a);
  assign b_wide = (B_CHUNKS * CHUNK)'(b);

  // Chunk products, stage 1
  logic [NUM_PP-1:0][OUT_W-1:0] row_s1;
  logic [OUT_W-1:0] addend_c_s1;
  logic [OUT_W-1:0] addend_d_s1;

  for (genvar i = 0; i < A_CHUNKS; i++) begin : g_a
    for (genvar j = 0; j < B_CHUNKS; j++) begin : g_b
      // Only the top chunk of a carries the sign, so its product is sign-extended
      if (i == A_CHUNKS - 1) begin : g_signed
        logic signed [CHUNK:0] a_chunk;
        logic signed [CHUNK:0] b_chunk;
        logic signed [PROD_W-1:0] chunk_product_s1;

        assign a_chunk = {a_wide[CHUNK*i+CHUNK-1], a_wide[CHUNK*i+:CHUNK]};
        assign b_chunk = {1'b0, b_wide[CHUNK*j+:CHUNK]};

        always_ff @(posedge clk) begin
          chunk_product_s1 <= PROD_W'(a_chunk) * PROD_W'(b_chunk);
        end

        assign row_s1[i*B_CHUNKS+j] = OUT_W'(chunk_product_s1) << (CHUNK * (i + j));
      end else begin : g_unsigned
        logic [2*CHUNK-1:0] chunk_product_s1;

        always_ff @(posedge clk) begin
          chunk_product_s1 <= a_wide[CHUNK*i+:CHUNK] * b_wide[CHUNK*j+:CHUNK];
        end

        assign row_s1[i*B_CHUNKS+j] = OUT_W'(chunk_product_s1) << (CHUNK * (i + j));
      end
    end
  end

  always_ff @(posedge clk) begin
    addend_c_s1 <= addend_c;
    addend_d_s1 <= addend_d;
  end

  // Sum, stage 2
  logic [OUT_W-1:0] total;

  always_comb begin
    total = addend_c_s1 + addend_d_s1;
    for (int k = 0; k < NUM_PP; k++) begin
      total = total + row_s1[k];
    end
  end

  logic [OUT_W-1:0] sum_delay[SUM_STAGES];

  always_ff @(posedge clk) begin
    sum_delay[0] <= total;
    for (int k = 1; k < SUM_STAGES; k++) begin
      sum_delay[k] <= sum_delay[k-1];
    end
  end

  assign product = sum_delay[SUM_STAGES-1];

endmodule
