include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_cpl
export SDC_FILE = $(PNR_DIR)/kyl_cpl/constraint.sdc
UNIT_MACROS =

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Hold repair aims 10 ps above zero, because a first run ended 0.23 ps short at BC after the
# final extraction.
export HOLD_SLACK_MARGIN = 10
