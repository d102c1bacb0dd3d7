// Token buckets of the risk gate. Each pair has its own period and depth in a
// flop table, and its own refill counter, so every pair refills in the same
// cycle and four lanes can read their pairs at once. Tokens leave a bucket only
// when an order's FCS leaves the port (charge); orders still queued are
// subtracted by the checks.
module tbt_risk_bucket
  import tbt_pkg::*;
#(
    parameter  int unsigned NUM_PAIRS_P    = tbt_pkg::NUM_PAIRS,
    localparam int unsigned PAIR_INDEX_W   = (NUM_PAIRS_P > 1) ? $clog2(NUM_PAIRS_P) : 1,
    localparam int unsigned PAIR_LEVEL_W   = 8,
    localparam int unsigned PAIR_PERIOD_W  = 16,
    localparam int unsigned GLOBAL_LEVEL_W = 16,
    localparam int unsigned PAIR_ROW_W     = 1 + PAIR_LEVEL_W + PAIR_PERIOD_W
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // Pair table writes from the host window
    input  logic                      table_we,
    input  logic [  PAIR_INDEX_W-1:0] table_pair,
    input  logic [  PAIR_LEVEL_W-1:0] table_depth,
    input  logic [ PAIR_PERIOD_W-1:0] table_period,
    input  logic                      table_inject,
    input  logic [              31:0] pair_tick_period,
    input  logic [GLOBAL_LEVEL_W-1:0] global_depth,
    input  logic [              31:0] global_period,
    input  logic                      charge,
    input  logic [        PAIR_W-1:0] charge_pair,
    output logic [GLOBAL_LEVEL_W-1:0] global_level,
    output logic [  PAIR_LEVEL_W-1:0] pair_level      [NUM_PAIRS_P],
    output logic [    PAIR_ROW_W-1:0] pair_row        [NUM_PAIRS_P]
);

  // Row layout: parity, depth, period
  localparam int unsigned ROW_PARITY = PAIR_ROW_W - 1;

  // Shared ticks
  logic [31:0] global_count;
  logic [31:0] pair_tick_count;
  logic        global_tick;
  logic        pair_tick;

  assign global_tick = (global_period != '0) && (global_count >= global_period - 1'b1);
  assign pair_tick   = (pair_tick_period != '0) && (pair_tick_count >= pair_tick_period - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_count    <= '0;
      pair_tick_count <= '0;
    end else begin
      global_count    <= global_tick ? '0 : global_count + 1'b1;
      pair_tick_count <= pair_tick ? '0 : pair_tick_count + 1'b1;
    end
  end

  // Global bucket
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_level <= '0;
    end else begin
      logic [GLOBAL_LEVEL_W:0] level;
      level = {1'b0, global_level};
      if (charge && level != '0) begin
        level = level - 1'b1;
      end
      if (global_tick) begin
        level = level + 1'b1;
      end
      if (level > {1'b0, global_depth}) begin
        level = {1'b0, global_depth};
      end
      global_level <= level[GLOBAL_LEVEL_W-1:0];
    end
  end

  // Pair table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pair = 0; pair < NUM_PAIRS_P; pair++) begin
        pair_row[pair] <= '0;
      end
    end else if (table_we) begin
      pair_row[table_pair] <= {
        ^{table_depth, table_period} ^ table_inject, table_depth, table_period
      };
    end
  end

  // Pair buckets, each with its own refill counter in pair ticks
  for (genvar pair = 0; pair < NUM_PAIRS_P; pair++) begin : g_pair
    logic [ PAIR_LEVEL_W-1:0] depth;
    logic [PAIR_PERIOD_W-1:0] period;
    logic [PAIR_PERIOD_W-1:0] count;
    logic                     refill;
    logic                     written;
    logic                     charged;

    assign depth   = pair_row[pair][ROW_PARITY-1-:PAIR_LEVEL_W];
    assign period  = pair_row[pair][PAIR_PERIOD_W-1:0];
    assign refill  = pair_tick && (period != '0) && (count >= period - 1'b1);
    assign written = table_we && table_pair == PAIR_INDEX_W'(pair);
    assign charged = charge && charge_pair == PAIR_W'(pair);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count <= '0;
      end else if (written || refill) begin
        count <= '0;
      end else if (pair_tick) begin
        count <= count + 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pair_level[pair] <= '0;
      end else begin
        logic [PAIR_LEVEL_W:0] level;
        level = {1'b0, pair_level[pair]};
        if (charged && level != '0) begin
          level = level - 1'b1;
        end
        if (refill) begin
          level = level + 1'b1;
        end
        if (level > {1'b0, depth}) begin
          level = {1'b0, depth};
        end
        pair_level[pair] <= level[PAIR_LEVEL_W-1:0];
      end
    end
  end

endmodule
