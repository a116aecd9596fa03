# Layout of one bank on ASAP7

GW_SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(GW_SYN_DIR)macros.mk

export PLATFORM = asap7
export DESIGN_NAME = gw_bank
export DESIGN_NICKNAME = gw_bank

# Netlist and constraints
export VERILOG_FILES = $(GW_NETLIST)
export SYNTH_NETLIST_FILES = $(GW_NETLIST)
export SDC_FILE = $(abspath $(GW_SYN_DIR)constraints.sdc)

# RAM macros
export ADDITIONAL_LEFS = $(foreach macro,$(GW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(GW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Time setup at the slow corner and hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Time the reset once the placer has built its tree
export PRE_CTS_TCL = $(abspath $(GW_SYN_DIR)reset_timing.tcl)

# Time the ports against the clock tree once it is built. The hook repairs
# timing itself, because the flow's repair of that stage would run before it.
export POST_CTS_TCL = $(abspath $(GW_SYN_DIR)cts_latency.tcl)
export SKIP_CTS_REPAIR_TIMING = 1

# Repair hold with a small margin at both corners
export HOLD_SLACK_MARGIN ?= 10
