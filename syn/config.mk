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
export MACRO_PLACE_HALO = 2 2

# The register files' pins sit 24 nm from their own M4 supply stripes, so a via dropped on a
# pin breaks the M4 spacing rules. An M5 keep-out over each pin column makes the router leave
# the pins on M4 (implementation document, section Macros).
export PRE_GLOBAL_ROUTE_TCL = $(TBS_SYN_DIR)macro_pin_keepout.tcl

# Corners: sign-off at the slow corner, hold also at the fast one
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan, the same for every unit
# A wider macro halo (8 um beside the pin edges) and, for the accumulator, a core at 12% did
# not clear the router faults at the register files' pins. The pin-column keep-out above did.
export CORE_UTILIZATION ?= 35
export PLACE_DENSITY ?= 0.60
export TNS_END_PERCENT = 100

# Hold repair behind the clock tree without the flow's cap on new buffers (syn/hold_repair.tcl)
export POST_CTS_TCL = $(TBS_SYN_DIR)hold_repair.tcl

# Sign-off figures per corner for the layout check
export POST_FINAL_REPORT_TCL = $(TBS_SYN_DIR)signoff.tcl

# The control unit hands every context's whole capture set to the back end, scrambler fields
# included, which is more pins than every second track of its die edge holds
ifeq ($(DESIGN_NAME),tbs_control)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
