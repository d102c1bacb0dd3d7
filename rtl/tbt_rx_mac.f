// top: tbt_rx_mac
-f rtl/tbt_common.f
rtl/tbt_rx_mac_regs.sv
rtl/tbt_rx_mac_port.sv
rtl/tbt_rx_mac.sv
