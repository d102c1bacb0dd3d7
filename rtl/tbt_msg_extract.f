// top: tbt_msg_extract
-f rtl/tbt_common.f
rtl/tbt_msg_extract_pkg.sv
rtl/tbt_msg_extract_regs.sv
rtl/tbt_msg_extract_decide.sv
rtl/tbt_msg_extract.sv
