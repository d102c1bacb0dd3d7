// Pipelined a * b + c + d, modulo 2^OUT_W, NUM_STAGES cycles from operands to product.
// Signed a and unsigned b are cut into 16-bit chunks, and every chunk pair is one 16x16
// multiplier in the first stage. A Wallace tree of 3:2 counters folds the partial products and
// the two addends into a sum and a carry row in the second stage, and the final add is cut into
// NUM_STAGES - 2 slices, low slice first, one slice a stage.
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
  localparam int unsigned NUM_ROWS = NUM_PP + 2;
  localparam int unsigned PROD_W = 2 * CHUNK + 2;
  localparam int unsigned ADD_STAGES = NUM_STAGES - 2;
  localparam int unsigned SLICE_W = (OUT_W + ADD_STAGES - 1) / ADD_STAGES;
  localparam int unsigned TOP_LOW = (ADD_STAGES - 1) * SLICE_W;
  localparam int unsigned TOP_W = OUT_W - TOP_LOW;

  // Each level turns every three rows into two
  function automatic int unsigned rows_below(int unsigned rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int unsigned rows_at(int unsigned level);
    int unsigned rows = NUM_ROWS;
    for (int unsigned k = 0; k < level; k++) begin
      rows = rows_below(rows);
    end
    return rows;
  endfunction

  function automatic int unsigned count_levels();
    int unsigned levels = 0;
    for (int unsigned rows = NUM_ROWS; rows > 2; rows = rows_below(rows)) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned TREE_LEVELS = count_levels();

  if (NUM_STAGES < 4) begin : g_bad_stages
    $error("tbt_pair_lane_mult needs at least four stages");
  end

  logic signed [A_CHUNKS*CHUNK-1:0] a_wide;
  logic        [B_CHUNKS*CHUNK-1:0] b_wide;

  assign a_wide = (A_CHUNKS * CHUNK)'(a);
  assign b_wide = (B_CHUNKS * CHUNK)'(b);

  // Partial products, stage 1
  logic [OUT_W-1:0] row_s1[NUM_ROWS];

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
        row_s1[i*B_CHUNKS+j] <= chunk_wide;
      end
    end
  end

  always_ff @(posedge clk) begin
    row_s1[NUM_PP]   <= addend_c;
    row_s1[NUM_PP+1] <= addend_d;
  end

  // Wallace tree, stage 2
  for (genvar level = 0; level <= TREE_LEVELS; level++) begin : g_level
    localparam int unsigned ROWS = rows_at(level);

    logic [OUT_W-1:0] row[ROWS];

    if (level == 0) begin : g_leaves
      assign row = row_s1;
    end else begin : g_counters
      localparam int unsigned IN_ROWS = rows_at(level - 1);
      localparam int unsigned TRIPLES = IN_ROWS / 3;

      for (genvar t = 0; t < TRIPLES; t++) begin : g_triple
        logic [OUT_W-1:0] x;
        logic [OUT_W-1:0] y;
        logic [OUT_W-1:0] z;

        assign x          = g_level[level-1].row[3*t];
        assign y          = g_level[level-1].row[3*t+1];
        assign z          = g_level[level-1].row[3*t+2];
        assign row[2*t]   = x ^ y ^ z;
        assign row[2*t+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end

      // Rows left over from the triples go down a level as they are
      for (genvar k = 0; k < IN_ROWS % 3; k++) begin : g_pass
        assign row[2*TRIPLES+k] = g_level[level-1].row[3*TRIPLES+k];
      end
    end
  end

  logic [OUT_W-1:0] sum_s2;
  logic [OUT_W-1:0] carry_s2;

  always_ff @(posedge clk) begin
    sum_s2   <= g_level[TREE_LEVELS].row[0];
    carry_s2 <= g_level[TREE_LEVELS].row[1];
  end

  // Final add from stage 3, the low slices first, each passing its carry up a stage
  for (genvar stage = 0; stage < ADD_STAGES - 1; stage++) begin : g_add
    localparam int unsigned LOW = stage * SLICE_W;
    localparam int unsigned HIGH = LOW + SLICE_W;

    logic [ OUT_W-1:LOW] sum_row;
    logic [ OUT_W-1:LOW] carry_row;
    logic                carry_in;
    logic [   SLICE_W:0] slice_add;
    logic [    HIGH-1:0] done;
    logic                carry_out;
    logic [OUT_W-1:HIGH] sum_rest;
    logic [OUT_W-1:HIGH] carry_rest;

    if (stage == 0) begin : g_first
      assign sum_row   = sum_s2;
      assign carry_row = carry_s2;
      assign carry_in  = 1'b0;

      always_ff @(posedge clk) begin
        done <= slice_add[SLICE_W-1:0];
      end
    end else begin : g_next
      assign sum_row   = g_add[stage-1].sum_rest;
      assign carry_row = g_add[stage-1].carry_rest;
      assign carry_in  = g_add[stage-1].carry_out;

      always_ff @(posedge clk) begin
        done <= {slice_add[SLICE_W-1:0], g_add[stage-1].done};
      end
    end

    assign slice_add = {1'b0, sum_row[HIGH-1:LOW]} + {1'b0, carry_row[HIGH-1:LOW]}
        + (SLICE_W + 1)'(carry_in);

    always_ff @(posedge clk) begin
      carry_out  <= slice_add[SLICE_W];
      sum_rest   <= sum_row[OUT_W-1:HIGH];
      carry_rest <= carry_row[OUT_W-1:HIGH];
    end
  end

  // Top slice
  logic [TOP_W-1:0] top_add;

  assign top_add = g_add[ADD_STAGES-2].sum_rest + g_add[ADD_STAGES-2].carry_rest
      + TOP_W'(g_add[ADD_STAGES-2].carry_out);

  always_ff @(posedge clk) begin
    product <= {top_add, g_add[ADD_STAGES-2].done};
  end

endmodule
