SIM_DEFAULT := poppy

SYNTH_TOOL := gatesyn
SIM_TOOL := poppy

COCOTB_VPI_ICARUS = $(shell cocotb-config --lib-name-path vpi icarus)

# cocotb run: compile and simulate at once from the repository root
# a first assertion error ends the run, so the cocotb test in flight records it as failed
define sim_script_poppy
$(SIM_TOOL) sim --timescale 1ns/1ps -vpi $(COCOTB_VPI_ICARUS) --seed $(SEED) \
  --stop-after-errors 1 \
  $(if $(SUITE_RANDOM_INIT),--two-state=random:$(SEED) --two-state-module $(SUITE_RANDOM_INIT)) \
  $(addprefix -D,$(SUITE_DEFINES)) $(addprefix -G,$(SUITE_PARAMS)) \
  -f $(SUITE_FILELIST) --top $(SUITE_TOPLEVEL)
endef

# structural check of a build: latches, loops, undriven and multiply driven nets
# $(1) top, $(2) file list
define elab_command
$(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODEL_FILES)) $(addprefix --blackbox ,$(MACRO_NAMES)) -f $(2)
endef

# one unit at the slow corner: $(1) top, $(2) file list, $(3) output folder
define synth_command
tools/synth.sh $(1) $(2) $(3)
endef

# layout of one unit under the stock flow, from the netlist of synth.sh
# $(1) unit, $(2) file list, $(3) layout folder, $(4) synthesis folder, $(5) config.mk
LAYOUT_TOOL := laypnr
PNR_CORES ?= 3
PNR_RESULTS = $(3)/results/asap7/$(1)/base

# The macro placer lets neighbouring macros share one halo unless told otherwise, which leaves
# 2 um channels between macros whose pin edges, with a pin on every third track, may face each
# other. Each macro gets its halo in full to leave the router more room there.
PNR_MACRO_ARGS = RTLMP_ARGS='-halo_width $$(word 1,$$(MACRO_PLACE_HALO)) \
  -halo_height $$(word 2,$$(MACRO_PLACE_HALO)) -use_full_halo'

# estimates that foretell the final extraction, read in place of the platform's setRC.tcl
PNR_PARASITICS = LAYER_PARASITICS_FILE=$(abspath tools/pnr_parasitics.tcl)

define pnr_command
tools/synth.sh $(1) $(2) $(4) && \
rm -rf $(3) && mkdir -p $(PNR_RESULTS) && \
cp $(4)/$(1).v $(PNR_RESULTS)/1_2_yosys.v && \
cp $(dir $(5))constraint.sdc $(PNR_RESULTS)/1_2_yosys.sdc && \
$(MAKE) --no-print-directory -C $(3) -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(abspath $(5)) \
  WORK_HOME=$(abspath $(3)) OPENROAD_EXE=$$(command -v $(LAYOUT_TOOL)) SYNTH_NETLIST_FILES=$(abspath $(4)/$(1).v) \
  NUM_CORES=$(PNR_CORES) $(PNR_MACRO_ARGS) $(PNR_PARASITICS) -o $(abspath $(PNR_RESULTS))/1_2_yosys.v \
  -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc finish
endef

# config and SDC of one layout read by the router against a stand-in netlist, in seconds
# $(1) config.mk, $(2) scratch folder
define pnr_parse_command
$(MAKE) --no-print-directory -s -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(abspath $(2)) OPENROAD_EXE=$$(command -v $(LAYOUT_TOOL)) NUM_CORES=1 \
  RUN_SCRIPT=$(ROOT)/syn/pnr/parse_check.tcl run
endef

# equivalence of one unit with its RTL, the synthesized netlist unless a routed one is given
# $(1) unit, $(2) file list, $(3) output folder, $(4) routed netlist, $(5) stages as hints
define equiv_command
tools/equiv.sh $(1) $(2) $(3) $(4) $(5)
endef

# netlist of a unit for the simulator: $(1) unit, $(2) file list, $(3) output folder
define netlist_command
tools/netlist.sh $(1) $(2) $(3)
endef

# where the router leaves the netlist of a unit laid out under $(1)
routed_netlist = $(1)/results/asap7/$(2)/base/6_final.v

# cell models of the platform for a netlist in the simulator; empty.v gives the fill and tap
# cells of a routed netlist
GATE_CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# a netlist from unknown values: four states throughout and no cell timing
GATE_THREADS ?= 1
define sim_script_netlist
$(SIM_TOOL) sim --timescale 1ns/1ps -vpi $(COCOTB_VPI_ICARUS) --seed $(SEED) \
  --stop-after-errors 1 -nospecify --threads $(GATE_THREADS) \
  -f $(SUITE_FILELIST) --top $(SUITE_TOPLEVEL)
endef
