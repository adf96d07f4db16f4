# Tool commands

# Programs that CI needs besides the open tools
TOOLS_CI := poppy gatesyn

# Programs of the later steps
TOOLS_RELEASE := laypnr eqcheck

# Elaboration check: refuse latches, combinational loops and undriven or multiply driven nets
ELAB_BLACKBOX ?=
elab_command = gatesyn lint --top $(2) --rules chip --no-latches \
	$(addprefix --blackbox ,$(ELAB_BLACKBOX)) $(3) $(1)

# Print the version of each program, one line each
tool_version = { if [ $(1) = laypnr ]; then laypnr -version; else $(1) --version; fi; } 2>&1 \
	| head -n 1

# Synthesis of units, $(2), into the folder $(1), with the settings of syn/config.mk
synth_command = SYN_FILE_LIST=$(RTL_F) SYN_LIBS="$(SYN_CELL_LIBS)" \
	SYN_MACRO_LIBS="$(ADDITIONAL_LIBS)" SYN_MODEL_DIR=rtl/lib/macros \
	SYN_DONT_USE="$(DONT_USE_CELLS)" SYN_SDC=$(SDC_FILE) \
	SYN_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) SYN_THREADS=$(SYN_THREADS) SYN_JOBS=$(SYN_JOBS) \
	SYN_STAGES=$(SYN_STAGES) \
	bash tools/synth.sh $(1) $(2)

# Layout of the units $(3) from the netlists in $(2), into the folder $(1), with the units of $(4)
# cut out where a unit holds them
pnr_command = FLOW_HOME=$(FLOW_HOME) PNR_JOBS=$(PNR_JOBS) PNR_CORES=$(PNR_CORES) PNR_CORNERS="$(CORNERS)" \
	PNR_MAX_CELLS=$(PNR_MAX_CELLS) PNR_CHILDREN="$(4)" \
	PNR_LEFS="$(wildcard $(PLATFORM_DIR)/lef/*.lef)" bash tools/pnr.sh $(1) $(2) $(3)

# Settings of the equivalence checks, whose reference is written from $(RTL_F)
eq_env = EQ_FILE_LIST=$(RTL_F) EQ_LIBS="$(SYN_CELL_LIBS) $(ADDITIONAL_LIBS)" \
	EQ_MODEL_DIR=rtl/lib/macros EQ_BUDGET=$(EQ_BUDGET) EQ_THREADS=$(EQ_THREADS)

# Equivalence of the units $(2) of the layout build $(1), which was synthesized with the units $(3)
# as black boxes; $(4) is --layout-only or empty
eq_command = $(eq_env) EQ_BOXES="$(3)" bash tools/eq_build.sh $(4) $(1) $(2)

# Equivalence of one netlist: result folder $(1), UNIT[:NAME=VALUE,...] $(2), netlist $(3), units
# kept as black boxes $(4), stages folder of the synthesis $(5) and parent wrapper $(6), if any
eq_unit_command = $(eq_env) bash tools/eq_unit.sh --boxes "$(4)" $(if $(5),--hints $(5)) \
	$(if $(6),--wrapper $(6)) $(1) $(2) $(3)

# Planted faults in copies of the netlist $(3) of the unit $(2), into the folder $(1), with the
# units $(4) as black boxes and the stages folder $(5)
eq_mutant_command = $(eq_env) EQ_BOXES="$(4)" bash tools/eq_mutant.sh --hints $(5) $(1) $(2) $(3)

# Gate-level run of the top-level test $(3) with seed $(4) and watchdog $(5) on the netlist $(2),
# into the folder $(1)
gates_command = FLOW_HOME=$(FLOW_HOME) bash tools/gates.sh $(1) $(2) $(3) $(4) $(5)
