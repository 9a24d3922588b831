include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_profile_store
export SDC_FILE = $(PNR_DIR)/kyl_profile_store/constraint.sdc
UNIT_MACROS = fakeram7_2048x39

export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
