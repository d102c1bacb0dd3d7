# Layout flow settings of tbt_top on ASAP7, given to the flow as DESIGN_CONFIG

export DESIGN_NAME = tbt_top
export PLATFORM = asap7
TBT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export VERILOG_FILES := $(addprefix $(TBT_ROOT)/,$(shell python3 $(TBT_ROOT)/dv/run_tests.py flatten \
	$(TBT_ROOT)/rtl/tbt_top.f /dev/stdout | grep -v "^[-+]"))
export VERILOG_DEFINES = -D TBT_SYNTH_MACROS
export SDC_FILE = $(TBT_ROOT)/syn/tbt_top.sdc

# RAM macros behind tbt_ram_1rw and tbt_ram_1r1w
export ADDITIONAL_LEFS = $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) \
	$(wildcard $(PLATFORM_DIR)/lef/fakeregfile_*.lef)
export ADDITIONAL_LIBS = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib) \
	$(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
