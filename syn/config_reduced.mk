# Layout flow settings of tbt_top at the reduced sizes of make pnr

# Every unit is present with its full widths and four lanes. The tables are cut to
# what the top-level one-pair case needs, in powers of two.
export VERILOG_TOP_PARAMS = NUM_INSTRUMENTS_P 16 NUM_PAIRS_P 4 NUM_LANES_P 4 NUM_SESSIONS_P 4 \
	NUM_CHANNELS_P 4 REPLAY_BYTES_P 16384 REPLAY_FRAMES_P 4 NUM_TEMPLATES_P 4

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Timing-driven global placement of the whole block ran out of memory on a shared
# machine, so placement goes by wire length and routability and timing is repaired
# after it, after the clock tree and after global routing
export GPL_TIMING_DRIVEN = 0

# Timing repair after the clock tree and global routing works on the worst 5% of the
# failing endpoints, to keep the run time of the whole block within the hour while
# paths of the lane math still miss the period at synthesis
export TNS_END_PERCENT = 5

# Resets stay unbuffered until placement, so the floorplan's timing repair sees data pins only
export PRE_FLOORPLAN_TCL = $(TBT_ROOT)/syn/time_data_pins.tcl
export POST_FLOORPLAN_TCL = $(TBT_ROOT)/syn/time_all_pins.tcl

# Slack, cells and unrouted nets for the report check
export POST_FINAL_REPORT_TCL = $(TBT_ROOT)/syn/signoff_figures.tcl
