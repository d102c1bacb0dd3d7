[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang tbt_pkg.sv tbt_order_pkg.sv tbt_order_queue.sv tbt_order_queue_fv.sv --top tbt_order_queue_fv
hierarchy -top tbt_order_queue_fv
proc
flatten
prep -top tbt_order_queue_fv

[files]
../../../rtl/tbt_pkg.sv
../../../rtl/tbt_order_pkg.sv
../../../rtl/tbt_order_queue.sv
../tbt_order_queue_fv.sv
