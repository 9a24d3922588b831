SUITE_TOPLEVEL := kyl_llr_gen
SUITE_FILELIST := dv/tests/llr_gen/llr_gen.f
SUITE_MODULES := test_llr_gen
SUITE_FILTER := test_llr_gen.test_reset_state$$
SUITE_PYTHONPATH := dv/tests/llr_gen dv/tests/common
SUITE_RANDOM_INIT := kyl_llr_gen
SUITE_SHARDED := 1

# start states drawn from these seeds, whatever SEED is given
SUITE_SEEDS := 2 5 9
