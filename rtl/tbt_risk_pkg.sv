// Widths, records and helpers shared by the stages of the risk gate
package tbt_risk_pkg;
  import tbt_pkg::*;

  localparam int unsigned HISTORY = 3;
  localparam int unsigned SUM_W = QTY_W + 9;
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

  // Quantity of one leg of another order on the same side of the same instrument
  function automatic logic [SUM_W-1:0] same_side_qty(
      input logic valid, input logic [INST_W-1:0] instrument, input tbt_order_side_e side,
      input logic [QTY_W-1:0] qty, input logic [INST_W-1:0] leg_instrument,
      input tbt_order_side_e leg_side);
    return (valid && instrument == leg_instrument && side == leg_side) ? SUM_W'(qty) : '0;
  endfunction

endpackage
