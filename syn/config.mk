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

# Floorplan of a unit
# The core holds the cells and macros at 15% utilization, low to leave room for the hold buffers
# of the ports. A unit whose pins need more edge than that die has gets a square die sized for its
# pins instead, with PNR_PIN_EDGE um of perimeter a pin: the pins take every second track of M4
# and M5 (0.096 um), and about 8% of the slots stays free for the pin placer. tools/pnr.sh
# sets the cell and macro area (PNR_CELL_AREA, um2) and the port bits (PNR_PORT_BITS) of the
# netlist that is laid out, so no unit needs a floorplan of its own.
PNR_UTILIZATION = 15
PNR_PIN_EDGE = 0.105
PNR_CORE_MARGIN = 2
PNR_CELL_AREA ?=
PNR_PORT_BITS ?=
ifneq ($(PNR_PORT_BITS),)
PNR_PIN_DIE := $(shell awk -v area=$(PNR_CELL_AREA) -v bits=$(PNR_PORT_BITS) \
	-v utilization=$(PNR_UTILIZATION) -v edge=$(PNR_PIN_EDGE) -v margin=$(PNR_CORE_MARGIN) \
	'BEGIN { cells = sqrt(area * 100 / utilization) + 2 * margin; pins = bits * edge / 4; \
	side = int(pins) + 1; if (pins > cells) print side, margin, side - margin }')
endif
ifneq ($(PNR_PIN_DIE),)
export DIE_AREA = 0 0 $(word 1,$(PNR_PIN_DIE)) $(word 1,$(PNR_PIN_DIE))
export CORE_AREA = $(word 2,$(PNR_PIN_DIE)) $(word 2,$(PNR_PIN_DIE)) $(word 3,$(PNR_PIN_DIE)) \
	$(word 3,$(PNR_PIN_DIE))
else
export CORE_UTILIZATION = $(PNR_UTILIZATION)
endif
export PLACE_DENSITY ?= 0.5
export GDS_ALLOW_EMPTY = fake.*

# Repair aims at 10 ps of hold slack, because the extracted wires of the detailed route took up
# to 2 ps of hold slack at BC from paths that met it on the estimate of the global route
export HOLD_SLACK_MARGIN = 10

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
