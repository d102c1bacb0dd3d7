# Lint, tests, elaboration and synthesis of Tabiteuea-T2T. The commands of the
# team's tools come from tools/tools.mk, and tools/README.rst says which runs each step.

SHELL := /bin/bash
PYTHON ?= python3
BUILD ?= build
JOBS ?= $(shell nproc)

include tools/tools.mk

# Simulator of make test, with commands SIM_COMPILE_<name> and SIM_RUN_<name>
SIM ?= $(DEFAULT_SIM)

RUNNER = $(PYTHON) dv/run_tests.py --build $(BUILD) -j $(JOBS)

# Open tools
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
VERILATOR_COVERAGE ?= verilator_coverage
SBY ?= sby
EQY ?= eqy

SIM_COMPILE_verilator := $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -Wno-fatal --build-jobs 2 \
	-f {files} --top-module {top} --Mdir {dir}/obj -o sim
SIM_RUN_verilator := {dir}/obj/sim +verilator+rand+reset+2 +verilator+seed+{seed} {plusargs}

LINT_VERILATOR := $(VERILATOR) --lint-only -Wall --top-module {top} lint/verilator.vlt -f {files} {opts}
LINT_SLANG := $(SLANG) --top {top} -Werror -f lint/slang.f -f {files} {opts}

# Every RTL file must be left unchanged by the formatter's default settings
FORMAT_CHECK := $(VERIBLE_FORMAT) {file}

# tbt_top is also linted at the sizes of the formal proofs
LINT_SMALL_PARAMS := -GNUM_INSTRUMENTS_P=4 -GNUM_PAIRS_P=2 -GNUM_SESSIONS_P=2 -GREPLAY_FRAMES_P=2

MACRO_MODELS := dv/macros/macros.f

ifeq ($(SIM_RUN_$(SIM)),)
$(error no simulator commands for SIM=$(SIM))
endif

# Test selection: TESTS is a regular expression on test names, TEST_LIST one tests.txt
TESTS ?=
TEST_LIST ?=

# Synthesis at the slow corner
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
ASAP7_MACRO_LIBS := $(wildcard $(ASAP7_LIB_DIR)/fakeram7_*.lib $(ASAP7_LIB_DIR)/fakeregfile_*.lib)
ASAP7_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_TOP ?= tbt_top
SYNTH_LIST ?= rtl/tbt_top.f
SYNTH_SDC ?= syn/tbt_top.sdc
# Threads of make synth, as many as the layout's synthesis takes
SYNTH_THREADS ?= $(PNR_SYNTH_THREADS)

.PHONY: all lint test elab model synth ci tools-check clean mutants header inhibit-bugs

all: ci

lint:
	@$(RUNNER) lint --check '$(LINT_VERILATOR)' --check '$(LINT_SLANG)' \
		--macros $(MACRO_MODELS) --small '$(LINT_SMALL_PARAMS)' --format '$(FORMAT_CHECK)'

test:
	@$(RUNNER) test --sim $(SIM) --compile '$(SIM_COMPILE_$(SIM))' \
		--run '$(SIM_RUN_$(SIM))' \
		$(if $(TESTS),--filter '$(TESTS)') $(if $(TEST_LIST),--list $(TEST_LIST))

elab:
	@$(RUNNER) elab --check '$(ELAB_CHECK)'

model:
	$(MAKE) -C model

synth:
	@mkdir -p $(BUILD)/synth
	@$(PYTHON) dv/run_tests.py flatten $(SYNTH_LIST) $(BUILD)/synth/files.f
	$(SYNTH_RUN) $(SYNTH_TOP) $(BUILD)/synth/files.f $(SYNTH_SDC) $(BUILD)/synth \
		'$(ASAP7_DONT_USE)' $(SYNTH_THREADS) $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) 2>&1 \
		| tee $(BUILD)/synth/synth.log; \
		exit $${PIPESTATUS[0]}

# Every tool that the checks run must be on PATH
tools-check:
	@missing=0; \
	for tool in $(PYTHON) $(VERILATOR) $(VERILATOR_COVERAGE) $(SLANG) $(VERIBLE_FORMAT) $(SBY) $(EQY) \
		yosys $(CI_TEAM_TOOLS); do \
		if command -v $$tool > /dev/null; then echo "found $$tool"; \
		else echo "FAIL tools: $$tool is not on PATH"; missing=1; fi; \
	done; \
	exit $$missing

# The CI steps, each counted by its own closing line. The Verilator pass of the
# test suite is the coverage build, so the suite runs once in each simulator.
CI_STEPS := lint header test:SIM=$(DEFAULT_SIM) coverage elab formal mutants

ci:
	@mkdir -p $(BUILD)/ci; \
	passed=0; failed=0; \
	for step in $(CI_STEPS); do \
		log=$(BUILD)/ci/$${step//[:=]/_}.log; \
		echo "=== make $${step//:/ }"; \
		$(MAKE) --no-print-directory $${step//:/ } 2>&1 | tee $$log; \
		status=$${PIPESTATUS[0]}; \
		line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$log | tail -n 1); \
		if [ -z "$$line" ]; then \
			echo "FAIL ci $${step//:/ } (exit $$status, no closing line)"; \
			failed=$$((failed + 1)); \
			continue; \
		fi; \
		step_passed=$${line%% passed*}; \
		step_failed=$${line#*, }; \
		step_failed=$${step_failed%% failed}; \
		passed=$$((passed + step_passed)); \
		failed=$$((failed + step_failed)); \
		if [ $$status -ne 0 ] && [ $$step_failed -eq 0 ]; then \
			echo "FAIL ci $${step//:/ } (exit $$status)"; \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	grep -h '^known issues:' $(BUILD)/ci/*.log | sed 's/^/ci /'; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/tests $(BUILD)/synth $(BUILD)/ci $(BUILD)/formal \
		$(BUILD)/mutants $(BUILD)/pnr $(BUILD)/coverage $(BUILD)/inhibit-bugs

# Deliberate test bugs from dv/mutants/mutants.tsv, each on a copy of the tree
MUTANT_JOBS ?= 4
MUTANT_UNITS ?=
MUTANT_IDS ?=
MUTANT_PROOF_JOBS ?= 4
mutants:
	@$(PYTHON) dv/mutants/run.py --sim $(SIM) -j $(MUTANT_JOBS) --build $(abspath $(BUILD))/mutants \
		--proof-jobs $(MUTANT_PROOF_JOBS) \
		$(foreach unit,$(MUTANT_UNITS),--unit $(unit)) $(foreach id,$(MUTANT_IDS),--id $(id))

# Deliberate test bugs that each remove one inhibit cause, run against the top-level case that
# must catch it. Outside CI, because every row runs a whole top-level case.
INHIBIT_BUG_IDS ?=
inhibit-bugs:
	@$(PYTHON) dv/mutants/run.py --table dv/mutants/inhibit.tsv --sim $(SIM) -j $(MUTANT_JOBS) \
		--build $(abspath $(BUILD))/inhibit-bugs $(foreach id,$(INHIBIT_BUG_IDS),--id $(id))

# The register header must match the register tables of the specification
header:
	@mkdir -p $(BUILD)/header
	@printf '#include "tbt_regs.h"\nint main(void) { return (int)TBT_CTRL_ID; }\n' > $(BUILD)/header/use.c
	@if $(PYTHON) sw/gen_regs.py --check && cc -Wall -Werror -Isw -fsyntax-only $(BUILD)/header/use.c; \
	then echo "1 passed, 0 failed"; \
	else echo "FAIL header: run python3 sw/gen_regs.py"; echo "0 passed, 1 failed"; exit 1; fi

# ---------------------------------------------------------------------------
# Layout at the reduced sizes of syn/config_reduced.mk: synthesis of tbt_top and
# its gate-level tests, then for each block of LAYOUT_UNITS its own synthesis, the
# stock OpenROAD flow, the report check and the equivalence of the routed netlist
# with the RTL. Work folders go under $(BUILD)/pnr, one per block.

PNR_CONFIG := syn/config_reduced.mk
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_CORES ?= 4
PNR_SYNTH_THREADS ?= 2
PNR_EQUIV_WALL_S ?= 3600
# The clock period of the requirements, in ps
PNR_PERIOD_PS := 2560
PNR_CORNERS := WC BC

# A variable of the flow settings, with any further variables given to them
pnr_setting = $(shell MAKEFLAGS= $(MAKE) -s --no-print-directory -f $(PNR_CONFIG) $(2) \
	--eval 'print-setting: ; @echo $$($(1))' print-setting)

# Each read once when first used
PNR_PARAMS = $(eval PNR_PARAMS := $(call pnr_setting,VERILOG_TOP_PARAMS))$(PNR_PARAMS)
PNR_UNITS = $(eval PNR_UNITS := $(call pnr_setting,LAYOUT_UNITS))$(PNR_UNITS)

# One block of LAYOUT_UNITS, as UNIT=name
UNIT ?= tbt_ctrl
PNR_UNIT_DIR = $(PNR_DIR)/$(UNIT)
PNR_UNIT_PARAMS = $(eval PNR_UNIT_PARAMS := $(call pnr_setting,UNIT_PARAMS_$(UNIT)))$(PNR_UNIT_PARAMS)
PNR_UNIT_SDC = $(eval PNR_UNIT_SDC := $(call pnr_setting,SDC_FILE,DESIGN_NAME=$(UNIT)))$(PNR_UNIT_SDC)
PNR_RESULTS = $(PNR_UNIT_DIR)/flow/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_UNIT_DIR)/flow/reports/asap7/$(UNIT)/base
PNR_LOGS = $(PNR_UNIT_DIR)/flow/logs/asap7/$(UNIT)/base

# Cell models for gate-level simulation, without timing
ASAP7_CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS := $(wildcard $(ASAP7_CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) \
	$(ASAP7_CELL_MODEL_DIR)/empty.v
GATE_NETLIST_FILES = $(PNR_DIR)/synth/tbt_top.v $(ASAP7_CELL_MODELS) -f $(MACRO_MODELS)

# Step times and counts, of make pnr or of one block's run
PNR_RECORD_DIR ?= $(PNR_DIR)

# Each step ends with a "N passed, N failed" line or counts as one failure
define pnr_step
	@echo "=== $(1)"; \
	start=$$(date +%s); \
	mkdir -p $$(dirname $(PNR_DIR)/$(1).log); \
	( $(2) ) 2>&1 | tee $(PNR_DIR)/$(1).log; \
	status=$${PIPESTATUS[0]}; \
	echo "$(1) took $$(( $$(date +%s) - start )) s, exit $$status" | tee -a $(PNR_RECORD_DIR)/steps.txt; \
	line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(PNR_DIR)/$(1).log | tail -n 1); \
	if [ -z "$$line" ] || { [ $$status -ne 0 ] && [ "$${line#*, }" = "0 failed" ]; }; then \
		line="0 passed, 1 failed"; \
	fi; \
	echo "$(1): $$line" >> $(PNR_RECORD_DIR)/counts.txt
endef

# Sum of the step counts
define pnr_summary
	@cat $(PNR_RECORD_DIR)/steps.txt $(PNR_RECORD_DIR)/counts.txt; \
	passed=0; failed=0; \
	while read -r step count rest; do \
		step_passed=$${count}; step_failed=$${rest#passed, }; step_failed=$${step_failed%% failed}; \
		passed=$$((passed + step_passed)); failed=$$((failed + step_failed)); \
	done < $(PNR_RECORD_DIR)/counts.txt; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
endef

.PHONY: pnr pnr-unit pnr-unit-steps pnr-synth pnr-gate-one-pair pnr-gate-reset \
	pnr-unit-synth pnr-flow pnr-check pnr-equiv

pnr:
	@rm -rf $(PNR_DIR); mkdir -p $(PNR_DIR); echo "sizes: $(PNR_PARAMS)"; echo "blocks: $(PNR_UNITS)"
	$(call pnr_step,synth,$(MAKE) --no-print-directory pnr-synth)
	$(call pnr_step,gate_one_pair,$(MAKE) --no-print-directory pnr-gate-one-pair)
	$(call pnr_step,gate_reset,$(MAKE) --no-print-directory pnr-gate-reset)
	@for unit in $(PNR_UNITS); do $(MAKE) --no-print-directory pnr-unit-steps UNIT=$$unit; done
	$(pnr_summary)

# One block alone, as UNIT=name, with its own step record
pnr-unit: PNR_RECORD_DIR = $(PNR_DIR)/record-$(UNIT)
pnr-unit:
	@rm -rf $(PNR_RECORD_DIR); mkdir -p $(PNR_RECORD_DIR)
	@$(MAKE) --no-print-directory pnr-unit-steps UNIT=$(UNIT) PNR_RECORD_DIR=$(PNR_RECORD_DIR)
	$(pnr_summary)

pnr-unit-steps:
	@rm -rf $(PNR_UNIT_DIR); mkdir -p $(PNR_UNIT_DIR); echo "$(UNIT): $(PNR_UNIT_PARAMS)"
	$(call pnr_step,$(UNIT)/synth,$(MAKE) --no-print-directory pnr-unit-synth UNIT=$(UNIT))
	$(call pnr_step,$(UNIT)/flow,$(MAKE) --no-print-directory pnr-flow UNIT=$(UNIT))
	$(call pnr_step,$(UNIT)/check,$(MAKE) --no-print-directory pnr-check UNIT=$(UNIT))
	$(call pnr_step,$(UNIT)/equiv,$(MAKE) --no-print-directory pnr-equiv UNIT=$(UNIT))

# Synthesis of tbt_top for the gate-level tests, at the slow corner, timing data pins only
pnr-synth:
	@mkdir -p $(PNR_DIR)/synth
	@$(PYTHON) dv/run_tests.py flatten rtl/tbt_top.f $(PNR_DIR)/synth/files.f
	@if $(LAYOUT_SYNTH_RUN) tbt_top $(PNR_DIR)/synth/files.f 'syn/tbt_top.sdc syn/time_data_pins.tcl' \
		$(PNR_DIR)/synth '$(ASAP7_DONT_USE)' '$(PNR_PARAMS)' $(PNR_SYNTH_THREADS) \
		$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) > $(PNR_DIR)/synth/synth.log 2>&1 \
		&& [ -s $(PNR_DIR)/synth/tbt_top.v ]; \
	then grep -E $(SYNTH_SUMMARY_LINES) $(PNR_DIR)/synth/synth.log; \
		echo "1 passed, 0 failed"; \
	else tail -n 20 $(PNR_DIR)/synth/synth.log; echo "FAIL synthesis"; echo "0 passed, 1 failed"; exit 1; fi

# The one-pair case on the synthesized netlist
pnr-gate-one-pair:
	@mkdir -p $(PNR_DIR)/gate
	@if $(GATE_SIM_RUN) $(GATE_NETLIST_FILES) -f dv/gate/tbt_tb_top_gate.f --top tbt_tb_top --seed 1 \
		+case=dv/tests/cases/one_pair +post=dv/top/check_run.py +run_dir=$(PNR_DIR)/gate/one_pair \
		> $(PNR_DIR)/gate/one_pair.log 2>&1 && grep -q '^TEST PASSED' $(PNR_DIR)/gate/one_pair.log; \
	then echo "PASS gate-level top_one_pair"; echo "1 passed, 0 failed"; \
	else tail -n 30 $(PNR_DIR)/gate/one_pair.log; echo "FAIL gate-level top_one_pair"; \
		echo "0 passed, 1 failed"; exit 1; fi

# From unknown values through reset, every control output must be known
pnr-gate-reset:
	@mkdir -p $(PNR_DIR)/gate
	@if $(GATE_SIM_RUN) $(GATE_NETLIST_FILES) dv/gate/tbt_gate_reset_tb.sv --top tbt_gate_reset_tb \
		--seed 1 > $(PNR_DIR)/gate/reset.log 2>&1 && grep -q '^TEST PASSED' $(PNR_DIR)/gate/reset.log; \
	then grep '^TEST PASSED' $(PNR_DIR)/gate/reset.log; echo "1 passed, 0 failed"; \
	else tail -n 30 $(PNR_DIR)/gate/reset.log; echo "FAIL gate-level reset"; \
		echo "0 passed, 1 failed"; exit 1; fi

# Synthesis of one block with the stages that guide the equivalence check
pnr-unit-synth:
	@mkdir -p $(PNR_UNIT_DIR)/synth
	@$(PYTHON) dv/run_tests.py flatten rtl/tbt_top.f $(PNR_UNIT_DIR)/synth/files.f
	@if $(LAYOUT_SYNTH_RUN) $(UNIT) $(PNR_UNIT_DIR)/synth/files.f '$(PNR_UNIT_SDC) syn/time_data_pins.tcl' \
		$(PNR_UNIT_DIR)/synth '$(ASAP7_DONT_USE)' '$(PNR_UNIT_PARAMS)' $(PNR_SYNTH_THREADS) \
		$(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) > $(PNR_UNIT_DIR)/synth/synth.log 2>&1 \
		&& [ -s $(PNR_UNIT_DIR)/synth/$(UNIT).v ]; \
	then grep -E $(SYNTH_SUMMARY_LINES) $(PNR_UNIT_DIR)/synth/synth.log; \
		echo "1 passed, 0 failed"; \
	else tail -n 20 $(PNR_UNIT_DIR)/synth/synth.log; echo "FAIL synthesis of $(UNIT)"; \
		echo "0 passed, 1 failed"; exit 1; fi

# The stock flow from the block's netlist to the final report
pnr-flow:
	@rm -rf $(PNR_UNIT_DIR)/flow; mkdir -p $(PNR_UNIT_DIR)/flow
	@if $(LAYOUT_FLOW_RUN) DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(UNIT) \
		WORK_HOME=$(PNR_UNIT_DIR)/flow SYNTH_NETLIST_FILES=$(PNR_UNIT_DIR)/synth/$(UNIT).v \
		NUM_CORES=$(PNR_CORES) > $(PNR_UNIT_DIR)/flow/flow.log 2>&1; \
	then echo "1 passed, 0 failed"; \
	else tail -n 30 $(PNR_UNIT_DIR)/flow/flow.log; echo "FAIL layout flow of $(UNIT)"; \
		echo "0 passed, 1 failed"; exit 1; fi

pnr-check:
	@$(PYTHON) syn/check_reports.py --reports $(PNR_REPORTS) --results $(PNR_RESULTS) \
		--logs $(PNR_LOGS) --corners $(PNR_CORNERS) --period $(PNR_PERIOD_PS)

pnr-equiv:
	@$(EQUIV_RUN) $(UNIT) $(PNR_UNIT_DIR)/synth/files.f $(PNR_RESULTS)/6_final.v $(PNR_UNIT_DIR)/synth/stages \
		$(PNR_UNIT_DIR)/equiv '$(PNR_UNIT_PARAMS)' $(PNR_EQUIV_WALL_S) $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS)

# Formal proofs at the proof sizes, one sby run each (dv/formal/*.sby)
FORMAL_JOBS ?= $(JOBS)
FORMAL_TIMEOUT ?= 900
FORMAL ?=

.PHONY: formal

formal:
	@$(PYTHON) dv/formal/run.py --build $(BUILD) -j $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT) \
		$(if $(FORMAL),--filter '$(FORMAL)')

# Coverage: the whole test suite in Verilator with line, branch and cover point counting.
# Every test runs as in make test SIM=verilator, then the data of all runs is merged and checked.
# The top testbench's C++ is split into one group per build job, compiled in parallel.
COVERAGE_BUILD_JOBS ?= $(JOBS)
COVERAGE_MIN ?= 90
COVERAGE_COMPILE_TIMEOUT ?= 3600
COVERAGE_SPLIT := --output-split 20000 --output-split-cfuncs 2000

SIM_COMPILE_coverage := $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -Wno-fatal --coverage-line --coverage-user \
	$(COVERAGE_SPLIT) --build-jobs $(COVERAGE_BUILD_JOBS) lint/coverage.vlt \
	-f {files} --top-module {top} --Mdir {dir}/obj -o sim
SIM_RUN_coverage := $(SIM_RUN_verilator) +verilator+coverage+file+{run_dir}/coverage.dat

.PHONY: coverage
coverage:
	@rm -f $(BUILD)/tests/coverage/results.txt; \
	if [ -d $(BUILD)/tests/coverage ]; then find $(BUILD)/tests/coverage -name coverage.dat -delete; fi; \
	$(RUNNER) test --sim coverage --compile '$(SIM_COMPILE_coverage)' \
		--run '$(SIM_RUN_coverage)' --compile-timeout $(COVERAGE_COMPILE_TIMEOUT) \
		$(if $(TESTS),--filter '$(TESTS)') $(if $(TEST_LIST),--list $(TEST_LIST)); \
	tests=$$?; \
	$(PYTHON) dv/coverage/report.py --build $(BUILD) --min $(COVERAGE_MIN); \
	report=$$?; \
	[ $$tests -eq 0 ] && [ $$report -eq 0 ]
