include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_regs
export SDC_FILE = $(PNR_DIR)/kyl_regs/constraint.sdc
UNIT_MACROS =

# The 2,643 port bits, with the registered answers of the other units, set the size of the core.
export CORE_UTILIZATION = 20
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
