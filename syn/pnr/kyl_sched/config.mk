include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME = kyl_sched
export SDC_FILE = $(PNR_DIR)/kyl_sched/constraint.sdc
UNIT_MACROS =

# The 9,070 port bits, not the cells, set the size of the core.
export CORE_UTILIZATION = 18
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# The eligibility inputs of the soft cores reach soft_dispatch_job through logic alone, within the
# 950 ps that the two port budgets leave. Placed freely, they were spread over all four edges, and
# the path from the bottom edge to the dispatch outputs on the left edge missed setup at WC by
# 2.75 ps. They are therefore kept on the left edge around those outputs.
export PRE_IO_PLACEMENT_TCL = $(PNR_DIR)/kyl_sched/pins.tcl
