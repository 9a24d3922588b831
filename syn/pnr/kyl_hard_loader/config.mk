include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_hard_loader
export SDC_FILE = $(PNR_DIR)/kyl_hard_loader/constraint.sdc
UNIT_MACROS =

# The 2,923 port bits, not the cells, set the size of the core.
export CORE_UTILIZATION = 10
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.45
