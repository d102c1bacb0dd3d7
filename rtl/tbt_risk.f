// top: tbt_risk
-f rtl/tbt_common.f
rtl/tbt_risk_pkg.sv
rtl/tbt_risk_pos.sv
rtl/tbt_risk_bucket.sv
rtl/tbt_risk_host.sv
rtl/tbt_risk_sum.sv
rtl/tbt_risk_check.sv
rtl/tbt_risk_push.sv
rtl/tbt_risk_evt.sv
rtl/tbt_risk.sv
