include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_sched
export SDC_FILE = $(PNR_DIR)/kyl_sched/constraint.sdc
UNIT_MACROS =

# The 9,070 port bits, not the cells, set the size of the core.
export CORE_UTILIZATION = 18
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

