include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_track
export SDC_FILE = $(PNR_DIR)/kyl_track/constraint.sdc
UNIT_MACROS = fakeregfile_128x64

# The 2,238 port bits, most of them the shifts, set the size of the core.
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.45
