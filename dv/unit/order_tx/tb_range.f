-f rtl/tbt_order_tx.f
dv/checkers/tbt_order_tx_chk.sv
dv/checkers/tbt_order_tx_cover.sv
dv/unit/order_tx/tb_order_tx_range.sv
