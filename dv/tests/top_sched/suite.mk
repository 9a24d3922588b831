SUITE_TOPLEVEL := kyl_top
SUITE_FILELIST := rtl/kyl_top.f
SUITE_MODULES := test_sched_priority test_sched_masks test_sched_banks test_sched_drains \
  test_sched_quota test_sched_acceptance test_soft_start test_soft_share test_soft_aging \
  test_soft_contexts test_soft_slots test_soft_share_range test_soft_share_quick \
  test_soft_protected test_soft_share_masks test_soft_share_swaps test_soft_monitor \
  test_sched_boundaries test_soft_share_drains test_soft_starvation test_soft_kept_loads \
  test_soft_fill_order
SUITE_PYTHONPATH := dv/tests/top
SUITE_RANDOM_INIT := kyl_top

# the acceptance run of 200 swaps and 20 drains takes about seven minutes
ifeq ($(KYL_LONG),1)
SUITE_MODULES += test_sched_long
endif
SUITE_SHARDED := 1
