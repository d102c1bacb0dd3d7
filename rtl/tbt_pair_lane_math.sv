// Exact residual and z-score of one message, with the threshold compares and the reported z.
// r = P_A*2^24 + (-beta)*P_B + (-mu) comes out of the first multiplier after five cycles and
// z = r * (1/sigma) out of the second after four more, and the compares and the rounding of the
// report take the last cycle. Operands enter in cycle 10 of the main path and the results leave
// in cycle 20.
module tbt_pair_lane_math
  import tbt_pkg::*;
  import tbt_pair_lane_pkg::*;
(
    input  logic                             clk,
    input  logic              [HPRICE_W-1:0] operand_price_a_s2,
    input  logic              [HPRICE_W-1:0] operand_price_b_s2,
    input  logic signed       [    NB_W-1:0] operand_neg_beta_s2,
    input  logic signed       [   NMU_W-1:0] operand_neg_mu_s2,
    input  logic              [ RECIP_W-1:0] operand_recip_s2,
    input  logic              [THRESH_W-1:0] operand_entry_s2,
    input  logic              [THRESH_W-1:0] operand_exit_s2,
    input  logic              [THRESH_W-1:0] operand_hysteresis_s2,
    output tbt_lane_compare_t                math_fsm_compare_s12,
    output logic              [  ZREP_W-1:0] math_fsm_z_report_s12,
    output logic                             math_fsm_z_saturated_s12
);

  localparam int unsigned SHIFT = Z_EXACT_FRAC - ZREP_FRAC;
  localparam int unsigned T_W = Z_EXACT_W - SHIFT;
  localparam int unsigned WIDE_THRESH_W = THRESH_W + SHIFT + 2;
  localparam int unsigned Z_DELAY = 9;
  localparam int unsigned RECIP_DELAY = 5;
  localparam int unsigned RESIDUAL_STAGES = 5;
  localparam int unsigned Z_STAGES = 4;

  // Residual
  logic [R_W-1:0] residual_addend_price;
  logic [R_W-1:0] residual_addend_mu;
  logic [R_W-1:0] math_residual_s7;
  logic [Z_EXACT_W-1:0] math_z_exact_s11;

  assign residual_addend_price = R_W'(operand_price_a_s2) << BETA_FRAC;
  assign residual_addend_mu    = R_W'(operand_neg_mu_s2);

  // r as one product with the price and mu terms as its addends
  tbt_pair_lane_mult #(
      .A_W       (NB_W),
      .B_W       (HPRICE_W),
      .OUT_W     (R_W),
      .NUM_STAGES(RESIDUAL_STAGES)
  ) u_residual (
      .clk     (clk),
      .a       (operand_neg_beta_s2),
      .b       (operand_price_b_s2),
      .addend_c(residual_addend_price),
      .addend_d(residual_addend_mu),
      .product (math_residual_s7)
  );

  // Reciprocal waits for r
  logic [RECIP_W-1:0] recip_delay[RECIP_DELAY];

  always_ff @(posedge clk) begin
    recip_delay[0] <= operand_recip_s2;
    for (int k = 1; k < RECIP_DELAY; k++) begin
      recip_delay[k] <= recip_delay[k-1];
    end
  end

  // z
  tbt_pair_lane_mult #(
      .A_W       (R_W),
      .B_W       (RECIP_W),
      .OUT_W     (Z_EXACT_W),
      .NUM_STAGES(Z_STAGES)
  ) u_z (
      .clk     (clk),
      .a       (math_residual_s7),
      .b       (recip_delay[RECIP_DELAY-1]),
      .addend_c('0),
      .addend_d('0),
      .product (math_z_exact_s11)
  );

  // Thresholds at 40 fraction bits, signed, ready when z is
  logic signed [WIDE_THRESH_W-1:0] wide_entry_s3;
  logic signed [WIDE_THRESH_W-1:0] wide_exit_s3;
  logic signed [WIDE_THRESH_W-1:0] wide_rearm_s3;
  logic signed [WIDE_THRESH_W-1:0] wide_entry_delay[Z_DELAY-1];
  logic signed [WIDE_THRESH_W-1:0] wide_exit_delay[Z_DELAY-1];
  logic signed [WIDE_THRESH_W-1:0] wide_rearm_delay[Z_DELAY-1];
  logic signed [WIDE_THRESH_W-1:0] wide_minus_entry_s4;
  logic signed [WIDE_THRESH_W-1:0] wide_minus_exit_s4;
  logic signed [WIDE_THRESH_W-1:0] wide_minus_rearm_s4;
  logic signed [WIDE_THRESH_W-1:0] minus_entry_delay[Z_DELAY-2];
  logic signed [WIDE_THRESH_W-1:0] minus_exit_delay[Z_DELAY-2];
  logic signed [WIDE_THRESH_W-1:0] minus_rearm_delay[Z_DELAY-2];

  // A hysteresis at or above entry leaves the rearm window empty
  always_ff @(posedge clk) begin
    wide_entry_s3 <= WIDE_THRESH_W'({operand_entry_s2, SHIFT'(0)});
    wide_exit_s3 <= WIDE_THRESH_W'({operand_exit_s2, SHIFT'(0)});
    wide_rearm_s3 <= WIDE_THRESH_W'({operand_entry_s2, SHIFT'(0)})
        - WIDE_THRESH_W'({operand_hysteresis_s2, SHIFT'(0)});
  end

  always_ff @(posedge clk) begin
    wide_minus_entry_s4 <= -wide_entry_s3;
    wide_minus_exit_s4  <= -wide_exit_s3;
    wide_minus_rearm_s4 <= -wide_rearm_s3;
  end

  always_ff @(posedge clk) begin
    wide_entry_delay[0] <= wide_entry_s3;
    wide_exit_delay[0]  <= wide_exit_s3;
    wide_rearm_delay[0] <= wide_rearm_s3;
    for (int k = 1; k < Z_DELAY - 1; k++) begin
      wide_entry_delay[k] <= wide_entry_delay[k-1];
      wide_exit_delay[k]  <= wide_exit_delay[k-1];
      wide_rearm_delay[k] <= wide_rearm_delay[k-1];
    end
  end

  always_ff @(posedge clk) begin
    minus_entry_delay[0] <= wide_minus_entry_s4;
    minus_exit_delay[0]  <= wide_minus_exit_s4;
    minus_rearm_delay[0] <= wide_minus_rearm_s4;
    for (int k = 1; k < Z_DELAY - 2; k++) begin
      minus_entry_delay[k] <= minus_entry_delay[k-1];
      minus_exit_delay[k]  <= minus_exit_delay[k-1];
      minus_rearm_delay[k] <= minus_rearm_delay[k-1];
    end
  end

  // Exact compares
  logic signed       [Z_EXACT_W-1:0] z_signed;
  logic signed       [Z_EXACT_W-1:0] entry_z;
  logic signed       [Z_EXACT_W-1:0] exit_z;
  logic signed       [Z_EXACT_W-1:0] rearm_z;
  logic signed       [Z_EXACT_W-1:0] minus_entry_z;
  logic signed       [Z_EXACT_W-1:0] minus_exit_z;
  logic signed       [Z_EXACT_W-1:0] minus_rearm_z;
  tbt_lane_compare_t                 compare;

  assign z_signed      = math_z_exact_s11;
  assign entry_z       = Z_EXACT_W'(wide_entry_delay[Z_DELAY-2]);
  assign exit_z        = Z_EXACT_W'(wide_exit_delay[Z_DELAY-2]);
  assign rearm_z       = Z_EXACT_W'(wide_rearm_delay[Z_DELAY-2]);
  assign minus_entry_z = Z_EXACT_W'(minus_entry_delay[Z_DELAY-3]);
  assign minus_exit_z  = Z_EXACT_W'(minus_exit_delay[Z_DELAY-3]);
  assign minus_rearm_z = Z_EXACT_W'(minus_rearm_delay[Z_DELAY-3]);

  always_comb begin
    compare.at_or_above_entry       = z_signed >= entry_z;
    compare.at_or_below_minus_entry = z_signed <= minus_entry_z;
    compare.at_or_above_minus_exit  = z_signed >= minus_exit_z;
    compare.at_or_below_exit        = z_signed <= exit_z;
    compare.inside_rearm            = (z_signed < rearm_z) && (z_signed > minus_rearm_z);
  end

  // Report: round half away from zero to Q8.16, then saturate
  logic [   T_W-1:0] z_truncated;
  logic              z_negative;
  logic              round_up;
  logic              upper_zero;
  logic              upper_ones;
  logic [ZREP_W+1:0] rounded;
  logic              fits;
  logic [ZREP_W-1:0] report;

  assign z_truncated = math_z_exact_s11[Z_EXACT_W-1:SHIFT];
  assign z_negative = math_z_exact_s11[Z_EXACT_W-1];
  assign round_up = z_negative ? (math_z_exact_s11[SHIFT-1] && (|math_z_exact_s11[SHIFT-2:0]))
                                 : math_z_exact_s11[SHIFT-1];
  assign upper_zero = ~|z_truncated[T_W-1:ZREP_W];
  assign upper_ones = &z_truncated[T_W-1:ZREP_W];
  assign rounded = {z_truncated[ZREP_W], z_truncated[ZREP_W:0]} + (ZREP_W + 2)'(round_up);
  assign fits = (upper_zero || upper_ones) && (rounded[ZREP_W+1:ZREP_W-1] == 3'b000
                                               || rounded[ZREP_W+1:ZREP_W-1] == 3'b111);
  assign report = fits ? rounded[ZREP_W-1:0]
                       : (z_negative ? {1'b1, {(ZREP_W - 1) {1'b0}}} : {1'b0, {(ZREP_W - 1) {1'b1}}});

  always_ff @(posedge clk) begin
    math_fsm_compare_s12     <= compare;
    math_fsm_z_report_s12    <= report;
    math_fsm_z_saturated_s12 <= !fits;
  end

endmodule
