export DESIGN_NAME = kvr_top
export DESIGN_NICKNAME = kvr_top
export PLATFORM = asap7

# The netlist comes from the project's synthesis, and the flow only copies it.
PROJECT_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
export SYNTH_NETLIST_FILES ?= $(PROJECT_ROOT)/build/synth/kvr_top.v
export SDC_FILE = $(PROJECT_ROOT)/syn/kvr_top.sdc

# CORNERS
# Setup and hold are checked at both corners. The flow's own default corner
# for single-corner steps is the fast one, so CORNER names the slow one.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# TIMING REPAIR
# Hold is repaired to 10 ps over zero, to cover the step from the repair's
# wire estimate to the extraction after routing.
export HOLD_SLACK_MARGIN = 10
export SETUP_SLACK_MARGIN = 0
