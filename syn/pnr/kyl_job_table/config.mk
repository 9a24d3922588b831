include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_job_table
export SDC_FILE = $(PNR_DIR)/kyl_job_table/constraint.sdc
UNIT_MACROS = fakeregfile_128x64

# The 11,570 port bits, not the cells, set the size of the core.
export CORE_UTILIZATION = 5.5
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.45

# Hold repair aims 20 ps above zero, because a run ended 9.8 ps short at WC after the final
# extraction.
export HOLD_SLACK_MARGIN = 20
