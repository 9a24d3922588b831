SUITE_TOPLEVEL := kyl_soft_core
SUITE_FILELIST := rtl/kyl_soft_core.f
SUITE_MODULES := test_soft_core
SUITE_FILTER := test_soft_core.test_error_free_every_z$$
SUITE_PYTHONPATH := dv/tests/soft_core dv/tests/common
SUITE_PARAMS := CORE_ID=6
SUITE_RANDOM_INIT := kyl_soft_core
SUITE_SHARDED := 1

# start states drawn from these seeds, whatever SEED is given
SUITE_SEEDS := 2 5 9
