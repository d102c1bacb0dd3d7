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
