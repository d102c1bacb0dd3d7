// top: tbt_line_arb
// top: tbt_line_arb -GREPLAY_BYTES=1024 -GREPLAY_FRAMES=2
-f rtl/tbt_common.f
rtl/tbt_line_arb_pkg.sv
rtl/tbt_replay_buf.sv
rtl/tbt_line_arb_regs.sv
rtl/tbt_line_arb_gap.sv
rtl/tbt_line_arb_table.sv
rtl/tbt_line_arb_live.sv
rtl/tbt_line_arb_buffer.sv
rtl/tbt_line_arb_route.sv
rtl/tbt_line_arb.sv
