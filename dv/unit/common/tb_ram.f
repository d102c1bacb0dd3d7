-f rtl/tbt_common.f
dv/unit/common/tb_ram_1rw_env.sv
dv/unit/common/tb_ram_1r1w_env.sv
dv/unit/common/tb_ram.sv
