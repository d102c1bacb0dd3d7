-f rtl/tbt_risk.f
dv/checkers/tbt_risk_chk.sv
dv/checkers/tbt_risk_cover.sv
dv/unit/risk/tb_risk_model.sv
dv/unit/risk/tb_risk.sv
