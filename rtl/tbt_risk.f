// top: tbt_risk
-f rtl/tbt_common.f
rtl/tbt_risk_pos.sv
rtl/tbt_risk_bucket.sv
rtl/tbt_risk_host.sv
rtl/tbt_risk.sv
