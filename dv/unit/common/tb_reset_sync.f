-f rtl/tbt_common.f
dv/unit/common/tb_reset_sync.sv
