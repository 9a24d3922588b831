SUITE_TOPLEVEL := kyl_top
SUITE_FILELIST := rtl/kyl_top.f
SUITE_MODULES := test_top_basic test_top_recovery test_top_ingest test_top_slots test_top_sched \
  test_top_banks test_top_traffic test_top_errors test_top_soft test_top_short test_top_corners \
  test_top_reset_known test_top_back_to_back test_top_miscorrections test_top_read_faults
SUITE_RANDOM_INIT := kyl_top
SUITE_SHARDED := 1
