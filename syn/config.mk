SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

# One unit per run. The caller names it in DESIGN_NAME and gives its synthesized netlist in
# SYNTH_NETLIST_FILES.
export PLATFORM = asap7
export DESIGN_NAME ?= sbm_bank_timing
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(SYN_DIR)sbm_unit.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The register-file macros have no layout, so the merged GDS leaves them empty.
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# PINS
# Pins take every track of two layers in each direction, because the narrow units with wide
# buses (the DFI mux, the write arbiter) have more pins than one layer of a die sized by its
# cells can hold.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# TIMING REPAIR
# Hold is repaired to 20 ps, because the estimate before detailed routing missed the routed hold
# slack by about 1 ps at the fast corner.
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(SYN_DIR)cts_hold.tcl
