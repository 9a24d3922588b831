SUITE_TOPLEVEL := kyl_recovery_alloc
SUITE_FILELIST := dv/tests/recovery_alloc/recovery_alloc.f
SUITE_MODULES := test_recovery_alloc
SUITE_FILTER := test_recovery_alloc.test_release_rules$$
SUITE_PYTHONPATH := dv/tests/recovery_alloc
SUITE_RANDOM_INIT := kyl_recovery_alloc
SUITE_SHARDED := 1

# start states drawn from these seeds, whatever SEED is given
SUITE_SEEDS := 2 5 9
