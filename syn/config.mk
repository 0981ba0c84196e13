# OpenROAD-flow-scripts configuration of Tabernas-UWB on ASAP7
#
# The whole design is well over 40,000 cells, so the layout runs unit by unit: DESIGN_NAME names
# one unit's top module (tbs_ingress, tbs_accumulator and so on) and every unit shares this file
# and constraints.sdc. The netlist comes from synthesis through SYNTH_NETLIST_FILES.

export DESIGN_NAME ?= tbs_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM = asap7

TBS_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export VERILOG_FILES ?= $(sort $(wildcard $(TBS_SYN_DIR)../rtl/*.sv))
export SDC_FILE = $(TBS_SYN_DIR)constraints.sdc

# Register-file macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO ?= 2 2

# Corners: sign-off at the slow corner, hold also at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# The register files have 212 pins on M4 along one 33.6 um edge, with their own M4 supply
# stripes between them. With the default 2 um halo the accumulator's 32 macros were packed
# 2 um apart, so the macro units get 8 um beside the pin edges and the accumulator a core
# large enough to hold that. The router still leaves spacing faults at the pins of both
# units (see the implementation notes).
ifneq ($(filter $(DESIGN_NAME),tbs_accumulator tbs_readout),)
export MACRO_PLACE_HALO = 8 4
endif
ifeq ($(DESIGN_NAME),tbs_accumulator)
export CORE_UTILIZATION = 12
endif
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Sign-off figures per corner for the layout check
export POST_FINAL_REPORT_TCL = $(TBS_SYN_DIR)signoff.tcl
