LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)../sct_core.sdc

# CORNERS
export CORNER = WC
export CORNERS = WC BC

# MACROS
MACRO_NAMES = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
export CORE_UTILIZATION ?= 45

# The collector has over 16,000 ports since the matrix pipe takes three whole rows, and at 45%
# its die edge is too short to place them, so it is laid out at 30%.
ifeq ($(UNIT),sct_opc)
export CORE_UTILIZATION = 30
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# TIMING REPAIR
# The repair after clock tree synthesis runs in the hook, once the port delays follow the tree.
# Hold is repaired with 20 ps in hand, and past the step's own cap on buffers, because shift
# registers and macro inputs need many hold buffers at the fast corner.
export SKIP_CTS_REPAIR_TIMING = 1
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(LAYOUT_DIR)hold.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)corners.tcl
