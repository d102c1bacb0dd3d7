[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang tbt_pkg.sv tbt_ram_1rw.sv tbt_ram_1rw_tiles.sv tbt_ram_1r1w.sv tbt_ram_1r1w_tiles.sv tbt_risk_pkg.sv tbt_risk_pos.sv tbt_risk_bucket.sv tbt_risk_host.sv tbt_risk_host_fv.sv --top tbt_risk_host_fv
hierarchy -top tbt_risk_host_fv
proc
flatten
prep -top tbt_risk_host_fv

[files]
../../rtl/tbt_pkg.sv
../../rtl/tbt_ram_1rw.sv
../../rtl/tbt_ram_1rw_tiles.sv
../../rtl/tbt_ram_1r1w.sv
../../rtl/tbt_ram_1r1w_tiles.sv
../../rtl/tbt_risk_pkg.sv
../../rtl/tbt_risk_pos.sv
../../rtl/tbt_risk_bucket.sv
../../rtl/tbt_risk_host.sv
tbt_risk_host_fv.sv
