[options]
mode cover
depth 22

[engines]
smtbmc yices

[script]
read_slang tbt_pkg.sv tbt_ram_1rw.sv tbt_ram_1rw_tiles.sv tbt_ram_1r1w.sv tbt_ram_1r1w_tiles.sv tbt_reset_sync.sv tbt_fifo.sv tbt_order_pkg.sv tbt_order_queue.sv tbt_order_store.sv tbt_order_host.sv tbt_order_build.sv tbt_order_mac.sv tbt_order_events.sv tbt_order_tx.sv tbt_order_tx_fv.sv --top tbt_order_tx_fv -G PROOF=4 -G CHECK_FCS=1
hierarchy -top tbt_order_tx_fv
proc
flatten
cutpoint w:u_dut.u_store.ram_rdata
cutpoint w:u_dut.u_host.ram_rdata
cutpoint w:u_dut.host_build_bank
prep -top tbt_order_tx_fv

[files]
../../rtl/tbt_pkg.sv
../../rtl/tbt_ram_1rw.sv
../../rtl/tbt_ram_1rw_tiles.sv
../../rtl/tbt_ram_1r1w.sv
../../rtl/tbt_ram_1r1w_tiles.sv
../../rtl/tbt_reset_sync.sv
../../rtl/tbt_fifo.sv
../../rtl/tbt_order_pkg.sv
../../rtl/tbt_order_queue.sv
../../rtl/tbt_order_store.sv
../../rtl/tbt_order_host.sv
../../rtl/tbt_order_build.sv
../../rtl/tbt_order_mac.sv
../../rtl/tbt_order_events.sv
../../rtl/tbt_order_tx.sv
tbt_order_tx_fv.sv
