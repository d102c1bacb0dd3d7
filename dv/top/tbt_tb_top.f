-f rtl/tbt_top.f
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
dv/top/tbt_tb_top.sv
