# Layout and synthesis settings of the switch for the ASAP7 platform

ifndef SYN_DIR
SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
endif

export DESIGN_NAME = kus_top
export DESIGN_NICKNAME = kus
export PLATFORM = asap7
export SDC_FILE = $(SYN_DIR)/constraints.sdc

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros that the wrappers in rtl/lib can pick
MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 fakeram7_64x256 \
	fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_2048x39 \
	fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2

# Floorplan of a unit, at a low utilization because the die edge must hold every pin of the unit
export CORE_UTILIZATION ?= 15
export PLACE_DENSITY ?= 0.5
export GDS_ALLOW_EMPTY = fake.*

# Cells kept out of the netlist, as the platform does
export DONT_USE_CELLS = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Units synthesized and reported on their own, each with the units inside it as black boxes
SYN_UNITS = kus_stack kus_stack_bif kus_stack_rxmap kus_stack_rb kus_stack_slot kus_stack_ur \
	kus_dll_rx kus_dll_rx_dllp kus_dll_rx_filter kus_dll_rx_fifo kus_dll_tx kus_dlcm kus_stack_egress kus_ing kus_route kus_voq kus_xbar \
	kus_xbar_sched kus_xbar_credit kus_xbar_src kus_xbar_stage kus_cfg kus_hpc kus_csr

# Cell libraries of the slow corner, as the platform lists them for CORNER WC
SYN_CELL_LIBS = $(foreach group,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
	OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz, \
	$(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_$(group))

# Register arrays of up to this many bits may be built from flip-flops, as in the flow
SYN_MEMORY_MAX_BITS = 4096
