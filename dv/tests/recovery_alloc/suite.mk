SUITE_TOPLEVEL := kyl_recovery_alloc
SUITE_FILELIST := dv/tests/recovery_alloc/recovery_alloc.f
SUITE_MODULES := test_recovery_alloc
SUITE_RANDOM_INIT := kyl_recovery_alloc
