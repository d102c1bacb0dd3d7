+define+TB_PAIR_LANE_FULL_ROWS
-f dv/unit/pair_lane/tb.f
