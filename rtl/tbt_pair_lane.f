// top: tbt_pair_lane
// top: tbt_pair_lane -GNUM_ROWS=1 -GLANE=3
-f rtl/tbt_common.f
rtl/tbt_pair_lane_pkg.sv
rtl/tbt_pair_lane_mult.sv
rtl/tbt_pair_lane_math.sv
rtl/tbt_pair_lane_check.sv
rtl/tbt_pair_lane_merge.sv
rtl/tbt_pair_lane_mirror.sv
rtl/tbt_pair_lane_limits.sv
rtl/tbt_pair_lane_decide.sv
rtl/tbt_pair_lane_fsm.sv
rtl/tbt_pair_lane_host.sv
rtl/tbt_pair_lane_remap.sv
rtl/tbt_pair_lane_evt.sv
rtl/tbt_pair_lane.sv
