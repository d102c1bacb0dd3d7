-f rtl/tbt_order_tx.f
dv/checkers/tbt_order_tx_chk.sv
dv/checkers/tbt_order_tx_cover.sv
+incdir+dv/unit/order_tx
dv/unit/order_tx/tb_order_tx.sv
