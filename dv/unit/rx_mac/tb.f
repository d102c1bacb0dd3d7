-f rtl/tbt_rx_mac.f
dv/checkers/tbt_rx_mac_chk.sv
dv/unit/rx_mac/tb_rx_mac.sv
