ROOT := $(abspath $(dir $(firstword $(MAKEFILE_LIST))))
BUILD := $(ROOT)/build
PYTHON ?= python3

include $(ROOT)/tools/tools.mk

# suites run by make test, each a folder of dv/tests
TEST_SUITES := cells hard_core soft_core llr_gen sched_soft recovery_alloc parity top top_sched \
  top_drain top_track top_start hard_core_start soft_core_start llr_gen_start sched_soft_start \
  recovery_alloc_start

# builds that are shipped, each rtl/<name>.f with top module <name>
SHIPPED_BUILDS ?= kyl_top kyl_hard_core kyl_soft_core

# units built ahead of their integration into kyl_top, checked as the shipped builds are
UNIT_BUILDS ?= kyl_parity

CELL_TOPS := kyl_fifo kyl_skid kyl_rx_slice kyl_rr_arb kyl_ram_1p kyl_ram_2p
MACRO_MODEL_FILES := dv/macros/fakeram_models.sv dv/macros/fakeregfile_models.sv
MACRO_NAMES := $(shell sed -nE 's/^module (fake[a-z0-9_]+).*/\1/p' $(MACRO_MODEL_FILES))
LINT_WAIVERS := syn/lint.vlt

SUITES ?= $(TEST_SUITES)
SIM ?= $(SIM_DEFAULT)
SEED ?= 1
# wall-clock guard of a whole suite; the testbenches' cycle watchdogs end a hung test long before
TEST_TIMEOUT ?= 5400
TEST_FILTER ?=
TEST_MODULES ?=
# a simulator may add a list of its own, for checks that it cannot run
KNOWN_FAILURES ?= dv/tests/known_failures.txt $(wildcard dv/tests/known_failures.$(SIM).txt)
TEST_DIR := $(BUILD)/test$(if $(filter-out $(SIM_DEFAULT),$(SIM)),-$(SIM))

.PHONY: all help lint test elab synth model mutants mutant-equivalence hard-sweeps soft-vs-bp run-suite run-shard \
  run-suite-clean model-tests parity-rebuild
.DELETE_ON_ERROR:

all: lint test elab

help:
	@echo "make lint                      Verilator and slang on every shipped build and the cells,"
	@echo "                               and every document rendered without a warning"
	@echo "make test [SUITES=\"a b\"]       cocotb suites on the simulator (SIM=verilator for Verilator)"
	@echo "make elab                      structural check of every shipped build"
	@echo "make synth UNIT=m FILELIST=f   one unit at the slow corner into build/synth/m"
	@echo "make model                     protocol models of dv/rumur"
	@echo "make mutants [MUTANT_ROWS=ids]  mutants of joined units, from dv/mutants/mutants.tsv"
	@echo "make mutant-equivalence        equivalence proofs of surviving mutants"
	@echo "make hard-sweeps, soft-vs-bp   model runs of the hard and soft decoders"
	@echo "make parity-rebuild            model run of combines against a decode alone"
	@echo "make model-tests               pytest checks of the reference model in dv/model/tests"
	@echo "make coverage                  every suite on Verilator with line and branch coverage"
	@echo "make pnr [UNIT=m]              layout of the laid-out units, or of one"
	@echo "make pnr-boundaries            signals between laid-out units against one period"
	@echo "make equiv, equiv-routed       synthesized and routed netlists against their RTL"
	@echo "make gate-sim                  top-level and soft-core tests on netlists"
	@echo "make formal                    proofs of dv/formal"

# lint

VERILATOR_LINT = verilator --lint-only -Wall $(LINT_WAIVERS)
SLANG_LINT = slang -q --error-limit 50

# $(1) label, $(2) top, $(3) arguments of both tools, $(4) of Verilator alone
define lint_one
	@echo "lint $(1)"
	@$(VERILATOR_LINT) $(4) $(3) --top-module $(2) >$(BUILD)/lint/$(1).verilator.log 2>&1 || \
	  { cat $(BUILD)/lint/$(1).verilator.log; echo "lint: Verilator failed on $(1)"; \
	    echo $(1) >>$(BUILD)/lint/failed; }
	@$(SLANG_LINT) $(3) --top $(2) >$(BUILD)/lint/$(1).slang.log 2>&1 && \
	  ! grep -q 'warning:' $(BUILD)/lint/$(1).slang.log || \
	  { cat $(BUILD)/lint/$(1).slang.log; echo "lint: slang failed on $(1)"; \
	    echo $(1) >>$(BUILD)/lint/failed; }

endef

lint:
	@rm -rf $(BUILD)/lint && mkdir -p $(BUILD)/lint && touch $(BUILD)/lint/failed
	$(foreach top,$(CELL_TOPS),$(call lint_one,$(top),$(top),-f rtl/kyl_cells.f))
	$(call lint_one,kyl_ram_1p.tiled,kyl_ram_1p,-DSYNTHESIS -GWIDTH=72 -GDEPTH=100 \
	  -f dv/macros/macros.f -f rtl/kyl_cells.f,syn/lint_synthesis.vlt)
	$(call lint_one,kyl_ram_2p.tiled,kyl_ram_2p,-DSYNTHESIS -GWIDTH=100 -GDEPTH=300 \
	  -f dv/macros/macros.f -f rtl/kyl_cells.f,syn/lint_synthesis.vlt)
	$(foreach build,$(SHIPPED_BUILDS) $(UNIT_BUILDS),$(call lint_build,$(build)))
	@if [ -s $(BUILD)/lint/failed ]; then \
	  echo "lint failed: $$(tr '\n' ' ' <$(BUILD)/lint/failed)"; exit 1; fi
	@echo "lint passed"

define lint_build
	@test -f rtl/$(1).f || { echo "lint: rtl/$(1).f is missing, so build $(1) cannot be linted"; \
	  echo $(1) >>$(BUILD)/lint/failed; }
	$(if $(wildcard rtl/$(1).f),$(call lint_one,$(1),$(1),-f rtl/$(1).f))
	$(if $(wildcard rtl/$(1).f),$(call lint_one,$(1).synthesis,$(1),-DSYNTHESIS \
	  -f dv/macros/macros.f -f rtl/$(1).f,syn/lint_synthesis.vlt))

endef

# every document renders without a warning
DOC_SOURCES = $(shell git ls-files -co --exclude-standard '*.rst')

define RENDER_DOCUMENTS
import io, sys
import docutils.core

failed = []
for path in sys.argv[1:]:
    warnings = io.StringIO()
    docutils.core.publish_file(source_path=path, destination_path="/dev/null", writer_name="html",
                               settings_overrides={"report_level": 2, "halt_level": 5,
                                                   "warning_stream": warnings})
    if warnings.getvalue():
        print("\n".join(line for line in warnings.getvalue().splitlines()
                        if line.startswith(path + ":")))
        failed.append(path)
if failed:
    sys.exit("doc-render failed: " + " ".join(failed))
print(f"doc-render passed, {len(sys.argv) - 1} documents")
endef
export RENDER_DOCUMENTS

lint: doc-render

.PHONY: doc-render
doc-render:
	@test -n "$(DOC_SOURCES)" || { echo "doc-render: git lists no documents"; exit 1; }
	@$(PYTHON) -c "$$RENDER_DOCUMENTS" $(DOC_SOURCES)

# elaboration checks

define elab_one
	@echo "elab $(1)"
	@$(call elab_command,$(2),$(3)) $(4) >$(BUILD)/elab/$(1).log 2>&1 || \
	  { cat $(BUILD)/elab/$(1).log; echo "elab: $(1) refused"; echo $(1) >>$(BUILD)/elab/failed; }

endef

define elab_build
	@test -f rtl/$(1).f || { echo "elab: rtl/$(1).f is missing, so build $(1) cannot be checked"; \
	  echo $(1) >>$(BUILD)/elab/failed; }
	$(if $(wildcard rtl/$(1).f),$(call elab_one,$(1),$(1),rtl/$(1).f))

endef

elab:
	@rm -rf $(BUILD)/elab && mkdir -p $(BUILD)/elab && touch $(BUILD)/elab/failed
	$(foreach top,$(CELL_TOPS),$(call elab_one,$(top),$(top),rtl/kyl_cells.f))
	$(call elab_one,kyl_ram_1p.tiled,kyl_ram_1p,rtl/kyl_cells.f,-GWIDTH=72 -GDEPTH=100)
	$(call elab_one,kyl_ram_2p.tiled,kyl_ram_2p,rtl/kyl_cells.f,-GWIDTH=100 -GDEPTH=300)
	$(foreach build,$(SHIPPED_BUILDS) $(UNIT_BUILDS),$(call elab_build,$(build)))
	@if [ -s $(BUILD)/elab/failed ]; then \
	  echo "elab failed: $$(tr '\n' ' ' <$(BUILD)/elab/failed)"; exit 1; fi
	@echo "elab passed"

# synthesis of one unit

synth:
	@test -n "$(UNIT)" -a -n "$(FILELIST)" || \
	  { echo "synth: give UNIT=<module> and FILELIST=<file list>"; exit 1; }
	@test -f "$(FILELIST)" || { echo "synth: $(FILELIST) is missing"; exit 1; }
	$(call synth_command,$(UNIT),$(FILELIST),$(BUILD)/synth/$(UNIT))

# cocotb suites

# Every simulation of a suite is one shard: a module of a sharded suite, or the whole of any
# other suite (named <suite>/all). The top-level make reads every suite.mk to list the shards and
# runs them all under its own job slots, the shards of TEST_FIRST first and the others in suite
# order, so that the longest shards never start last.
define read_suite
SUITE_MODULES :=
SUITE_SHARDED :=
SUITE_SEEDS :=
-include $(ROOT)/dv/tests/$(1)/suite.mk
suite_modules.$(1) := $$(if $$(TEST_MODULES),$$(filter $$(TEST_MODULES),$$(SUITE_MODULES)),$$(SUITE_MODULES))
suite_shards.$(1) := $$(if $$(SUITE_SHARDED),$$(addprefix $(1)/,$$(suite_modules.$(1))),$(1)/all)
suite_shards.$(1) := $$(if $$(SUITE_SEEDS),$$(foreach seed,$$(SUITE_SEEDS), \
  $$(addsuffix .seed$$(seed),$$(suite_shards.$(1)))),$$(suite_shards.$(1)))
endef

# A suite that sets SUITE_SEEDS runs each of its modules once per seed, in shards named
# <module>.seed<n>, whatever SEED is given.
shard_seed = $(or $(patsubst .seed%,%,$(filter .seed%,$(suffix $(1)))),$(SEED))

# shards that start ahead of the others, longest first; make test prints the longest shards
TEST_FIRST ?= top/test_top_traffic top_sched/test_soft_share top_sched/test_soft_share_range \
  top_sched/test_soft_share_swaps soft_core/test_soft_contexts soft_core/test_soft_core \
  top_sched/test_soft_share_quick top_sched/test_soft_share_masks top/test_top_soft top/test_top_banks \
  top_sched/test_soft_protected top_drain/test_drain_acceptance top_sched/test_sched_acceptance \
  top_sched/test_sched_banks top_sched/test_soft_start hard_core/all

ifndef SUITE
$(foreach suite,$(SUITES),$(eval $(call read_suite,$(suite))))
TEST_SHARDS := $(foreach suite,$(SUITES),$(suite_shards.$(suite)))
TEST_ORDER := $(filter $(TEST_SHARDS),$(TEST_FIRST)) $(filter-out $(TEST_FIRST),$(TEST_SHARDS))
$(foreach suite,$(SUITES),$(eval $(addprefix test-shard/,$(suite_shards.$(suite))): test-clean/$(suite)))
endif

# the model's own checks run with the whole suite list, not with a mutant's single suite
test: $(addprefix test-clean/,$(SUITES)) $(addprefix test-shard/,$(TEST_ORDER)) \
  $(if $(filter-out $(SUITES),$(TEST_SUITES))$(TEST_MODULES)$(TEST_FILTER),,model-tests)
	@$(PYTHON) dv/tests/check_results.py --results $(TEST_DIR) \
	  $(addprefix --known-failures ,$(KNOWN_FAILURES)) $(if $(TEST_FILTER),--filtered) $(SUITES)

test-clean/%:
	@rm -rf $(TEST_DIR)/$* && mkdir -p $(TEST_DIR)/$*

test-shard/%:
	+@$(MAKE) --no-print-directory $(if $(filter all,$(notdir $*)),run-suite,run-shard) \
	  SUITE=$(patsubst %/,%,$(dir $*)) SHARD=$(notdir $*) SIM=$(SIM) SEED=$(call shard_seed,$*) \
	  TEST_FILTER='$(TEST_FILTER)' TEST_MODULES='$(TEST_MODULES)'

ifdef SUITE
SUITE_DIR := $(TEST_DIR)/$(SUITE)
SUITE_TOPLEVEL :=
SUITE_FILELIST :=
SUITE_MODULES :=
SUITE_PARAMS :=
SUITE_DEFINES :=
SUITE_PYTHONPATH :=
SUITE_RANDOM_INIT :=
SUITE_FILTER :=
-include $(ROOT)/dv/tests/$(SUITE)/suite.mk
ifneq ($(TEST_MODULES),)
SUITE_MODULES := $(filter $(TEST_MODULES),$(SUITE_MODULES))
endif

# a suite may run only the tests of SUITE_FILTER, unless make is given a filter of its own
SHARD_FILTER := $(or $(TEST_FILTER),$(SUITE_FILTER))

empty :=
space := $(empty) $(empty)
SUITE_PATH := $(subst $(space),:,$(strip $(ROOT)/dv/model $(ROOT)/dv/tests/$(SUITE) \
  $(addprefix $(ROOT)/,$(SUITE_PYTHONPATH))))

# $(1) test modules, comma separated, $(2) result folder
cocotb_env = COCOTB_TEST_MODULES=$(1) \
  COCOTB_TOPLEVEL=$(SUITE_TOPLEVEL) \
  COCOTB_RESULTS_FILE=$(2)/results.xml \
  COCOTB_RANDOM_SEED=$(SEED) \
  $(if $(SHARD_FILTER),COCOTB_TEST_FILTER='$(SHARD_FILTER)') \
  PYTHONPATH=$(SUITE_PATH)$(if $(PYTHONPATH),:$(PYTHONPATH)) \
  PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
  KYL_TEST_DIR=$(2)
comma := ,
endif

# a suite never fails here, because check_results.py judges its results and exit status
# run-suite runs every shard of a suite at once, and run-shard one shard of a sharded suite
ifdef SUITE
# $(1) module
define run_shard
	@mkdir -p $(SUITE_DIR)/$(1) && touch $(SUITE_DIR)/$(1)/shard
	@status=0; start=$$(date +%s); \
	$(call cocotb_env,$(basename $(1)),$(SUITE_DIR)/$(1)) timeout $(TEST_TIMEOUT) \
	  $(call sim_script_$(SIM),$(SUITE_DIR)/$(1)) >$(SUITE_DIR)/$(1)/sim.log 2>&1 || status=$$?; \
	echo $$status >$(SUITE_DIR)/$(1)/exit_status; \
	echo $$(( $$(date +%s) - start )) >$(SUITE_DIR)/$(1)/wall_s
endef

ifneq ($(SUITE_SHARDED),)
run-suite: $(addprefix shard-,$(SUITE_MODULES))
	@echo "test $(SUITE) on $(SIM), seed $(SEED), $(words $(SUITE_MODULES)) shards"

run-suite-clean:
	@rm -rf $(SUITE_DIR) && mkdir -p $(SUITE_DIR)

shard-%: run-suite-clean
	$(call run_shard,$*)

run-shard:
	@echo "test $(SUITE) $(SHARD) on $(SIM), seed $(SEED)"
	$(call run_shard,$(SHARD))
else
run-suite:
	@rm -rf $(SUITE_DIR) && mkdir -p $(SUITE_DIR)
	@if [ ! -f dv/tests/$(SUITE)/suite.mk ]; then \
	  echo "test: dv/tests/$(SUITE)/suite.mk is missing" | tee $(SUITE_DIR)/sim.log; \
	  echo 2 >$(SUITE_DIR)/exit_status; \
	elif [ -z "$(SUITE_TOPLEVEL)" -o -z "$(SUITE_MODULES)" -o ! -f "$(SUITE_FILELIST)" ]; then \
	  echo "test: $(SUITE) needs SUITE_TOPLEVEL, SUITE_MODULES and an existing SUITE_FILELIST" \
	    | tee $(SUITE_DIR)/sim.log; \
	  echo 2 >$(SUITE_DIR)/exit_status; \
	else \
	  echo "test $(SUITE) on $(SIM), seed $(SEED)"; \
	  status=0; start=$$(date +%s); \
	  $(call cocotb_env,$(subst $(space),$(comma),$(strip $(SUITE_MODULES))),$(SUITE_DIR)) \
	    timeout $(TEST_TIMEOUT) $(call sim_script_$(SIM),$(SUITE_DIR)) >$(SUITE_DIR)/sim.log 2>&1 \
	    || status=$$?; \
	  echo $$status >$(SUITE_DIR)/exit_status; \
	  echo $$(( $$(date +%s) - start )) >$(SUITE_DIR)/wall_s; \
	fi
endif
endif

# Verilator runs from the repository root like the simulator. Every shard of a suite, and every
# suite with the same top, file list and options, shares one model under build/test-verilator/models,
# built under a lock by the first shard and found up to date by Verilator for the others.
VERILATOR_COCOTB_LIB = $$(cocotb-config --lib-dir)
VERILATOR_OPTIONS = $(if $(SUITE_RANDOM_INIT),--x-assign unique --x-initial unique) \
  $(addprefix -D,$(SUITE_DEFINES)) $(addprefix -G,$(SUITE_PARAMS)) $(VERILATOR_EXTRA) \
  -f $(SUITE_FILELIST) --top-module $(SUITE_TOPLEVEL)
sim_script_verilator = sh -c 'model=$(TEST_DIR)/models/$$(echo "$(strip $(VERILATOR_OPTIONS))" | \
  md5sum | cut -c1-16) && mkdir -p $$model && \
  flock $$model.lock verilator --cc --exe --build -j 2 -Wno-fatal --assert \
  -Mdir $$model --vpi --public-flat-rw --prefix Vtop -o Vtop --timescale 1ns/1ps \
  -LDFLAGS "-Wl,-rpath,$(VERILATOR_COCOTB_LIB) -L$(VERILATOR_COCOTB_LIB) -lcocotbvpi_verilator" \
  $(VERILATOR_OPTIONS) $$(cocotb-config --share)/lib/verilator/verilator.cpp && \
  $$model/Vtop +verilator+seed+$(SEED) \
  $(if $(SUITE_RANDOM_INIT),+verilator+rand+reset+2) $(call verilator_run_options,$(1))'

# protocol models, outside CI

RUMUR_MODELS := $(wildcard dv/rumur/*.m)
RUMUR_TIMEOUT ?= 900

# constants that take back one rule of a model, each of which must give a counterexample
RUMUR_VARIANTS := soft_pool:DROP_ON_EVERY_COMMIT soft_pool:HAND_BACK_BEFORE_CANCEL \
  soft_pool:SUSPENDED_ELIGIBLE soft_pool:DRAIN_HOLDS_HOST soft_pool:SUSPENDED_HOST_ELIGIBLE \
  soft_pool:HOST_CANCELS_KEPT_LOAD \
  soft_pipeline:PENDING_AT_FIRST_BEAT soft_pipeline:STALE_WINNER \
  soft_pipeline:DISPATCH_PENDING_ONE_CYCLE soft_pipeline:RETURN_BEFORE_CANCEL \
  soft_pipeline:CHOICE_BY_POOL_CREDIT soft_pipeline:FIRST_HOST_ITERATION_FREE \
  soft_pipeline:LOADING_BACKGROUND_RUNNABLE soft_pipeline:PROTECT_ONE_ABOVE_HALF \
  soft_pipeline:MASK_KEEPS_PROTECTION

model:
	@command -v rumur >/dev/null || apt-get install -y -q rumur </dev/null || \
	  { echo "model: rumur is not installed and apt could not install it"; exit 1; }
	@test -n "$(RUMUR_MODELS)" || { echo "model: no models in dv/rumur"; exit 1; }
	@mkdir -p $(BUILD)/rumur
	@failed=; \
	for model in $(RUMUR_MODELS); do \
	  dv/rumur/run_model.sh $$model $(BUILD)/rumur $(RUMUR_TIMEOUT) || failed="$$failed $$model"; \
	done; \
	for variant in $(RUMUR_VARIANTS); do \
	  dv/rumur/run_model.sh dv/rumur/$${variant%%:*}.m $(BUILD)/rumur $(RUMUR_TIMEOUT) \
	    $${variant#*:} || failed="$$failed $$variant"; \
	done; \
	if [ -n "$$failed" ]; then echo "model failed:$$failed"; exit 1; fi; \
	echo "model passed"

# mutants of the units whose own tests pass, run on copies of the tree

MUTANT_JOBS ?= $(shell nproc)
MUTANT_ROWS ?=

# The rows take job slots from make's job server, as the proofs do, so that they fill the slots
# that the last shards of the suites leave free and never run beside them beyond -j.
mutants:
	+@$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv \
	  --joined dv/mutants/joined.txt --known dv/mutants/known_survivors.txt \
	  --build $(BUILD)/mutants --jobs $(MUTANT_JOBS) --timeout $(TEST_TIMEOUT) \
	  $(if $(MUTANT_ROWS),--only $(MUTANT_ROWS))

# equivalence proofs of surviving mutants, outside CI
MUTANT_PROOFS := $(wildcard dv/mutants/equivalence/*.eqy)

mutant-equivalence:
	@test -n "$(MUTANT_PROOFS)" || { echo "mutant-equivalence: no proofs"; exit 1; }
	@rm -rf $(BUILD)/equivalence && mkdir -p $(BUILD)/equivalence
	@cp dv/mutants/equivalence/* $(BUILD)/equivalence/
	@failed=; for proof in $(notdir $(MUTANT_PROOFS)); do \
	  (cd $(BUILD)/equivalence && timeout 300 eqy -f $$proof >$${proof%.eqy}.log 2>&1) || \
	    failed="$$failed $$proof"; \
	done; \
	if [ -n "$$failed" ]; then echo "mutant-equivalence failed:$$failed"; exit 1; fi; \
	echo "mutant-equivalence passed"

# model runs behind the figures of the model results, outside CI

hard-sweeps:
	$(PYTHON) dv/model/runs/hard_sweeps.py --codewords 1000 --sweep-limit 12

soft-vs-bp:
	$(PYTHON) dv/model/runs/soft_vs_bp.py --codewords 2000

parity-rebuild:
	$(PYTHON) dv/model/runs/parity_rebuild.py --profile dv/tests/cases/profiles/z128.json \
	  --trials 300 --rber 0.016

# checks of the reference model itself
model-tests:
	@mkdir -p $(BUILD)/model
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model/tests --junitxml=$(BUILD)/model/tests.xml

# formal proofs of dv/formal, each by induction; a proof that ends in anything but a pass fails
FORMAL_PROOFS := $(wildcard dv/formal/*.sby)
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 1800

.PHONY: formal

formal:
	+@dv/formal/run_formal.sh $(BUILD) $(FORMAL_JOBS) $(FORMAL_TIMEOUT) $(FORMAL_PROOFS)

# layout of each unit from syn/pnr/<unit>, outside CI

PNR_UNITS := kyl_llr_gen kyl_hard_core kyl_soft_core kyl_sched kyl_job_table kyl_recovery \
  kyl_sense_buf kyl_ingest kyl_post_check kyl_hard_loader kyl_out_arb kyl_profile_store kyl_dma \
  kyl_cpl kyl_regs kyl_cfg_mgr kyl_track kyl_parity
export PNR_MACRO_LEF_DIR := $(BUILD)/pnr/macro_lef
# a unit without a file list of its own is synthesized from the top's, as the equivalence check does
PNR_FILELIST = $(if $(wildcard rtl/$(PNR_UNIT).f),rtl/$(PNR_UNIT).f,rtl/kyl_top.f)
PNR_MACRO_LEFS = $(PYTHON) syn/pnr/macro_lef.py --out $(PNR_MACRO_LEF_DIR) \
  $$FLOW_HOME/platforms/asap7/lef/fake*.lef >/dev/null

.PHONY: pnr pnr-unit pnr-run

pnr:
	@failed=; for unit in $(if $(UNIT),$(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi; \
	echo "pnr passed"

pnr-unit:
	@test -f syn/pnr/$(PNR_UNIT)/config.mk || \
	  { echo "pnr: $(PNR_UNIT) needs syn/pnr/$(PNR_UNIT)/config.mk"; exit 1; }
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@$(PNR_MACRO_LEFS)
	@mkdir -p $(BUILD)/pnr
	/usr/bin/time -v -o $(BUILD)/pnr/$(PNR_UNIT).time $(MAKE) --no-print-directory pnr-run
	$(PYTHON) syn/pnr/check_reports.py --unit $(PNR_UNIT) --flow $(BUILD)/pnr/$(PNR_UNIT) \
	  --time $(BUILD)/pnr/$(PNR_UNIT).time

# synthesis and layout of one unit, timed as a whole by pnr-unit
.PHONY: pnr-run
pnr-run:
	$(call pnr_command,$(PNR_UNIT),$(PNR_FILELIST),$(BUILD)/pnr/$(PNR_UNIT),$(BUILD)/synth/$(PNR_UNIT),syn/pnr/$(PNR_UNIT)/config.mk)

# every signal between two laid-out units against one period, and registered on one side at least,
# from their port figures
.PHONY: pnr-boundaries
pnr-boundaries:
	$(PYTHON) syn/pnr/boundaries.py --top rtl/kyl_top.sv --flow $(BUILD)/pnr --period 2500 \
	  --uncertainty 50 --budget 500 \
	  --out $(BUILD)/pnr/boundaries.txt

# the layout configs and SDCs parse, checked with lint
lint: pnr-parse

.PHONY: pnr-parse
pnr-parse:
	@rm -rf $(BUILD)/pnr-parse && mkdir -p $(BUILD)/pnr-parse
	@test -n "$$FLOW_HOME" || { echo "pnr-parse: FLOW_HOME is not set"; exit 1; }
	@$(PNR_MACRO_LEFS)
	@failed=; for unit in $(PNR_UNITS); do \
	  $(call pnr_parse_command,syn/pnr/$$unit/config.mk,$(BUILD)/pnr-parse/$$unit) \
	    >$(BUILD)/pnr-parse/$$unit.log 2>&1 && grep -q '^parse check passed' $(BUILD)/pnr-parse/$$unit.log || \
	    { cat $(BUILD)/pnr-parse/$$unit.log; failed="$$failed $$unit"; }; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr-parse failed:$$failed"; exit 1; fi; \
	echo "pnr-parse passed"

# line and branch coverage, outside CI
# This is the Verilator run of every suite, into its own folder and models. Each simulation writes
# its coverage beside its results.xml, and the merged data is judged per unit with the exclusions
# and cover points of dv/coverage.

COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_OPTIONS := --coverage-line
COVERAGE_SUITES ?= $(TEST_SUITES)

verilator_run_options = $(if $(KYL_COVERAGE),+verilator+coverage+file+$(1)/coverage.dat)

# the cover point recorder of dv/tests/common, for every suite
ifdef SUITE
SUITE_PATH := $(SUITE_PATH):$(ROOT)/dv/tests/common
endif

.PHONY: coverage coverage-report

coverage:
	@mkdir -p $(COVERAGE_DIR)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k test SIM=verilator SUITES='$(COVERAGE_SUITES)' \
	  TEST_DIR=$(COVERAGE_DIR) VERILATOR_EXTRA='$(COVERAGE_OPTIONS)' KYL_COVERAGE=1 || status=$$?; \
	echo "coverage: suites took $$(( $$(date +%s) - start )) s, make test status $$status"; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	echo "coverage: $$(( $$(date +%s) - start )) s wall"; \
	exit $$status

coverage-report:
	@rm -rf $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotated
	@files=$$(find $(COVERAGE_DIR) -path $(COVERAGE_DIR)/models -prune -o -name coverage.dat -print | sort); \
	test -n "$$files" || { echo "coverage: no coverage data under $(COVERAGE_DIR)"; exit 1; }; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $$files >$(COVERAGE_DIR)/merge.log 2>&1 || \
	  { cat $(COVERAGE_DIR)/merge.log; echo "coverage: merge failed"; exit 1; }; \
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-all \
	  $(COVERAGE_DIR)/merged.dat >$(COVERAGE_DIR)/annotate.log 2>&1 || \
	  { cat $(COVERAGE_DIR)/annotate.log; echo "coverage: annotation failed"; exit 1; }
	@$(PYTHON) dv/coverage/coverage_table.py --data $(COVERAGE_DIR)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --results $(COVERAGE_DIR) \
	  --cover-points dv/coverage/cover_points.txt --suites '$(COVERAGE_SUITES)' \
	  --out $(COVERAGE_DIR)/coverage.rst

# equivalence of the units of kyl_top and gate-level simulation, outside CI

# the units are the module instances of the top, named u_<unit> or given parameters
UNIT_INSTANCE := s/^[[:space:]]+(kyl_[a-z0-9_]+)[[:space:]]+(\#[(]|u_[a-z0-9_]+[[:space:]]*[(]).*/\1/p
EQUIV_UNITS := $(shell sed -nE '$(UNIT_INSTANCE)' rtl/kyl_top.sv)
EQUIV_FILELIST := rtl/kyl_top.f
# a laid-out unit that is not yet an instance of kyl_top is read from its own file list
equiv_filelist = $(if $(filter $(1),$(EQUIV_UNITS)),$(EQUIV_FILELIST),rtl/$(1).f)
EQUIV_DIR := $(BUILD)/equiv
EQUIV_JOBS ?= 2
ROUTED_DIR ?= $(BUILD)/pnr
ROUTED_UNITS ?= $(or $(PNR_UNITS),$(EQUIV_UNITS))

# a lock file shared with other whole-block jobs, where the machine has one
TOP_LOCK ?=
with_top_lock = $(if $(TOP_LOCK),flock $(TOP_LOCK))

GATE_DIR := $(BUILD)/gate
GATE_TOP_TESTS := test_top_reset_known test_top_basic test_top_soft
GATE_TOP_FILTER := ^test_top_reset_known\.|^test_top_basic\.|^test_top_soft\.test_soft_decodes_per_profile
GATE_SOFT_FILTER := ^test_soft_core\.test_error_free_every_z
GATE_SOFT_NETLIST ?= $(or $(ROUTED_NETLIST_kyl_soft_core),$(call \
  routed_netlist,$(ROUTED_DIR)/kyl_soft_core,kyl_soft_core))
GATE_TIMEOUT ?= 172800

.PHONY: equiv equiv-routed gate-netlist gate-sim gate-sim-top gate-sim-soft gate-sim-soft-run

# $(1) units, $(2) result folder, $(3) target name
define equiv_table
	@table=$(2)/summary.txt; failed=; \
	printf '%-18s %-12s %-22s %9s %10s %10s %9s  %s\n' unit netlist outcome cells synthesis check \
	  peak_MB x_defaults >$$table; \
	for unit in $(1); do \
	  result=$(2)/$$unit/result.txt; \
	  if [ -f $$result ]; then \
	    awk -v unit=$$unit '{ value[$$1] = substr($$0, length($$1) + 2) } END { \
	      peak = value["check_peak_kb"] == "-" ? "-" : int(value["check_peak_kb"] / 1024); \
	      printf "%-18s %-12s %-22s %9s %10s %10s %9s  %s\n", unit, value["netlist"], \
	        value["outcome"], value["cells"], value["synth_wall"], value["check_wall"], peak, \
	        value["x_defaults"] }' \
	      $$result >>$$table; \
	    grep -qx 'outcome equivalent' $$result || failed="$$failed $$unit"; \
	  else \
	    printf '%-18s %s\n' $$unit 'did not run' >>$$table; failed="$$failed $$unit"; \
	  fi; \
	done; \
	cat $$table; \
	if [ -n "$$failed" ]; then echo "$(3) failed:$$failed"; exit 1; fi; \
	echo "$(3) passed"
endef

equiv:
	@mkdir -p $(EQUIV_DIR)
	-@$(MAKE) --no-print-directory -k -j$(EQUIV_JOBS) \
	  $(addprefix equiv-unit-,$(if $(UNIT),$(UNIT),$(EQUIV_UNITS)))
	$(call equiv_table,$(if $(UNIT),$(UNIT),$(EQUIV_UNITS)),$(EQUIV_DIR),equiv)

equiv-unit-%:
	@$(call equiv_command,$*,$(call equiv_filelist,$*),$(EQUIV_DIR)/$*)

equiv-routed:
	@mkdir -p $(EQUIV_DIR)-routed
	-@$(MAKE) --no-print-directory -k -j$(EQUIV_JOBS) \
	  $(addprefix equiv-routed-unit-,$(if $(UNIT),$(UNIT),$(ROUTED_UNITS)))
	$(call equiv_table,$(if $(UNIT),$(UNIT),$(ROUTED_UNITS)),$(EQUIV_DIR)-routed,equiv-routed)

# ROUTED_NETLIST_<unit> names a routed netlist kept elsewhere
equiv-routed-unit-%:
	@$(call equiv_command,$*,$(call equiv_filelist,$*),$(EQUIV_DIR)-routed/$*,$(or $(ROUTED_NETLIST_$*),$(call \
	  routed_netlist,$(ROUTED_DIR)/$*,$*)),$(EQUIV_DIR)/$*/in/stages)

# the whole block's netlist, rebuilt when its RTL changes
gate-netlist: $(GATE_DIR)/kyl_top/kyl_top.v

$(GATE_DIR)/kyl_top/kyl_top.v: $(shell grep -v '^#' rtl/kyl_top.f) rtl/kyl_top.f syn/constraints.sdc
	$(with_top_lock) $(call netlist_command,kyl_top,rtl/kyl_top.f,$(GATE_DIR)/kyl_top)

# $(1) file list to write, $(2) netlist
define gate_filelist
	@mkdir -p $(dir $(1))
	@printf '%s\n' $(abspath $(MACRO_MODEL_FILES)) $(GATE_CELL_MODELS) $(2) >$(1)
endef

# A netlist keeps no inner names, so the top bench is told of the soft pool by KYL_SOFT_POOL
# rather than finding it by the job table's soft_eligible. The modules run one after another,
# one simulation each, to hold one copy of the netlist in memory.
gate-sim-top: $(GATE_DIR)/kyl_top/kyl_top.v
	$(call gate_filelist,$(GATE_DIR)/kyl_top.f,$(GATE_DIR)/kyl_top/kyl_top.v)
	@rm -rf $(GATE_DIR)/top
	KYL_SOFT_POOL=1 $(with_top_lock) /usr/bin/time -v -o $(GATE_DIR)/top.time \
	  $(MAKE) --no-print-directory -j1 run-suite SUITE=top SIM=netlist \
	  SUITE_FILELIST=$(GATE_DIR)/kyl_top.f SUITE_MODULES='$(GATE_TOP_TESTS)' TEST_DIR=$(GATE_DIR) \
	  TEST_FILTER='$(GATE_TOP_FILTER)' TEST_TIMEOUT=$(GATE_TIMEOUT)
	@sed -nE 's/.*(Elapsed \(wall clock\)|Maximum resident).*: /&/p' $(GATE_DIR)/top.time

gate-sim-soft:
	@rm -rf $(GATE_DIR)/soft_core && mkdir -p $(GATE_DIR)/soft_core
	@if [ ! -f "$(GATE_SOFT_NETLIST)" ]; then \
	  echo "gate-sim: no routed netlist of kyl_soft_core at $(GATE_SOFT_NETLIST)" \
	    | tee $(GATE_DIR)/soft_core/sim.log; \
	  echo 2 >$(GATE_DIR)/soft_core/exit_status; \
	else \
	  $(MAKE) --no-print-directory gate-sim-soft-run; \
	fi

gate-sim-soft-run:
	$(call gate_filelist,$(GATE_DIR)/kyl_soft_core.f,$(abspath $(GATE_SOFT_NETLIST)))
	/usr/bin/time -v -o $(GATE_DIR)/soft_core.time \
	  $(MAKE) --no-print-directory run-suite SUITE=soft_core SIM=netlist SUITE_SHARDED= \
	  SUITE_FILELIST=$(GATE_DIR)/kyl_soft_core.f SUITE_MODULES=test_soft_core TEST_DIR=$(GATE_DIR) \
	  TEST_FILTER='$(GATE_SOFT_FILTER)' TEST_TIMEOUT=$(GATE_TIMEOUT)

gate-sim:
	-@$(MAKE) --no-print-directory gate-sim-top
	-@$(MAKE) --no-print-directory gate-sim-soft
	@$(PYTHON) dv/tests/check_results.py --results $(GATE_DIR) \
	  $(addprefix --known-failures ,dv/tests/known_failures.txt \
	    $(wildcard dv/tests/known_failures.netlist.txt)) --filtered top soft_core
