[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang tbt_pkg.sv tbt_ram_1r1w.sv tbt_ram_1r1w_tiles.sv tbt_pair_lane_pkg.sv tbt_pair_lane_merge.sv tbt_pair_lane_mirror.sv tbt_pair_lane_decide.sv tbt_pair_lane_fsm.sv tbt_pair_lane_rollback_fv.sv --top tbt_pair_lane_rollback_fv
hierarchy -top tbt_pair_lane_rollback_fv
proc
flatten
prep -top tbt_pair_lane_rollback_fv

[files]
../../rtl/tbt_pkg.sv
../../rtl/tbt_ram_1r1w.sv
../../rtl/tbt_ram_1r1w_tiles.sv
../../rtl/tbt_pair_lane_pkg.sv
../../rtl/tbt_pair_lane_merge.sv
../../rtl/tbt_pair_lane_mirror.sv
../../rtl/tbt_pair_lane_decide.sv
../../rtl/tbt_pair_lane_fsm.sv
tbt_pair_lane_rollback_fv.sv
