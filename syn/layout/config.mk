export PLATFORM = asap7
export DESIGN_NAME ?= gmb_top_layout
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

# the gate netlist comes from synthesis, so the flow starts at the floorplan
export SYNTH_NETLIST_FILES ?= $(LAYOUT_NETLIST)
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE ?= $(LAYOUT_DIR)/constraints.sdc

include $(LAYOUT_DIR)/macros.mk
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# setup at the slow corner, hold at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# power grid with straps of its own over every macro, checked before placement
export POST_MACRO_PLACE_TCL = $(LAYOUT_DIR)/macro_snap.tcl
export PDN_TCL = $(LAYOUT_DIR)/pdn.tcl
export POST_PDN_TCL = $(LAYOUT_DIR)/pdn_check.tcl

# the platform's macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# reset timing once the reset tree is buffered, and the figures of the last stage
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_report.tcl
