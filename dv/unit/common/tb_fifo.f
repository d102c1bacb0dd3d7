-f rtl/tbt_common.f
dv/checkers/tbt_fifo_chk.sv
dv/unit/common/tb_fifo_env.sv
dv/unit/common/tb_fifo.sv
