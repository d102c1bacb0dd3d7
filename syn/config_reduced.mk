# Layout flow settings at the reduced sizes of make pnr

# Reduced sizes, in powers of two, large enough for the top-level one-pair case
REDUCED_INSTRUMENTS = 16
REDUCED_PAIRS = 4
REDUCED_LANES = 4
REDUCED_SESSIONS = 4
REDUCED_CHANNELS = 4
REDUCED_REPLAY_BYTES = 16384
REDUCED_REPLAY_FRAMES = 4
REDUCED_TEMPLATES = 4

export VERILOG_TOP_PARAMS = NUM_INSTRUMENTS_P $(REDUCED_INSTRUMENTS) NUM_PAIRS_P $(REDUCED_PAIRS) \
	NUM_LANES_P $(REDUCED_LANES) NUM_SESSIONS_P $(REDUCED_SESSIONS) NUM_CHANNELS_P $(REDUCED_CHANNELS) \
	REPLAY_BYTES_P $(REDUCED_REPLAY_BYTES) REPLAY_FRAMES_P $(REDUCED_REPLAY_FRAMES) \
	NUM_TEMPLATES_P $(REDUCED_TEMPLATES)

# Blocks laid out, one flow run each. Even at these sizes tbt_top synthesizes to far
# more cells than one run of the flow takes in the memory of a shared machine, so
# every unit is laid out alone, with the parameters of its place in tbt_top. The
# lanes and receive MACs differ only in their index, so lane 0 and line A stand for
# all of them. tbt_top itself can be listed here, with its parameters as above.
LAYOUT_UNITS = tbt_ctrl tbt_time_stats tbt_rx_mac tbt_line_arb tbt_msg_extract tbt_book \
	tbt_pair_lane tbt_risk tbt_order_tx

UNIT_PARAMS_tbt_top = $(VERILOG_TOP_PARAMS)
UNIT_PARAMS_tbt_ctrl = NUM_LANES_P $(REDUCED_LANES) NUM_INSTRUMENTS_P $(REDUCED_INSTRUMENTS) \
	NUM_PAIRS_P $(REDUCED_PAIRS) NUM_SESSIONS_P $(REDUCED_SESSIONS) NUM_CHANNELS_P $(REDUCED_CHANNELS) \
	NUM_TEMPLATES_P $(REDUCED_TEMPLATES)
UNIT_PARAMS_tbt_time_stats =
UNIT_PARAMS_tbt_rx_mac = LINE 0
UNIT_PARAMS_tbt_line_arb = NUM_CHANNELS $(REDUCED_CHANNELS) REPLAY_BYTES $(REDUCED_REPLAY_BYTES) \
	REPLAY_FRAMES $(REDUCED_REPLAY_FRAMES)
UNIT_PARAMS_tbt_msg_extract = NUM_TEMPLATES $(REDUCED_TEMPLATES) NUM_INSTRUMENTS $(REDUCED_INSTRUMENTS)
UNIT_PARAMS_tbt_book = NUM_INSTRUMENTS $(REDUCED_INSTRUMENTS) NUM_LANES $(REDUCED_LANES)
UNIT_PARAMS_tbt_pair_lane = LANE 0 NUM_ROWS $(shell echo $$(( ($(REDUCED_PAIRS) + $(REDUCED_LANES) - 1) / $(REDUCED_LANES) )))
UNIT_PARAMS_tbt_risk = NUM_INSTRUMENTS $(REDUCED_INSTRUMENTS) NUM_PAIRS $(REDUCED_PAIRS) \
	NUM_LANES $(REDUCED_LANES)
UNIT_PARAMS_tbt_order_tx = NUM_INSTRUMENTS_P $(REDUCED_INSTRUMENTS) NUM_SESSIONS_P $(REDUCED_SESSIONS) \
	NUM_LANES_P $(REDUCED_LANES)

include $(dir $(lastword $(MAKEFILE_LIST)))config.mk

# Inside tbt_top a unit's rst_n is the synchronized reset, so the unit runs time its release
ifneq ($(DESIGN_NAME),tbt_top)
export SDC_FILE = $(TBT_ROOT)/syn/tbt_unit.sdc
endif

# A unit laid out alone has thousands of pins on a small die, so pins take every
# track on two layers each way
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Resets stay unbuffered until placement, so the floorplan's timing repair sees data pins only
export PRE_FLOORPLAN_TCL = $(TBT_ROOT)/syn/time_data_pins.tcl
export POST_FLOORPLAN_TCL = $(TBT_ROOT)/syn/time_all_pins.tcl

# Slack, cells and unrouted nets for the report check
export POST_FINAL_REPORT_TCL = $(TBT_ROOT)/syn/signoff_figures.tcl
