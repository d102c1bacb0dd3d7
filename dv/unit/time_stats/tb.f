rtl/tbt_pkg.sv
rtl/tbt_time_stats_err.sv
rtl/tbt_time_stats.sv
dv/checkers/tbt_time_stats_err_chk.sv
dv/unit/time_stats/tb_time_stats.sv
