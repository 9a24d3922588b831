SUITE_TOPLEVEL := kyl_sched
SUITE_FILELIST := dv/tests/sched_soft/sched.f
SUITE_MODULES := test_sched_soft test_sched_reset
SUITE_RANDOM_INIT := kyl_sched
