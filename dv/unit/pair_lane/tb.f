-f rtl/tbt_pair_lane.f
dv/checkers/tbt_pair_lane_chk.sv
dv/checkers/tbt_pair_lane_cover.sv
dv/unit/pair_lane/tb_pair_lane.sv
