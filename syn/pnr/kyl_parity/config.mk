include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_parity
export SDC_FILE = $(PNR_DIR)/kyl_parity/constraint.sdc
UNIT_MACROS = fakeregfile_128x64

export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
