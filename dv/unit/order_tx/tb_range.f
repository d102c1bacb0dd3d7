-f rtl/tbt_order_tx.f
dv/checkers/tbt_order_tx_chk.sv
dv/unit/order_tx/tb_order_tx_range.sv
