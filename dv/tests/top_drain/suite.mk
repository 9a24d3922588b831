SUITE_TOPLEVEL := kyl_top
SUITE_FILELIST := rtl/kyl_top.f
SUITE_MODULES := test_drain_states test_drain_swaps test_drain_aborts test_drain_resets \
  test_drain_races test_drain_acceptance test_drain_unloading
SUITE_PYTHONPATH := dv/tests/top dv/tests/top_sched dv/tests/top_track
SUITE_RANDOM_INIT := kyl_top

# the acceptance run of 200 swaps and 20 drains
ifeq ($(KYL_LONG),1)
SUITE_MODULES += test_drain_long
endif
SUITE_SHARDED := 1
