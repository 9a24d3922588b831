include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_llr_gen
export SDC_FILE = $(PNR_DIR)/kyl_llr_gen/constraint.sdc
UNIT_MACROS =

# The 4,911 port bits, not the cells, set the size of the core, so it is kept at a quarter full.
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.45
