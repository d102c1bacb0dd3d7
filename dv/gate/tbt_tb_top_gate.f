dv/top/tbt_tb_xgmii_src.sv
dv/top/tbt_tb_xgmii_mon.sv
dv/top/tbt_tb_axil_drv.sv
dv/top/tbt_tb_axis_host_drv.sv
dv/top/tbt_tb_evt_mon.sv
dv/top/tbt_tb_probe_pkg.sv
dv/top/tbt_tb_top.sv
