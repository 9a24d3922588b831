SUITE_TOPLEVEL := kyl_hard_core
SUITE_FILELIST := rtl/kyl_hard_core.f
SUITE_MODULES := test_hard_core test_hard_core_corners
SUITE_PYTHONPATH := dv/tests/common
SUITE_PARAMS := CORE_ID=3

# random start state unless FOUR_STATE is set, which runs from X instead
SUITE_RANDOM_INIT := $(if $(FOUR_STATE),,kyl_hard_core)
