-f rtl/tbt_top.f
dv/checkers/tbt_book_chk.sv
dv/checkers/tbt_ctrl_chk.sv
dv/checkers/tbt_fifo_chk.sv
dv/checkers/tbt_line_arb_chk.sv
dv/checkers/tbt_replay_buf_chk.sv
dv/checkers/tbt_msg_extract_chk.sv
dv/checkers/tbt_order_tx_chk.sv
dv/checkers/tbt_pair_lane_chk.sv
dv/checkers/tbt_risk_chk.sv
dv/checkers/tbt_rx_mac_chk.sv
dv/checkers/tbt_time_stats_err_chk.sv
dv/top/tbt_tb_xgmii_src.sv
dv/top/tbt_tb_xgmii_mon.sv
dv/top/tbt_tb_axil_drv.sv
dv/top/tbt_tb_axis_host_drv.sv
dv/top/tbt_tb_evt_mon.sv
dv/checkers/tbt_book_cover.sv
dv/checkers/tbt_msg_extract_cover.sv
dv/checkers/tbt_pair_lane_cover.sv
dv/checkers/tbt_risk_cover.sv
dv/checkers/tbt_order_tx_cover.sv
dv/top/tbt_tb_cover.sv
dv/top/tbt_tb_probe_pkg.sv
dv/top/tbt_tb_risk_host_mon.sv
dv/top/tbt_tb_book_host_mon.sv
dv/top/tbt_tb_top.sv
