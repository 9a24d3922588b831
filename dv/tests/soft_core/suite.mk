SUITE_TOPLEVEL := kyl_soft_core
SUITE_FILELIST := rtl/kyl_soft_core.f
SUITE_MODULES := test_soft_core test_soft_contexts test_soft_corners test_soft_fill_lines
SUITE_PYTHONPATH := dv/tests/common
SUITE_SHARDED := 1
SUITE_PARAMS := CORE_ID=6

# random start state unless FOUR_STATE is set, which runs from X instead
SUITE_RANDOM_INIT := $(if $(FOUR_STATE),,kyl_soft_core)
