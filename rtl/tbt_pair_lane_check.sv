// Risk pre-checks of the four orders a pair could send: both legs, buying and selling.
// Price, quantity, collar and notional are checked while the math runs. The position is
// sampled in cycle 19 (committed position plus the queued orders on the same side, so that a
// queued order never gives credit) and turned into a headroom in cycle 20, when the decision
// picks the two orders it needs.
module tbt_pair_lane_check
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
(
    input logic clk,
    input tbt_lane_leg_t [1:0] row_leg_s2,
    input tbt_lane_committed_t [1:0] row_committed_s2,
    input tbt_limits_t [1:0] row_limits_s2,
    input logic [1:0] row_limits_ok_s2,
    input logic [1:0][QTY_W-1:0] row_qty_s2,
    input logic [AGGRESSION_W-1:0] row_aggression_s2,
    input logic [INST_W-1:0] ctx_instrument_a_s11,
    input logic [INST_W-1:0] ctx_instrument_b_s11,
    input tbt_pos_pair_t risk_lane_pos,
    input tbt_order_entry_t [ORDER_QUEUE_DEPTH-1:0] ord_all_queue,
    output tbt_lane_precheck_t [1:0][1:0] check_fsm_order_s12,
    output logic signed [1:0][1:0][HEADROOM_W-1:0] check_fsm_headroom_s12
);

  localparam int unsigned CHECK_DELAY = 5;
  localparam int unsigned QTY_DELAY = 9;
  localparam int unsigned LIMIT_DELAY = 9;
  localparam int unsigned DIFF_W = HPRICE_W + 2;
  localparam int unsigned WIDE_W = TOTAL_W + 2;
  localparam logic signed [WIDE_W-1:0] HEADROOM_MAX = {
    {(WIDE_W - HEADROOM_W + 1) {1'b0}}, {(HEADROOM_W - 1) {1'b1}}
  };
  localparam logic signed [WIDE_W-1:0] HEADROOM_MIN = {
    {(WIDE_W - HEADROOM_W + 1) {1'b1}}, {(HEADROOM_W - 1) {1'b0}}
  };

  // Order prices and the cheap checks, cycle 10
  tbt_lane_precheck_t [1:0][1:0] order_s3;
  logic [1:0][HPRICE_W-1:0] centre_s3;
  logic [1:0] uncommitted_s3;
  logic [1:0][1:0][QTY_W-1:0] qty_s3;

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < 2; leg++) begin
      logic [HPRICE_W-1:0] buy_price;
      logic [HPRICE_W-1:0] sell_price;
      tbt_risk_reason_t    common_fail;
      buy_price = HPRICE_W'(row_leg_s2[leg].ask) + HPRICE_W'(row_aggression_s2);
      sell_price = HPRICE_W'(row_leg_s2[leg].bid) - HPRICE_W'(row_aggression_s2);
      common_fail = '0;
      common_fail.inhibit = !row_limits_ok_s2[leg];
      common_fail.qty = row_qty_s2[leg] > row_limits_s2[leg].max_qty;
      order_s3[leg][ORDER_BUY] <= '{price: buy_price[PRICE_W-1:0], fail: common_fail};
      order_s3[leg][ORDER_BUY].fail.price <= !row_leg_s2[leg].valid || buy_price[PRICE_W];
      order_s3[leg][ORDER_SELL] <= '{price: sell_price[PRICE_W-1:0], fail: common_fail};
      order_s3[leg][ORDER_SELL].fail.price <= !row_leg_s2[leg].valid || sell_price[PRICE_W]
          || (sell_price[PRICE_W-1:0] == '0);
      centre_s3[leg] <= HPRICE_W'(row_committed_s2[leg].bid) + HPRICE_W'(row_committed_s2[leg].ask);
      uncommitted_s3[leg] <= (row_committed_s2[leg].bid == '0) || (row_committed_s2[leg].ask == '0);
      qty_s3[leg][ORDER_BUY] <= row_qty_s2[leg];
      qty_s3[leg][ORDER_SELL] <= row_qty_s2[leg];
    end
  end

  // Limits follow the order to each check
  tbt_limits_t [1:0] limits_delay[LIMIT_DELAY];

  always_ff @(posedge clk) begin
    limits_delay[0] <= row_limits_s2;
    for (int k = 1; k < LIMIT_DELAY; k++) begin
      limits_delay[k] <= limits_delay[k-1];
    end
  end

  // Collar, cycles 11 and 12. A leg without a committed top has no centre and fails.
  logic signed [1:0][1:0][DIFF_W-1:0] collar_diff_s4;
  logic [1:0] uncommitted_s4;
  logic [1:0][1:0] collar_fail_s5;

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < 2; leg++) begin
      for (int side = 0; side < 2; side++) begin
        collar_diff_s4[leg][side] <= DIFF_W'({order_s3[leg][side].price, 1'b0})
            - DIFF_W'(centre_s3[leg]);
      end
    end
    uncommitted_s4 <= uncommitted_s3;
  end

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < 2; leg++) begin
      for (int side = 0; side < 2; side++) begin
        logic [DIFF_W-1:0] magnitude;
        magnitude = collar_diff_s4[leg][side][DIFF_W-1] ? -collar_diff_s4[leg][side]
                                                        : collar_diff_s4[leg][side];
        collar_fail_s5[leg][side] <= uncommitted_s4[leg]
            || (magnitude > DIFF_W'(limits_delay[1][leg].collar));
      end
    end
  end

  // Notional, cycles 11 to 15
  logic [1:0][1:0][NOTIONAL_W-1:0] notional_s7;
  logic [1:0][1:0] notional_fail_s8;

  for (genvar leg = 0; leg < 2; leg++) begin : g_leg
    for (genvar side = 0; side < 2; side++) begin : g_side
      tbt_pair_lane_mult #(
          .A_W  (QTY_W + 1),
          .B_W  (PRICE_W),
          .OUT_W(NOTIONAL_W)
      ) u_notional (
          .clk     (clk),
          .a       ({1'b0, qty_s3[leg][side]}),
          .b       (order_s3[leg][side].price),
          .addend_c('0),
          .addend_d('0),
          .product (notional_s7[leg][side])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < 2; leg++) begin
      for (int side = 0; side < 2; side++) begin
        notional_fail_s8[leg][side] <= notional_s7[leg][side] > limits_delay[4][leg].max_notional;
      end
    end
  end

  // Gather the fail bits in cycle 16
  tbt_lane_precheck_t [1:0][1:0] order_delay[CHECK_DELAY];
  tbt_lane_precheck_t [1:0][1:0] order_s9;
  logic [1:0][1:0] collar_fail_delay[3];

  always_ff @(posedge clk) begin
    order_delay[0] <= order_s3;
    for (int k = 1; k < CHECK_DELAY; k++) begin
      order_delay[k] <= order_delay[k-1];
    end
    collar_fail_delay[0] <= collar_fail_s5;
    collar_fail_delay[1] <= collar_fail_delay[0];
    collar_fail_delay[2] <= collar_fail_delay[1];
  end

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < 2; leg++) begin
      for (int side = 0; side < 2; side++) begin
        order_s9[leg][side] <= order_delay[CHECK_DELAY-1][leg][side];
        order_s9[leg][side].fail.collar <= collar_fail_delay[2][leg][side];
        order_s9[leg][side].fail.notional <= notional_fail_s8[leg][side];
      end
    end
  end

  tbt_lane_precheck_t [1:0][1:0] order_s10;
  tbt_lane_precheck_t [1:0][1:0] order_s11;
  tbt_lane_precheck_t [1:0][1:0] order_s12;

  always_ff @(posedge clk) begin
    order_s10 <= order_s9;
    order_s11 <= order_s10;
    order_s12 <= order_s11;
  end

  logic [1:0][QTY_W-1:0] qty_delay[QTY_DELAY];

  always_ff @(posedge clk) begin
    qty_delay[0] <= {qty_s3[1][ORDER_BUY], qty_s3[0][ORDER_BUY]};
    for (int k = 1; k < QTY_DELAY; k++) begin
      qty_delay[k] <= qty_delay[k-1];
    end
  end

  // Position sample, cycle 19, one total per side. Queued buys (positive) go into the buy total,
  // queued sells into the sell total, and the position and the 16 queue terms are one sum.
  localparam int unsigned NUM_TERMS = ORDER_QUEUE_DEPTH + 1;

  typedef logic [WIDE_W-1:0] wide_t;

  logic [1:0][INST_W-1:0] leg_instrument;
  logic [1:0][POS_W-1:0] leg_position;
  logic [1:0][1:0][WIDE_W-1:0] total_s12;
  logic [POS_W-1:0] max_position_s12[2];

  assign leg_instrument = {ctx_instrument_b_s11, ctx_instrument_a_s11};
  assign leg_position   = {risk_lane_pos.leg_b, risk_lane_pos.leg_a};

  always_ff @(posedge clk) begin
    for (int leg = 0; leg < 2; leg++) begin
      for (int side = 0; side < 2; side++) begin
        wide_t terms [NUM_TERMS];
        wide_t total;
        terms[ORDER_QUEUE_DEPTH] = WIDE_W'($signed(leg_position[leg]));
        for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
          terms[entry] = '0;
          if (ord_all_queue[entry].valid
              && (ord_all_queue[entry].instrument == leg_instrument[leg])
              && (ord_all_queue[entry].qty[QTY_W-1] == (side == int'(ORDER_SELL)))) begin
            terms[entry] = WIDE_W'(ord_all_queue[entry].qty);
          end
        end
        total = terms[ORDER_QUEUE_DEPTH];
        for (int entry = 0; entry < ORDER_QUEUE_DEPTH; entry++) begin
          total = total + terms[entry];
        end
        total_s12[leg][side] <= total;
      end
      max_position_s12[leg] <= limits_delay[LIMIT_DELAY-1][leg].max_position;
    end
  end

  // Headroom in the order's direction, cycle 20
  always_comb begin
    for (int leg = 0; leg < 2; leg++) begin
      for (int side = 0; side < 2; side++) begin
        logic signed [WIDE_W-1:0] headroom;
        logic signed [WIDE_W-1:0] limit;
        logic signed [WIDE_W-1:0] total;
        limit = WIDE_W'({1'b0, max_position_s12[leg]});
        total = total_s12[leg][side];
        headroom = (side == int'(ORDER_BUY)) ? limit - total : limit + total;
        if (headroom > HEADROOM_MAX) begin
          check_fsm_headroom_s12[leg][side] = {1'b0, {(HEADROOM_W - 1) {1'b1}}};
        end else if (headroom < HEADROOM_MIN) begin
          check_fsm_headroom_s12[leg][side] = {1'b1, {(HEADROOM_W - 1) {1'b0}}};
        end else begin
          check_fsm_headroom_s12[leg][side] = headroom[HEADROOM_W-1:0];
        end
        check_fsm_order_s12[leg][side] = order_s12[leg][side];
        check_fsm_order_s12[leg][side].fail.position = headroom
            < WIDE_W'({1'b0, qty_delay[QTY_DELAY-1][leg]});
      end
    end
  end

endmodule
