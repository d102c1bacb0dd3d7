// top: tbt_fifo
// top: tbt_fifo -GUSE_RAM=1 -GDEPTH=40 -GWIDTH=72
// top: tbt_ram_1rw
// top: tbt_ram_1rw -GDEPTH=600 -GWIDTH=70 +define+TBT_SYNTH_MACROS
// top: tbt_ram_1r1w
// top: tbt_ram_1r1w -GDEPTH=300 -GWIDTH=100 +define+TBT_SYNTH_MACROS
// top: tbt_reset_sync
rtl/tbt_pkg.sv
rtl/tbt_ram_1rw.sv
rtl/tbt_ram_1rw_tiles.sv
rtl/tbt_ram_1r1w.sv
rtl/tbt_ram_1r1w_tiles.sv
rtl/tbt_reset_sync.sv
rtl/tbt_fifo.sv
