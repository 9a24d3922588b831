SUITE_TOPLEVEL := kyl_llr_gen
SUITE_FILELIST := dv/tests/llr_gen/llr_gen.f
SUITE_MODULES := test_llr_gen
SUITE_PYTHONPATH := dv/tests/common

# random start state unless FOUR_STATE is set, which runs from X instead
SUITE_RANDOM_INIT := $(if $(FOUR_STATE),,kyl_llr_gen)
