SUITE_TOPLEVEL := kyl_hard_core
SUITE_FILELIST := rtl/kyl_hard_core.f
SUITE_MODULES := test_hard_core
SUITE_FILTER := test_hard_core.test_error_free$$
SUITE_PYTHONPATH := dv/tests/hard_core dv/tests/common
SUITE_PARAMS := CORE_ID=3
SUITE_RANDOM_INIT := kyl_hard_core
SUITE_SHARDED := 1

# start states drawn from these seeds, whatever SEED is given
SUITE_SEEDS := 2 5 9
