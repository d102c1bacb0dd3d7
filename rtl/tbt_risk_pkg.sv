// Widths, records and helpers shared by the stages of the risk gate
package tbt_risk_pkg;
  import tbt_pkg::*;

  localparam int unsigned HISTORY = 3;
  localparam int unsigned SUM_W = QTY_W + 9;
  localparam int unsigned CSA_OPS = 32;
  localparam int unsigned PAIR_LEVEL_W = 8;
  localparam int unsigned GLOBAL_LEVEL_W = 16;
  localparam int unsigned TOKEN_W = GLOBAL_LEVEL_W + 2;
  localparam int unsigned SLOT_W = QUEUE_IDX_W + 3;
  localparam int unsigned LEGS_W = 4;

  // A pushed leg as the checks of later messages see it
  typedef struct packed {
    logic              valid;
    tbt_emask_t        dep;
    logic [INST_W-1:0] instrument;
    tbt_order_side_e   side;
    logic [QTY_W-1:0]  qty;
    logic [PAIR_W-1:0] pair;
  } tbt_risk_recent_t;

  // Many operands reduced by carry-save rows to two whose sum is theirs
  function automatic logic [1:0][SUM_W-1:0] carry_save(input logic [CSA_OPS-1:0][SUM_W-1:0] ops);
    logic [CSA_OPS-1:0][SUM_W-1:0] row;
    logic [CSA_OPS-1:0][SUM_W-1:0] next;
    int                            count;
    int                            kept;
    row   = ops;
    count = CSA_OPS;
    for (int level = 0; level < 10; level++) begin
      if (count > 2) begin
        next = '0;
        kept = 0;
        for (int group = 0; group + 2 < count; group += 3) begin
          next[kept] = row[group] ^ row[group+1] ^ row[group+2];
          next[kept+1] = ((row[group] & row[group+1]) | (row[group] & row[group+2])
              | (row[group+1] & row[group+2])) << 1;
          kept += 2;
        end
        for (int rest = count - (count % 3); rest < count; rest++) begin
          next[kept] = row[rest];
          kept += 1;
        end
        row   = next;
        count = kept;
      end
    end
    return {row[1], row[0]};
  endfunction

  // Sum of many operands: carry-save rows down to two, then one add
  function automatic logic [SUM_W-1:0] add_many(input logic [CSA_OPS-1:0][SUM_W-1:0] ops);
    logic [1:0][SUM_W-1:0] rows;
    rows = carry_save(ops);
    return rows[0] + rows[1];
  endfunction

  // Quantity of one leg of another order on the same side of the same instrument
  function automatic logic [SUM_W-1:0] same_side_qty(
      input logic valid, input logic [INST_W-1:0] instrument, input tbt_order_side_e side,
      input logic [QTY_W-1:0] qty, input logic [INST_W-1:0] leg_instrument,
      input tbt_order_side_e leg_side);
    return (valid && instrument == leg_instrument && side == leg_side) ? SUM_W'(qty) : '0;
  endfunction

endpackage
