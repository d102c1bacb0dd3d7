// top: tbt_order_tx
-f rtl/tbt_common.f
rtl/tbt_order_pkg.sv
rtl/tbt_order_queue.sv
rtl/tbt_order_store.sv
rtl/tbt_order_host.sv
rtl/tbt_order_build.sv
rtl/tbt_order_mac.sv
rtl/tbt_order_events.sv
rtl/tbt_order_tx.sv
