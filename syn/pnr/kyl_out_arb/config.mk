include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_out_arb
export SDC_FILE = $(PNR_DIR)/kyl_out_arb/constraint.sdc
UNIT_MACROS =

# The 5,780 port bits, not the cells, set the size of the core.
export CORE_UTILIZATION = 2
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.45
