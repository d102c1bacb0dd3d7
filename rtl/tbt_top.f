// top: tbt_top
-f rtl/tbt_common.f
-f rtl/tbt_rx_mac.f
-f rtl/tbt_line_arb.f
-f rtl/tbt_msg_extract.f
-f rtl/tbt_book.f
-f rtl/tbt_pair_lane.f
-f rtl/tbt_risk.f
-f rtl/tbt_order_tx.f
rtl/tbt_ctrl_evt.sv
rtl/tbt_ctrl.sv
rtl/tbt_time_stats_err.sv
rtl/tbt_time_stats.sv
rtl/tbt_top.sv
