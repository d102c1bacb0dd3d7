[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang tbt_pkg.sv tbt_order_pkg.sv tbt_order_build.sv tbt_order_mac.sv tbt_order_crc_fv.sv --top tbt_order_crc_fv
hierarchy -top tbt_order_crc_fv
proc
flatten
cutpoint w:u_build.word
cutpoint w:u_mac.crc_q
prep -top tbt_order_crc_fv

[files]
../../../rtl/tbt_pkg.sv
../../../rtl/tbt_order_pkg.sv
../../../rtl/tbt_order_build.sv
../../../rtl/tbt_order_mac.sv
../tbt_order_crc_fv.sv
