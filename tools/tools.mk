# Commands of the team's synthesis and simulation tools, included by the Makefile

GATESYN ?= gatesyn
POPPY ?= poppy

# Simulation, compiled and run in one call per seed. The whole testbench runs
# in two states from a random start drawn from the seed, with assertions on.
DEFAULT_SIM := poppy
SIM_COMPILE_poppy :=
SIM_RUN_poppy := $(POPPY) sim --timescale 1ns/1ps -f {files} --top {top} --seed {seed} \
	--two-state=random:{seed} --two-state-module {top} {plusargs}

# Elaboration check: latches, loops, undriven and multiply driven nets
ELAB_CHECK := tools/elab_check.sh {top} {files} {dir} {opts}

# Full-size synthesis at the slow corner
SYNTH_RUN := $(GATESYN) tools/synth.tcl

# Team tools that CI runs
CI_TEAM_TOOLS := $(POPPY) $(GATESYN)

# Layout flow of make pnr: synthesis at the reduced sizes with the stages that
# guide eqcheck, then the stock OpenROAD-flow-scripts run on laypnr
LAYPNR ?= /usr/local/bin/laypnr
EQCHECK ?= eqcheck
LAYOUT_SYNTH_RUN := $(GATESYN) tools/synth_layout.tcl
LAYOUT_FLOW_RUN := $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(LAYPNR)

# Equivalence of the routed netlist with the RTL at the same sizes
EQUIV_RUN := tools/equiv_routed.sh

# Gate-level simulation: from unknown values, with the cell models and no timing
GATE_SIM_RUN := $(POPPY) sim --timescale 1ns/1ps -nospecify

# Lines of a synthesis log that the layout steps print as their summary
SYNTH_SUMMARY_LINES := '^Note: \[FLOW-040\]|^wns|^tns|Chip area'
