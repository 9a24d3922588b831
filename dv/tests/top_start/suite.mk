SUITE_TOPLEVEL := kyl_top
SUITE_FILELIST := rtl/kyl_top.f
SUITE_MODULES := test_top_start
SUITE_PYTHONPATH := dv/tests/top
SUITE_RANDOM_INIT := kyl_top
SUITE_SHARDED := 1

# start states drawn from these seeds, whatever SEED is given
SUITE_SEEDS := 2 5 9
