# Simulator, synthesis and layout bindings

SIMULATOR := poppy
SYNTHESIS := gatesyn
ROUTER    := laypnr
EQUIV     := eqcheck

# Cap build threads on shared hosts
SIM_THREADS := 2

# cocotb reaches the simulator through its Icarus VPI library
SIM_VPI = $(shell cocotb-config --lib-name-path vpi icarus)

# One cocotb bench on the simulator
# $(1) top, $(2) sources and file lists, $(3) parameters, $(4) defines,
# $(5) plusargs, $(6) random start seed, $(7) module started at random
sim_cocotb = $(SIMULATOR) sim $(2) --top $(1) \
  $(addprefix -G ,$(3)) $(addprefix -D ,$(4)) $(5) \
  --timescale 1ns/1ps --build-threads $(SIM_THREADS) -vpi $(SIM_VPI) \
  $(if $(6),--two-state=random:$(6) --two-state-module $(7))

# Synthesis lint of a whole design
# Latches, loops, undriven and multiply driven nets are refused outside the clock gate
# $(1) file list, $(2) top
synth_lint = $(SYNTHESIS) lint --top $(2) --rules chip --no-latches \
  --blackbox bw_clock_gate -f $(1)

# Report missing tools as a failure
tool_check = command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) is not on PATH"; exit 1; }

# Full-size synthesis and its report check
# $(1) top, $(2) file list, $(3) SDC, $(4) report folder; the check takes the unit as $(3)
SYNTH_THREADS ?= 4
synth_run = $(SYNTHESIS) tools/synth.tcl $(1) $(2) $(3) $(4) $(SYNTH_THREADS)
synth_check = $(PYTHON) tools/synth_report.py $(1) --sdc $(2) $(if $(3),--unit $(3))

# Unit-by-unit synthesis of the block, then the joined netlist timed alone
# $(1) folder, $(2) file list, $(3) unit SDC, $(4) block SDC, $(5) units, $(6) units reused,
# $(7) pieces of the join, $(8) units that the pieces hold as interface netlists
# SYNTH_PEAKS are the expected peaks in GB that the steps are scheduled by, SYNTH_BUDGET the
# GB that running steps may expect together and SYNTH_LIMIT the GB at which a step is stopped.
SYNTH_JOBS    ?= 3
SYNTH_BUDGET  ?= 14
SYNTH_LIMIT   ?= 16
SYNTH_PEAKS   ?= bw_agg=5 bw_comb=10 bw_gather=3 bw_edge=2 bw_pipe=2 bw_post=2 bw_cmd=1 \
  bw_rob=0.5 bw_marb=0.5 bw_mpu=0.5 top=0.5 piece0=11.5 piece1=6
# The interface netlists take the pin directions and clocked cells from the libraries that
# synth_setup.tcl reads
SYNTH_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIB_FILES = $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz) $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,fakeram7_256x256 \
  fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64))
synth_units = $(PYTHON) tools/synth_units.py --out $(1) \
  --unit-command "$(SYNTHESIS) tools/synth.tcl {top} $(2) $(3) {dir} {threads}" \
  --top-command "$(SYNTHESIS) tools/synth.tcl bw_gnn $(2) $(4) {dir} {threads} {boxes}" \
  --join-command "$(SYNTHESIS) tools/join.tcl bw_gnn $(4) {dir} {threads} {netlists}" \
  --estimates "$(SYNTH_PEAKS)" --budget $(SYNTH_BUDGET) --limit $(SYNTH_LIMIT) \
  --interface-command "$(PYTHON) tools/interface.py {netlist} {output} $(addprefix --lib ,$(SYNTH_LIB_FILES)) \
  --skip clk --skip rst_n" --interface "$(8)" \
  --jobs $(SYNTH_JOBS) --threads $(SYNTH_THREADS) --reuse "$(6)" --pieces "$(7)" $(5)
synth_join_check = $(PYTHON) tools/synth_report.py $(1) --sdc $(2) --joined "$(3)" --reused "$(4)"

# Gate netlists run on the cell models without their timing
SIM_NETLIST_OPTIONS := -nospecify

# Unit synthesis, layout and equivalence for make pnr
# $(1) unit, $(2) file list or folder, $(3) SDC or netlist, $(4) output folder
PNR_CORES  ?= 2
ROUTER_EXE  = $(shell command -v $(ROUTER))
pnr_synth   = $(SYNTHESIS) tools/unit_synth.tcl $(1) $(2) $(3) $(4) $(PNR_CORES)
pnr_make    = $(MAKE) --no-print-directory -f $$FLOW_HOME/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk \
  UNIT=$(1) PNR_BUILD=$(CURDIR)/$(BUILD)/pnr PNR_HOME=$(CURDIR)/pnr WORK_HOME=$(CURDIR)/$(2) \
  OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(PNR_CORES)
pnr_flow    = $(call pnr_make,$(1),$(2)) finish
pnr_signoff = $(call pnr_make,$(1),$(2)) run RUN_SCRIPT=$(CURDIR)/pnr/signoff.tcl RUN_LOG_NAME_STEM=signoff
# PNR_EQUIV_WALL and PNR_EQUIV_RSS are the proof budgets in seconds and GB, and the proof
# runs on PNR_CORES threads
PNR_EQUIV_WALL ?= 1800
PNR_EQUIV_RSS  ?= 12
pnr_equiv   = tools/pnr_equiv.sh $(1) $(2) $(3) $(4) $(PNR_EQUIV_WALL) $(PNR_EQUIV_RSS) $(PNR_CORES)

# Block synthesis for the top-level netlist test
# $(1) top, $(2) file list, $(3) SDC, $(4) output folder, $(5) modules left as black boxes
top_synth   = $(SYNTHESIS) tools/top_synth.tcl $(1) $(2) $(3) $(4) $(PNR_CORES) $(5)
