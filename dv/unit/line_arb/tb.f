-f rtl/tbt_line_arb.f
dv/checkers/tbt_line_arb_chk.sv
dv/checkers/tbt_replay_buf_chk.sv
dv/unit/line_arb/tb_line_arb.sv
dv/unit/line_arb/tb_line_arb_model.sv
