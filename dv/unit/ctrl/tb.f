-f rtl/tbt_common.f
rtl/tbt_ctrl_evt.sv
rtl/tbt_ctrl.sv
dv/checkers/tbt_ctrl_chk.sv
dv/unit/ctrl/tb_ctrl.sv
