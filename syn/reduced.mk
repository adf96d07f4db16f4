# Reduced build for layout
#
# The switch is laid out unit by unit, each unit under 40,000 cells, with the settings of
# config.mk and the constraints of constraints.sdc. Units that are larger at full size take
# smaller tables here. The configuration space has no table to shrink, so its sink, message,
# execution and local buffer blocks are laid out on their own, and kus_cfg keeps the bridges.
#
# Each unit is synthesized with the other units of the list kept as black boxes. A unit that
# holds some of them (kus_stack, kus_stack_slot, kus_cfg and kus_top, and any parent whose children
# are added to the list) is laid out without them: its own logic alone, with a port at every net
# that joined it to a child. Those ports get the default port delays of constraints.sdc, as the
# pins of a black box have in synthesis. A child is laid out once, with the parameters of its own
# entry, whatever parameters its parents give it. kus_top holds the hot-plug routing and the
# registers between the units. The die of each unit follows its cell area and port bits, as
# config.mk describes.
#
# The crossbar is laid out as five units. kus_xbar keeps the wiring, the port state decode and the
# beat multiplexers toward the sinks. kus_xbar_sched (admissions) and kus_xbar_credit
# (reservations) are laid out on their own. Every source is a kus_xbar_src, laid out once at the
# parameters of a stack source, because the local source is the same module without the staging
# buffer and the arrival tracking, so its paths are a subset. The stack source takes a table of 8
# entries for open TLPs and markers instead of 16 here. Its staging buffer, kus_xbar_stage, is
# laid out on its own with 16 cells instead of 32.

PNR_MAX_CELLS = 40000

# Units and their parameters (UNIT or UNIT:NAME=VALUE,NAME=VALUE)
PNR_UNITS = kus_stack kus_stack_bif kus_stack_rxmap kus_stack_rb kus_stack_slot kus_stack_ur \
	kus_dll_rx:WIDTH=1 kus_dll_tx:WIDTH=1 kus_dlcm kus_stack_egress \
	kus_ing:HDR_ENTRIES=184,DATA_CELLS=512 kus_route kus_voq:HDR_ENTRIES=184 \
	kus_xbar:LOC_FIFO_SEGS=8 kus_xbar_sched kus_xbar_credit:LOC_FIFO_SEGS=8 \
	kus_xbar_src:OPEN_DEPTH=8,STAGE_DEPTH=16 kus_xbar_stage:DEPTH=16 \
	kus_cfg kus_cfg_sink kus_cfg_msg kus_cfg_exec kus_cfg_lbuf kus_hpc kus_csr kus_top
PNR_UNIT_NAMES = $(foreach entry,$(PNR_UNITS),$(firstword $(subst :, ,$(entry))))

# Units laid out, all by default
PNR_LAYOUT_UNITS ?= $(PNR_UNIT_NAMES)
