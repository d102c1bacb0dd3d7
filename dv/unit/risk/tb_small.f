-f dv/unit/risk/tb.f
dv/unit/risk/tb_risk_small.sv
