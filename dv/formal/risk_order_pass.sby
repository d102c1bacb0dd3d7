[options]
mode prove

# One output for all assertions, so the run does not depend on the per-output time-outs
# of the anytime schedule
[engines]
abc orpos; pdr

[script]
read_slang tbt_pkg.sv tbt_ram_1rw.sv tbt_ram_1rw_tiles.sv tbt_ram_1r1w.sv tbt_ram_1r1w_tiles.sv tbt_reset_sync.sv tbt_fifo.sv tbt_risk_pkg.sv tbt_risk_pos.sv tbt_risk_bucket.sv tbt_risk_host.sv tbt_risk_sum.sv tbt_risk_check.sv tbt_risk_push.sv tbt_risk_evt.sv tbt_risk.sv tbt_order_pkg.sv tbt_order_queue.sv tbt_order_store.sv tbt_order_host.sv tbt_order_build.sv tbt_order_mac.sv tbt_order_events.sv tbt_order_tx.sv tbt_risk_order_fv.sv --top tbt_risk_order_fv -G PROOF=3
hierarchy -top tbt_risk_order_fv
proc
flatten
cutpoint w:u_order.u_store.ram_rdata
cutpoint w:u_order.u_host.ram_rdata
cutpoint w:u_risk.u_check.ahead_ok
cutpoint w:u_risk.u_check.ahead_reason
prep -top tbt_risk_order_fv

[files]
../../rtl/tbt_pkg.sv
../../rtl/tbt_ram_1rw.sv
../../rtl/tbt_ram_1rw_tiles.sv
../../rtl/tbt_ram_1r1w.sv
../../rtl/tbt_ram_1r1w_tiles.sv
../../rtl/tbt_reset_sync.sv
../../rtl/tbt_fifo.sv
../../rtl/tbt_risk_pkg.sv
../../rtl/tbt_risk_pos.sv
../../rtl/tbt_risk_bucket.sv
../../rtl/tbt_risk_host.sv
../../rtl/tbt_risk_sum.sv
../../rtl/tbt_risk_check.sv
../../rtl/tbt_risk_push.sv
../../rtl/tbt_risk_evt.sv
../../rtl/tbt_risk.sv
../../rtl/tbt_order_pkg.sv
../../rtl/tbt_order_queue.sv
../../rtl/tbt_order_store.sv
../../rtl/tbt_order_host.sv
../../rtl/tbt_order_build.sv
../../rtl/tbt_order_mac.sv
../../rtl/tbt_order_events.sv
../../rtl/tbt_order_tx.sv
tbt_risk_order_fv.sv
