// top: tbt_msg_extract
-f rtl/tbt_common.f
rtl/tbt_msg_extract_pkg.sv
rtl/tbt_msg_extract_regs.sv
rtl/tbt_msg_extract_decide.sv
rtl/tbt_msg_extract_frame.sv
rtl/tbt_msg_extract_queue.sv
rtl/tbt_msg_extract_merge.sv
rtl/tbt_msg_extract_size.sv
rtl/tbt_msg_extract.sv
