SUITE_TOPLEVEL := kyl_sched
SUITE_FILELIST := dv/tests/sched_soft/sched.f
SUITE_MODULES := test_sched_reset
SUITE_FILTER := test_sched_reset.test_no_request_around_reset$$
SUITE_PYTHONPATH := dv/tests/sched_soft
SUITE_RANDOM_INIT := kyl_sched
SUITE_SHARDED := 1

# start states drawn from these seeds, whatever SEED is given
SUITE_SEEDS := 2 5 9
