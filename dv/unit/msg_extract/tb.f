-f rtl/tbt_msg_extract.f
dv/checkers/tbt_msg_extract_chk.sv
dv/checkers/tbt_msg_extract_cover.sv
dv/unit/msg_extract/tb_msg_extract.sv
