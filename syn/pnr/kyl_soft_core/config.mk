include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_soft_core
export SDC_FILE = $(PNR_DIR)/kyl_soft_core/constraint.sdc
UNIT_MACROS = fakeregfile_128x64 fakeregfile_64x64

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# Hold repair aims 20 ps above zero, because the final extraction took up to 9 ps from the hold
# slack that repair had left at the slow corner.
export HOLD_SLACK_MARGIN = 20
