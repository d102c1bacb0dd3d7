[options]
mode cover
depth 17
vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang tbt_pkg.sv tbt_ram_1rw.sv tbt_ram_1rw_tiles.sv tbt_ram_1r1w.sv tbt_ram_1r1w_tiles.sv tbt_reset_sync.sv tbt_fifo.sv tbt_line_arb_pkg.sv tbt_replay_buf.sv tbt_line_arb_regs.sv tbt_line_arb_gap.sv tbt_line_arb_table.sv tbt_line_arb_live.sv tbt_line_arb_buffer.sv tbt_line_arb_route.sv tbt_line_arb.sv tbt_line_arb_fv.sv --top tbt_line_arb_fv -G USED_CHANNELS=1 -G TAG_W=3 -G FOLLOW_GAPS=1 -G MAX_WORDS=1 -G READY_ALWAYS=1 -G REACH_STEP=16
hierarchy -top tbt_line_arb_fv
proc
flatten
prep -top tbt_line_arb_fv
cutpoint w:u_dut.u_gap.cfg_gap_window
memory_map
opt -fast

[files]
../../rtl/tbt_pkg.sv
../../rtl/tbt_ram_1rw.sv
../../rtl/tbt_ram_1rw_tiles.sv
../../rtl/tbt_ram_1r1w.sv
../../rtl/tbt_ram_1r1w_tiles.sv
../../rtl/tbt_reset_sync.sv
../../rtl/tbt_fifo.sv
../../rtl/tbt_line_arb_pkg.sv
../../rtl/tbt_replay_buf.sv
../../rtl/tbt_line_arb_regs.sv
../../rtl/tbt_line_arb_gap.sv
../../rtl/tbt_line_arb_table.sv
../../rtl/tbt_line_arb_live.sv
../../rtl/tbt_line_arb_buffer.sv
../../rtl/tbt_line_arb_route.sv
../../rtl/tbt_line_arb.sv
tbt_line_arb_fv.sv
