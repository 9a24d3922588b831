include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_dma
export SDC_FILE = $(PNR_DIR)/kyl_dma/constraint.sdc
UNIT_MACROS =

# The 2,091 port bits, not the cells, set the size of the core.
export CORE_UTILIZATION = 12
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.45
