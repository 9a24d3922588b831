SUITE_TOPLEVEL := kyl_profile_store
SUITE_FILELIST := dv/tests/profile_store/profile_store.f
SUITE_MODULES := test_profile_store
SUITE_PYTHONPATH := dv/tests/common

# random start state unless FOUR_STATE is set, which runs from X instead
SUITE_RANDOM_INIT := $(if $(FOUR_STATE),,kyl_profile_store)
