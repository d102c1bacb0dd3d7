[options]
mode prove

[engines]
abc orpos; pdr

[script]
read_slang tbt_pkg.sv tbt_ram_1rw.sv tbt_ram_1rw_tiles.sv tbt_ram_1r1w.sv tbt_ram_1r1w_tiles.sv tbt_pair_lane_pkg.sv tbt_pair_lane_mult.sv tbt_pair_lane_math.sv tbt_pair_lane_check.sv tbt_pair_lane_merge.sv tbt_pair_lane_mirror.sv tbt_pair_lane_limits.sv tbt_pair_lane_decide.sv tbt_pair_lane_fsm.sv tbt_pair_lane_host.sv tbt_pair_lane_remap.sv tbt_pair_lane_evt.sv tbt_pair_lane.sv tbt_pair_lane_fv.sv --top tbt_pair_lane_fv -G NUM_ROWS_P=2
hierarchy -top tbt_pair_lane_fv
proc
flatten
cutpoint w:u_lane.param_read_s1
cutpoint w:u_lane.mirror_read_s1
cutpoint w:u_lane.u_limits.limit_read_s1
cutpoint w:u_lane.compare_s12
cutpoint w:u_lane.z_report_s12
cutpoint w:u_lane.z_saturated_s12
cutpoint w:u_lane.order_s12
cutpoint w:u_lane.headroom_s12
cutpoint w:u_lane.u_fsm.ahead_s11
cutpoint w:u_lane.u_fsm.scan_expired
prep -top tbt_pair_lane_fv

[files]
../../rtl/tbt_pkg.sv
../../rtl/tbt_ram_1rw.sv
../../rtl/tbt_ram_1rw_tiles.sv
../../rtl/tbt_ram_1r1w.sv
../../rtl/tbt_ram_1r1w_tiles.sv
../../rtl/tbt_pair_lane_pkg.sv
../../rtl/tbt_pair_lane_mult.sv
../../rtl/tbt_pair_lane_math.sv
../../rtl/tbt_pair_lane_check.sv
../../rtl/tbt_pair_lane_merge.sv
../../rtl/tbt_pair_lane_mirror.sv
../../rtl/tbt_pair_lane_limits.sv
../../rtl/tbt_pair_lane_decide.sv
../../rtl/tbt_pair_lane_fsm.sv
../../rtl/tbt_pair_lane_host.sv
../../rtl/tbt_pair_lane_remap.sv
../../rtl/tbt_pair_lane_evt.sv
../../rtl/tbt_pair_lane.sv
tbt_pair_lane_fv.sv
