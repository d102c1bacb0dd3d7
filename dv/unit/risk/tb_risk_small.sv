// The risk testbench at the sizes of the formal builds
module tb_risk_small;

  tb_risk #(
      .TB_INSTRUMENTS(4),
      .TB_PAIRS      (2)
  ) u_tb ();

endmodule
