include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_out_arb
export SDC_FILE = $(PNR_DIR)/kyl_out_arb/constraint.sdc
UNIT_MACROS =

# The 5,780 port bits, not the cells, set the size of the core.
export CORE_UTILIZATION = 2
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.45

# Hold repair aims 10 ps above zero, because a run ended 0.05 ps short at BC after the final
# extraction.
export HOLD_SLACK_MARGIN = 10
