SUITE_TOPLEVEL := kyl_parity
SUITE_FILELIST := rtl/kyl_parity.f
SUITE_MODULES := test_parity

# random start state unless FOUR_STATE is set, which runs from X instead
SUITE_RANDOM_INIT := $(if $(FOUR_STATE),,kyl_parity)
