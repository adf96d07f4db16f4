# Kuskokwim build

RTL_F ?= rtl/kus.f
TOP ?= kus_top
BUILD ?= build

SHELL := /bin/bash

# Synthesis and layout settings
SYN_DIR := syn
FLOW_HOME ?= /opt/orfs/flow
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_BUILD ?= $(BUILD)/synth
SYN_JOBS ?= 2
SYN_THREADS ?= 4
PNR_JOBS ?= 4
SYN_STAGES ?= 0
PNR_CORES ?= 2
include $(SYN_DIR)/config.mk
include $(SYN_DIR)/reduced.mk
PNR_BUILD ?= $(BUILD)/pnr
EQ_BUILD ?= $(PNR_BUILD)
EQ_UNITS ?= $(PNR_UNITS)
EQ_BUDGET ?= 3600
EQ_THREADS ?= 2
EQ_MUTANT_UNITS ?= kus_dlcm

# Units with the parameters that PNR_UNITS gives them
unit_entries = $(foreach unit,$(1),$(or $(filter $(unit):%,$(PNR_UNITS)),$(unit)))

include tools/tools.mk

# Shipped builds, as top-level parameters
BUILD_DEFAULT := KUS_EN_ACS=1,KUS_EN_ASPM_L1=1,KUS_EN_CUT_THROUGH=1
BUILD_MINIMUM := KUS_EN_ACS=0,KUS_EN_ASPM_L1=0,KUS_EN_CUT_THROUGH=0

# Every check runs on the top of each shipped build
CHECK_FILES := -f $(RTL_F)
CHECK_TOPS := $(TOP):$(BUILD_DEFAULT) $(TOP):$(BUILD_MINIMUM)

VERILATOR_LINT := verilator --lint-only -Wall rtl/lint_waivers.vlt

# Slang runs with its extra warnings, all fatal, and waives none. A waiver goes on this command as
# a -Wno- option, with its reason in the comment above.
SLANG_LINT := slang -q -Wextra -Werror

# z3 is the solver that Verilator starts for randomize() with constraints
OPEN_TOOLS := verilator verilator_coverage slang yosys sby eqy z3

# Run a check over every top in CHECK_TOPS, all tops at once: $(1) is the step, $(2) the command
# with $$top and $$params, which holds the -G options. Each check prints its result once all end.
define each_top
	@mkdir -p $(BUILD)/$(1); \
	failures=0; pids=(); logs=(); names=(); \
	for entry in $(CHECK_TOPS); do \
	  top=$${entry%%:*}; settings=$${entry#*:}; params=''; \
	  for setting in $${settings//,/ }; do params="$$params -G$$setting"; done; \
	  log=$(BUILD)/$(1)/$$top$${settings:+-}$${settings//[=,]/_}.log; \
	  ( start=$$SECONDS; $(2) >$$log 2>&1; status=$$?; \
	    echo "$(1): $$((SECONDS - start)) s" >>$$log; exit $$status ) & \
	  pids+=($$!); logs+=($$log); names+=("$$top $${settings:-(default parameters)}"); \
	done; \
	for index in $${!pids[@]}; do \
	  log=$${logs[$$index]}; \
	  if wait $${pids[$$index]}; then \
	    echo "$(1): pass  $${names[$$index]} in $$(tail -n 1 $$log | cut -d' ' -f2) s"; \
	  else \
	    echo "$(1): FAIL  $${names[$$index]}, see $$log"; \
	    sed -n '1,40p' $$log; \
	    failures=$$((failures + 1)); \
	  fi; \
	done; \
	if [ $$failures -ne 0 ]; then echo "$(1): $$failures check(s) failed"; exit 1; fi
endef

.PHONY: all lint lint-verilator lint-slang test regress elab model coverage formal mutants synth \
	synth-top pnr-synth pnr eq eq-unit eq-mutants check-tools clean

all: lint test elab

# Both linters run at once under make -j
lint: lint-verilator lint-slang

lint-verilator:
	$(call each_top,lint-verilator,$(VERILATOR_LINT) $(CHECK_FILES) --top-module $$top $$params)

lint-slang:
	$(call each_top,lint-slang,$(SLANG_LINT) $(CHECK_FILES) --top $$top $$params)

# CI runs every test at its first seed, and the regression every seed of every test
test:
	bash dv/run_tests.sh --seeds first $(TEST_ARGS)

regress:
	bash dv/run_tests.sh --seeds all $(TEST_ARGS)

elab:
	$(call each_top,elab,$(call elab_command,$(CHECK_FILES),$$top,$$params))

model:
	bash dv/model/run_models.sh

# Every row of the mutant table runs unless MUTANT_UNITS names some units. MUTANT_ARGS passes other
# options, as CI does with --baselines build/test and a jobs file.
MUTANT_UNITS ?=
MUTANT_JOBS ?= 4
MUTANT_ARGS ?=

mutants:
	bash dv/mutants/run_mutants.sh -j $(MUTANT_JOBS) $(MUTANT_ARGS) $(MUTANT_UNITS)

# Synthesize the default build at the top and each unit on its own, then check the macros and
# summarize the reports
synth:
	@mkdir -p $(SYN_BUILD)
	$(call synth_command,$(SYN_BUILD),$(TOP):$(BUILD_DEFAULT) $(SYN_UNITS)); status=$$?; \
	python3 $(SYN_DIR)/check_macros.py --platform $(PLATFORM_DIR) --models rtl/lib/macros \
	  --lefs $(ADDITIONAL_LEFS) --netlists $(SYN_BUILD)/*/netlist.v || status=1; \
	python3 $(SYN_DIR)/report.py $(SYN_BUILD)/*/synth.log --times $(SYN_BUILD)/*/status \
	  | tee $(SYN_BUILD)/report.txt; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; exit $$status

# Synthesize the default build as one flat design, with the real paths between the units, and
# summarize its report
SYN_TOP_BUILD ?= $(BUILD)/synth-top

synth-top:
	@mkdir -p $(SYN_TOP_BUILD)
	$(call synth_command,$(SYN_TOP_BUILD),$(TOP):$(BUILD_DEFAULT)); status=$$?; \
	python3 $(SYN_DIR)/report.py $(SYN_TOP_BUILD)/*/synth.log --times $(SYN_TOP_BUILD)/*/status \
	  | tee $(SYN_TOP_BUILD)/report.txt; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; exit $$status

# Synthesize the reduced build for layout and check that every unit fits, then lay out the units of
# PNR_LAYOUT_UNITS through detailed route and check each layout, PNR_JOBS units at once
# The synthesis of the reduced build also writes its inner stages, which guide the equivalence
# check of each layout.
pnr-synth: SYN_STAGES = 1
pnr-synth:
	@mkdir -p $(PNR_BUILD)
	$(call synth_command,$(PNR_BUILD),$(PNR_UNITS)); status=$$?; \
	python3 $(SYN_DIR)/report.py $(PNR_BUILD)/*/synth.log --times $(PNR_BUILD)/*/status \
	  --max-cells $(PNR_MAX_CELLS) | tee $(PNR_BUILD)/report.txt; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; exit $$status

pnr:
	@$(MAKE) --no-print-directory pnr-synth; status=$$?; \
	$(call pnr_command,$(PNR_BUILD)/layout,$(PNR_BUILD),$(PNR_LAYOUT_UNITS),$(PNR_UNIT_NAMES)) \
	  || status=1; \
	$(call eq_command,$(PNR_BUILD),$(call unit_entries,$(PNR_LAYOUT_UNITS)),$(PNR_UNITS),--layout-only) \
	  || status=1; \
	exit $$status

# Prove the synthesized netlist of each unit of EQ_UNITS in the layout build EQ_BUILD equal to its
# RTL, and the netlist of its layout where it has one. PNR_UNITS must be the list that the build
# was synthesized with, because its other units are the black boxes.
eq:
	$(call eq_command,$(EQ_BUILD),$(call unit_entries,$(EQ_UNITS)),$(PNR_UNITS))

# Prove one netlist: EQ_OUT (result folder), EQ_UNIT, EQ_NETLIST, and optionally EQ_HINTS (stages
# folder of the unit's synthesis) and EQ_WRAPPER (parent wrapper around a netlist whose children
# were cut out)
eq-unit:
	$(call eq_unit_command,$(EQ_OUT),$(call unit_entries,$(EQ_UNIT)),$(EQ_NETLIST),$(PNR_UNITS),$(EQ_HINTS),$(EQ_WRAPPER))

# Plant one changed gate at a time into copies of the synthesized netlist of each unit of
# EQ_MUTANT_UNITS in EQ_BUILD, and into the netlist of its layout that 'make eq' wrote, and check
# that the equivalence check fails on every copy
eq-mutants:
	@status=0; \
	for entry in $(call unit_entries,$(EQ_MUTANT_UNITS)); do \
	  unit=$${entry%%:*}; \
	  for netlist in $(EQ_BUILD)/$$unit/netlist.v $(EQ_BUILD)/eq/$$unit/layout/routed.v; do \
	    [ -f $$netlist ] || continue; \
	    kind=$$(basename $$netlist .v); \
	    $(call eq_mutant_command,$(EQ_BUILD)/eq-mutants/$$kind,$$entry,$$netlist,$(PNR_UNITS),$(EQ_BUILD)/$$unit/stages) \
	      || status=1; \
	  done; \
	done; \
	exit $$status

# Every proof in dv/formal/proofs.txt; an undecided proof fails like a failed one
formal:
	bash dv/formal/run_formal.sh

# Line, branch and covergroup coverage of the top-level and unit tests in Verilator, per unit
# against the 90% target and per covergroup bin. COVERAGE_ARGS=--from build/test summarizes the
# coverage files of an earlier 'make test TEST_ARGS=--coverage' instead of running the tests.
coverage:
	bash dv/coverage/run_coverage.sh $(COVERAGE_ARGS)

check-tools:
	@missing=0; \
	for tool in $(OPEN_TOOLS) $(TOOLS_CI); do \
	  if command -v $$tool >/dev/null; then \
	    echo "found $$tool: $$($(call tool_version,$$tool))"; \
	  else \
	    echo "MISSING: $$tool is not on PATH"; missing=1; \
	  fi; \
	done; \
	exit $$missing

clean:
	rm -rf $(BUILD)
