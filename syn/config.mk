# Layout of one unit on ASAP7

# Unit row
PNR_UNIT ?= timebase
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
PNR_ROW := $(shell awk '$$1 == "$(PNR_UNIT)" { print }' $(PNR_ROOT)/syn/pnr_units.txt)
ifeq ($(words $(PNR_ROW)),0)
  $(error layout unit $(PNR_UNIT) is not in syn/pnr_units.txt)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(word 2,$(PNR_ROW))
export DESIGN_NICKNAME = $(PNR_UNIT)
export WORK_HOME = $(PNR_ROOT)/build/pnr/$(PNR_UNIT)/flow

# Netlist from synthesis of the unit, and the one set of constraints
export SYNTH_NETLIST_FILES = $(PNR_ROOT)/build/pnr/$(PNR_UNIT)/synth/netlist.v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_ROOT)/syn/etq.sdc

# Floorplan and placement
export CORE_UTILIZATION = $(word 4,$(PNR_ROW))
export PLACE_DENSITY = $(word 5,$(PNR_ROW))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# Place the pins on every track. Inner units such as the branch unit have over 10,000 port
# bits, which would otherwise need a die several times larger than their cells.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# RAM macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_256x256.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_128x64.lib \
                         $(LIB_DIR)/fakeram7_256x256.lib
export MACRO_PLACE_HALO = 2 2
export MACRO_PLACEMENT_TCL = $(PNR_ROOT)/syn/pnr_macros.tcl
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis and repair, both corners for timing
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Figures of each corner after the final extraction
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr_corners.tcl
