# Butwal-GNN build and checks

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c
PYTHON      ?= python3
BUILD       := build

# Shipped builds as file-list:top, the second with the RAMs on PDK macros
SHIPPED_BUILDS := rtl/bw_gnn.f:bw_gnn syn/bw_gnn_macros.f:bw_gnn syn/bw_gnn_reduced.f:bw_gnn
ELAB_BUILDS    := rtl/bw_gnn.f:bw_gnn

# Wall-clock limit of one bench, in seconds, times a scale that leaves room for a loaded
# machine. The limit only guards against a hung simulator; tests stop on their own cycle
# watchdogs.
BENCH_TIMEOUT := 600
TIMEOUT_SCALE := 3

include tools/tools.mk
include dv/benches.mk
include dv/netlist/netlist.mk

VERILATOR_LINT := verilator --lint-only -Wall +incdir+rtl lint/verilator.vlt
SLANG_LINT     := slang -f lint/slang.f +incdir+rtl

COCOTB_MAKEFILES = $(shell cocotb-config --makefiles)
GPI_USERS        = $(shell cocotb-config --libpython);$(shell $(PYTHON) -m cocotb_tools.config --pygpi-entry-point)

bench_sources   = +incdir+rtl $(foreach f,$(1),$(if $(filter %.f,$(f)),-f $(f),$(f)))
bench_env       = COCOTB_TEST_MODULES=$($(1)_MODULE) COCOTB_TOPLEVEL=$($(1)_TOP) \
                  COCOTB_RANDOM_SEED=1 PYTHONPATH=$(CURDIR)/$($(1)_DIR):$(CURDIR)/dv \
                  COCOTB_RESULTS_FILE=$(CURDIR)/$(2)/results.xml $(call test_filter,$(1))
known_failures  = $(foreach b,$(1),$(foreach t,$($(b)_KNOWN_FAIL),--known $(b)$(2).$(t)))
expected_tests  = $(foreach b,$(1),$(foreach t,$($(b)_TESTS),--expect $(b)$(2).$(t)))

# A bench runs only the tests of its _TESTS list, or all but those of its _SKIP_TESTS list.
# A COCOTB_TEST_FILTER set by the caller replaces both, so one test of any bench can be run.
space          := $(subst ,, )
test_alternation = $(subst $(space),|,$(strip $(1)))
test_filter    = $(if $(COCOTB_TEST_FILTER),,$(call bench_filter,$(1)))
bench_filter   = $(if $($(1)_TESTS),COCOTB_TEST_FILTER='\.($(call test_alternation,$($(1)_TESTS)))$$',$(if \
                 $($(1)_SKIP_TESTS),COCOTB_TEST_FILTER='^(?!.*\.($(call test_alternation,$($(1)_SKIP_TESTS)))$$)'))

.PHONY: all lint test test-long test-simulator elab model coverage coverage-report formal mutants synth pnr clean FORCE

all: lint test elab

# Lint
lint:
	@$(call tool_check,verilator)
	@$(call tool_check,slang)
	@for build in $(SHIPPED_BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  test -f $$list || { echo "lint: file list $$list is missing"; exit 1; }; \
	  echo "lint: verilator -Wall on $$list, top $$top"; \
	  $(VERILATOR_LINT) -f $$list --top-module $$top; \
	  echo "lint: slang on $$list, top $$top"; \
	  $(SLANG_LINT) -f $$list --top $$top; \
	done
	@echo "lint: passed"

# Tests. Every bench runs once: those of VERILATOR_BENCHES under Verilator, whose coverage
# data CI reads, and the rest on the simulator. The slowest benches start first, so that
# make -j keeps every job busy to the end.
SIM_BENCHES = $(filter-out $(VERILATOR_BENCHES),$(BENCHES))
bench_run   = $(if $(filter $(1),$(VERILATOR_BENCHES)),verilator-$(1),bench-$(1))
TEST_ORDER  = $(foreach b,$(filter $(BENCHES),$(SLOW_BENCHES)),$(call bench_run,$(b))) \
              $(addprefix bench-,$(filter-out $(SLOW_BENCHES),$(SIM_BENCHES))) \
              $(addprefix verilator-,$(filter-out $(SLOW_BENCHES),$(VERILATOR_BENCHES)))

test: $(TEST_ORDER)
	@$(PYTHON) dv/results.py \
	  $(foreach b,$(SIM_BENCHES),$(b)=$(BUILD)/$(b)) \
	  $(foreach b,$(VERILATOR_BENCHES),$(b)-verilator=$(BUILD)/$(b)-verilator) \
	  $(call known_failures,$(SIM_BENCHES),) \
	  $(call known_failures,$(VERILATOR_BENCHES),-verilator) \
	  $(call expected_tests,$(SIM_BENCHES),) \
	  $(call expected_tests,$(VERILATOR_BENCHES),-verilator)

# Tests taken out of make test for time (long_part in dv/benches.mk), outside CI
test-long: $(addprefix bench-,$(LONG_BENCHES))
	@$(PYTHON) dv/results.py $(foreach b,$(LONG_BENCHES),$(b)=$(BUILD)/$(b)) \
	  $(call known_failures,$(LONG_BENCHES),) $(call expected_tests,$(LONG_BENCHES),)

# The benches that make test runs under Verilator, on the simulator instead, outside CI
test-simulator: $(addprefix bench-,$(VERILATOR_BENCHES))
	@$(PYTHON) dv/results.py \
	  $(foreach b,$(VERILATOR_BENCHES),$(b)=$(BUILD)/$(b)) \
	  $(call known_failures,$(VERILATOR_BENCHES),) \
	  $(call expected_tests,$(VERILATOR_BENCHES),)

# Run one bench on the simulator and keep its exit status in sim.rc
bench-%: FORCE
	@test -n "$($*_TOP)" || { echo "test: bench $* is not registered in dv/benches.mk"; exit 1; }
	@rm -rf $(BUILD)/$* && mkdir -p $(BUILD)/$*
	@echo "test: $* ($($*_TOP), $($*_MODULE)) on the simulator"
	@echo '$(strip $(call sim_cocotb,$($*_TOP),$(call bench_sources,$($*_FILES)),$($*_PARAMS),$($*_DEFINES),$($*_PLUSARGS),$($*_RANDOM),$(or $($*_RANDOM_MODULE),$($*_TOP))))' > $(BUILD)/$*/sim.cmd
	@start=$$(date +%s); rc=0; \
	$(call bench_env,$*,$(BUILD)/$*) PYGPI_PYTHON_BIN=$$(command -v $(PYTHON)) GPI_USERS="$(GPI_USERS)" \
	timeout $$(( $(or $($*_TIMEOUT),$(BENCH_TIMEOUT)) * $(TIMEOUT_SCALE) )) \
	  $(call sim_cocotb,$($*_TOP),$(call bench_sources,$($*_FILES)),$($*_PARAMS),$($*_DEFINES),$($*_PLUSARGS),$($*_RANDOM),$(or $($*_RANDOM_MODULE),$($*_TOP))) \
	  > $(BUILD)/$*/sim.log 2>&1 || rc=$$?; \
	echo $$rc > $(BUILD)/$*/sim.rc; \
	echo "test: $* finished with status $$rc in $$(( $$(date +%s) - start )) s, log in $(BUILD)/$*/sim.log"

# Run one bench under Verilator with assertions and random initial values. cocotb's own
# results check is replaced by a check that the file exists, so the status reports only a
# build or run fault and dv/results.py counts the tests, as on the simulator. Benches with
# the same _VERILATOR_BUILD share one model. The first of them to take the model's lock
# builds it, and the others wait for the lock and then run beside each other.
VERILATOR_JOBS     := 2
VERILATOR_COVERAGE := --coverage-line

VERILATOR_DEPS     = $(wildcard rtl/*.v rtl/*.vh rtl/*.f dv/checkers/*.sv dv/checkers/*.f syn/macros/*.v) \
                     lint/verilator.vlt

verilator_model = $(if $($(1)_VERILATOR_BUILD),$(BUILD)/model-$($(1)_VERILATOR_BUILD),$(BUILD)/$(1)-verilator/sim_build)

# cocotb's make call for bench $(1), then the target. cocotb's makefile puts a test filter
# into a command line unquoted, so the filter of a bench reaches the model through its own
# variable instead. A bench's _VERILATOR_ARGS go to Verilator and its _VERILATOR_MAKE_ARGS
# to the model's makefile.
verilator_make = env COMPILE_ARGS="+incdir+rtl $(CURDIR)/lint/verilator.vlt --assert -Wno-fatal --x-assign unique --x-initial unique \
	  $(VERILATOR_COVERAGE) $($(1)_VERILATOR_ARGS) \
	  $(addprefix -G,$($(1)_PARAMS)) $(addprefix +define+,$($(1)_DEFINES)) \
	  $(filter +incdir+%,$($(1)_FILES)) $(foreach f,$(filter %.f,$($(1)_FILES)),-f $(f))" \
	$(subst COCOTB_TEST_FILTER=,BENCH_TEST_FILTER=,$(call bench_env,$(1),$(BUILD)/$(1)-verilator)) \
	$(MAKE) --no-print-directory -f $(COCOTB_MAKEFILES)/Makefile.sim SIM=verilator TOPLEVEL_LANG=verilog \
	  $(if $(call test_filter,$(1)),SIM_CMD_PREFIX='env COCOTB_TEST_FILTER="$$$$BENCH_TEST_FILTER"') \
	  check_results='@test -f $$(COCOTB_RESULTS_FILE)' \
	  SIM_BUILD=$(CURDIR)/$(call verilator_model,$(1)) BUILD_ARGS="-j$(or $($(1)_VERILATOR_JOBS),$(VERILATOR_JOBS)) $($(1)_VERILATOR_MAKE_ARGS)" \
	  CUSTOM_COMPILE_DEPS="$(VERILATOR_DEPS)" \
	  VERILOG_SOURCES="$(filter-out %.f +incdir+%,$($(1)_FILES))" \
	  PLUSARGS="$($(1)_PLUSARGS) +verilator+rand+reset+2 +verilator+seed+$(or $($(1)_RANDOM),1) \
	    $(if $(VERILATOR_COVERAGE),+verilator+coverage+file+$(CURDIR)/$(BUILD)/$(1)-verilator/coverage.dat)"

verilator-%: FORCE
	@test -n "$($*_TOP)" || { echo "test: bench $* is not registered in dv/benches.mk"; exit 1; }
	@rm -rf $(BUILD)/$*-verilator && mkdir -p $(BUILD)/$*-verilator $(call verilator_model,$*)
	@echo "test: $* ($($*_TOP), $($*_MODULE)) under Verilator, model in $(call verilator_model,$*)"
	@start=$$(date +%s); rc=0; \
	limit=$$(( $(or $($*_VERILATOR_TIMEOUT),$(VERILATOR_TIMEOUT),$($*_TIMEOUT),$(BENCH_TIMEOUT)) * $(TIMEOUT_SCALE) )); \
	timeout $$limit flock $(call verilator_model,$*)/.lock \
	  $(call verilator_make,$*) $(CURDIR)/$(call verilator_model,$*)/Vtop \
	  > $(BUILD)/$*-verilator/build.log 2>&1 || rc=$$?; \
	test $$rc -eq 0 || echo "test: $* model build failed with status $$rc, log in $(BUILD)/$*-verilator/build.log"; \
	built=$$(date +%s); left=$$(( limit - built + start )); test $$left -gt 0 || left=1; \
	test $$rc -ne 0 || timeout $$left $(call verilator_make,$*) \
	  > $(BUILD)/$*-verilator/sim.log 2>&1 || rc=$$?; \
	echo $$rc > $(BUILD)/$*-verilator/sim.rc; \
	echo "test: $* under Verilator finished with status $$rc in $$(( $$(date +%s) - start )) s" \
	  "($$(( built - start )) s for the model), log in $(BUILD)/$*-verilator/sim.log"

# Synthesis lint of the whole design
elab:
	@$(call tool_check,$(SYNTHESIS))
	@mkdir -p $(BUILD)/elab
	@for build in $(ELAB_BUILDS); do \
	  list=$${build%%:*}; top=$${build##*:}; \
	  test -f $$list || { echo "elab: file list $$list is missing"; exit 1; }; \
	  echo "elab: synthesis lint of $$list, top $$top"; \
	  if ! $(call synth_lint,$$list,$$top) > $(BUILD)/elab/$$top.log 2>&1; then \
	    cat $(BUILD)/elab/$$top.log; echo "elab: $$top failed"; exit 1; \
	  fi; \
	done
	@echo "elab: passed"

# Line and branch coverage under Verilator, merged and summed per unit. The unit benches,
# with the parts they are split into, are the Verilator runs of make test, so CI reads their
# data with coverage-report instead of running them again. make coverage runs the unit
# benches two at a time beside the top-level benches, which run one after another on one model.
COVERAGE_UNIT_BENCHES := unit_host unit_mpu unit_marb unit_rob unit_cmd unit_edge unit_gather \
                         agg pipe comb_unit post_unit
COVERAGE_TOP_BENCHES  := top_random top top_stress top_features top_targets
COVERAGE_UNIT_RUNS     = $(foreach b,$(COVERAGE_UNIT_BENCHES),$(b) $($(b)_PARTS))
COVERAGE_TOP_RUNS      = $(foreach b,$(COVERAGE_TOP_BENCHES),$(b) $($(b)_PARTS))
COVERAGE_BENCHES       = $(COVERAGE_UNIT_RUNS) $(COVERAGE_TOP_RUNS)
COVERAGE_DIR          := $(BUILD)/coverage
COVERAGE_TARGET       := 90
COVERAGE_STRICT       :=
COVERAGE_TIMEOUT      := 3600
COVERAGE_UNIT_JOBS    := 2
COVERAGE_TOP_JOBS     := 4
COVERAGE_MAKE          = $(MAKE) --no-print-directory -k BUILD=$(BUILD)/coverage \
                         VERILATOR_TIMEOUT=$(COVERAGE_TIMEOUT)

coverage:
	@$(call tool_check,verilator_coverage)
	@mkdir -p $(BUILD)/coverage && find $(BUILD)/coverage -mindepth 1 -maxdepth 1 ! -name 'model-*' -exec rm -rf {} +
	@echo "coverage: $(COVERAGE_UNIT_RUNS) two at a time, beside $(COVERAGE_TOP_RUNS) in turn"
	@start=$$(date +%s); \
	{ $(COVERAGE_MAKE) -j1 VERILATOR_JOBS=$(COVERAGE_TOP_JOBS) $(addprefix verilator-,$(COVERAGE_TOP_RUNS)) || true; } & \
	$(COVERAGE_MAKE) -j2 VERILATOR_JOBS=$(COVERAGE_UNIT_JOBS) \
	  $(addprefix verilator-,$(COVERAGE_UNIT_RUNS)) || true; \
	wait || true; \
	echo "coverage: benches done in $$(( $$(date +%s) - start )) s"
	@$(PYTHON) dv/results.py $(foreach b,$(COVERAGE_BENCHES),$(b)-verilator=$(BUILD)/coverage/$(b)-verilator) \
	  $(call known_failures,$(COVERAGE_BENCHES),-verilator) || echo "coverage: some benches failed, see above"
	@$(MAKE) --no-print-directory coverage-report COVERAGE_DIR=$(BUILD)/coverage

# Merge and sum the coverage data of the Verilator runs in COVERAGE_DIR
coverage-report:
	@$(call tool_check,verilator_coverage)
	@for b in $(COVERAGE_BENCHES); do \
	  test -s $(COVERAGE_DIR)/$$b-verilator/coverage.dat || { echo "coverage: no data from $$b in $(COVERAGE_DIR)"; exit 1; }; \
	done
	@verilator_coverage --write $(COVERAGE_DIR)/merged.dat \
	  $(foreach b,$(COVERAGE_BENCHES),$(COVERAGE_DIR)/$(b)-verilator/coverage.dat)
	@rm -rf $(COVERAGE_DIR)/annotated
	@verilator_coverage --annotate-min 1 --annotate $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/merged.dat
	@echo "coverage: $(COVERAGE_BENCHES) together"
	@$(PYTHON) dv/coverage.py $(COVERAGE_DIR)/merged.dat --target $(COVERAGE_TARGET) \
	  $(if $(COVERAGE_STRICT),--strict) | tee $(COVERAGE_DIR)/report.txt
	@if test -n "$(COVERAGE_TOP_BENCHES)"; then \
	  echo "coverage: top-level benches alone"; \
	  verilator_coverage --write $(COVERAGE_DIR)/top.dat \
	    $(foreach b,$(COVERAGE_TOP_RUNS),$(COVERAGE_DIR)/$(b)-verilator/coverage.dat); \
	  $(PYTHON) dv/coverage.py $(COVERAGE_DIR)/top.dat --target $(COVERAGE_TARGET) \
	    | tee $(COVERAGE_DIR)/report_top.txt || true; \
	fi

# Proofs, three tasks at a time. A task that fails, is undecided or times out fails the target.
FORMAL_FILES   := $(wildcard formal/*.sby)
FORMAL_TIMEOUT := 1800
FORMAL_JOBS    := 3

formal:
	@$(call tool_check,sby)
	@test -n "$(FORMAL_FILES)" || { echo "formal: no .sby files in formal/"; exit 1; }
	@rm -rf $(BUILD)/formal && mkdir -p $(BUILD)/formal
	@tasks=""; for file in $(FORMAL_FILES); do \
	  name=$$(basename $$file .sby); \
	  list=$$(cd formal && sby --dumptasks $$name.sby) || { echo "formal: $$file is unreadable"; exit 1; }; \
	  for task in $${list:-default}; do tasks="$$tasks proof-$$name.$$task"; done; \
	done; \
	echo "formal:$$tasks"; \
	$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $$tasks || true; \
	failed=0; for target in $$tasks; do \
	  job=$${target#proof-}; dir=$(BUILD)/formal/$$job; \
	  status=$$(cut -d' ' -f1 $$dir/status 2>/dev/null || echo ERROR); \
	  test -f $$dir.timeout && status=TIMEOUT; \
	  mode=$$(sed -n 's/^mode //p' $$dir/config.sby 2>/dev/null); \
	  depth=$$(sed -n 's/^depth //p' $$dir/config.sby 2>/dev/null); \
	  case "$$mode:$$depth" in \
	    prove:) bound="unbounded proof";; \
	    prove:*) bound="induction of depth $$depth";; \
	    *) bound="$$mode bounded at depth $${depth:-20}";; \
	  esac; \
	  echo "formal: $$job, $$bound, $$status"; \
	  test "$$status" = PASS || failed=1; \
	done; \
	test $$failed -eq 0 || { echo "formal: failed"; exit 1; }; \
	echo "formal: passed"

proof-%: FORCE
	@name=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	test "$$task" = default && task=; \
	mkdir -p $(BUILD)/formal; \
	rc=0; cd formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$(BUILD)/formal/$* $$name.sby $$task \
	  > $(CURDIR)/$(BUILD)/formal/$*.log 2>&1 || rc=$$?; \
	test $$rc -ne 124 || touch $(CURDIR)/$(BUILD)/formal/$*.timeout; \
	echo "formal: $* finished with status $$rc"

# Mutants of dv/mutants/mutants.tsv, three at a time, on the units in UNITS or on all
UNITS :=

MUTANT_JOBS := 3

mutants:
	@$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(if $(UNITS),--units $(UNITS))

# Protocol models, outside CI
MODELS := $(wildcard model/*.m)

model:
	@$(call tool_check,rumur)
	@test -n "$(MODELS)" || { echo "model: no models in model/"; exit 1; }
	@mkdir -p $(BUILD)/model
	@for source in $(MODELS); do \
	  name=$$(basename $$source .m); \
	  echo "model: $$name"; \
	  rumur --threads 2 --output $(BUILD)/model/$$name.c $$source; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  status=0; timeout 300 $(BUILD)/model/$$name > $(BUILD)/model/$$name.log 2>&1 || status=$$?; \
	  grep -v -E '^\s+thread|further liveness' $(BUILD)/model/$$name.log | tail -n 8; \
	  test $$status -eq 0 || { echo "model: $$name failed with status $$status"; exit 1; }; \
	done

# Full-size synthesis on the PDK macros, timed at the slow corner. make synth synthesizes every
# unit alone with the port budgets, then joins the netlists and times the block with SYNTH_SDC.
# make synth UNIT=bw_post synthesizes and times one unit alone.
SYNTH_LIST     := syn/bw_gnn_macros.f
SYNTH_SDC      := syn/bw_gnn.sdc
SYNTH_UNIT_SDC := syn/unit.sdc
SYNTH_UNITS    := bw_mpu bw_marb bw_rob bw_cmd bw_edge bw_gather bw_agg bw_pipe bw_comb bw_post
SYNTH_DIR       = $(if $(UNIT),$(BUILD)/synth_unit/$(UNIT),$(BUILD)/synth)

# The joined netlist is timed in pieces. A piece holds the units named in it by their interface
# netlists (the logic between their ports and their first registers) and every unit named in no
# piece whole, with the other units reduced to their ports. The large units connect only in the
# chain bw_edge, bw_gather, bw_agg, bw_pipe, bw_comb, bw_post (and bw_post to bw_pipe), so two
# pieces time every path between units. The paths between registers of a unit are timed in its
# own synthesis.
SYNTH_PIECES    := bw_edge+bw_gather+bw_agg+bw_pipe bw_pipe+bw_comb+bw_post
SYNTH_INTERFACE := bw_edge bw_gather bw_agg bw_pipe bw_comb bw_post

# Units named in SYNTH_REUSE keep the netlists of the last run in $(BUILD)/synth
SYNTH_REUSE ?=

synth:
	@$(call tool_check,$(SYNTHESIS))
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME does not name the flow scripts"; exit 1; }
ifneq ($(UNIT),)
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "synth: $(UNIT) from $(SYNTH_LIST) with $(SYNTH_UNIT_SDC), log in $(SYNTH_DIR)/synth.log"
	@if ! $(call synth_run,$(UNIT),$(SYNTH_LIST),$(SYNTH_UNIT_SDC),$(SYNTH_DIR)) > $(SYNTH_DIR)/synth.log 2>&1; then \
	  tail -n 20 $(SYNTH_DIR)/synth.log; echo "synth: synthesis failed"; exit 1; \
	fi
	@$(call synth_check,$(SYNTH_DIR),$(SYNTH_UNIT_SDC),$(UNIT)) | tee $(SYNTH_DIR)/summary.txt
else
	@mkdir -p $(SYNTH_DIR)
	@rm -rf $(SYNTH_DIR)/top $(SYNTH_DIR)/join $(SYNTH_DIR)/summary.txt
	@for unit in $(filter-out $(SYNTH_REUSE),$(SYNTH_UNITS)); do rm -rf $(SYNTH_DIR)/units/$$unit; done
	@echo "synth: $(SYNTH_UNITS) alone from $(SYNTH_LIST) with $(SYNTH_UNIT_SDC), then bw_gnn with $(SYNTH_SDC)"
	@$(call synth_units,$(SYNTH_DIR),$(SYNTH_LIST),$(SYNTH_UNIT_SDC),$(SYNTH_SDC),$(SYNTH_UNITS),$(SYNTH_REUSE),$(SYNTH_PIECES),$(SYNTH_INTERFACE)) \
	  | tee $(SYNTH_DIR)/steps.txt; test $${PIPESTATUS[0]} -eq 0
	@$(call synth_join_check,$(SYNTH_DIR),$(SYNTH_SDC),$(SYNTH_UNITS),$(SYNTH_REUSE)) | tee $(SYNTH_DIR)/summary.txt; \
	  test $${PIPESTATUS[0]} -eq 0
endif

# Unit layout at the slow and fast corners, outside CI
PNR_UNITS := bw_mpu bw_rob bw_host bw_marb bw_cmd bw_edge bw_gather bw_agg bw_pipe bw_comb bw_post
PNR_LIST  := syn/bw_gnn_macros.f
PNR_SDC   := pnr/unit.sdc

# Units laid out at the reduced sizes of syn/bw_size_reduced.vh; the rest are laid out whole
PNR_REDUCED      := bw_edge bw_gather bw_agg bw_pipe bw_comb bw_post
PNR_REDUCED_LIST := syn/bw_gnn_reduced.f

# Top-level smoke test of the reduced block, after the reduced unit list it swaps netlists into
include dv/netlist/top.mk

# Run the netlist check through a variable so that make -n pnr only prints the loop
PNR_BENCH  = $(MAKE) --no-print-directory

# PNR_LAYOUT=0 stops each unit after synthesis and the netlist check, and the unit then fails
PNR_LAYOUT ?= 1

pnr:
	@$(call tool_check,$(SYNTHESIS))
	@$(call tool_check,$(ROUTER))
	@$(call tool_check,$(EQUIV))
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME does not name the flow scripts"; exit 1; }
	@for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  dir=$(BUILD)/pnr/$$unit; \
	  rm -rf $$dir && mkdir -p $$dir/synth $$dir/flow; \
	  list=$(PNR_LIST); size=whole; \
	  case " $(PNR_REDUCED) " in *" $$unit "*) list=$(PNR_REDUCED_LIST); size=reduced;; esac; \
	  echo "pnr: $$unit synthesis at $$size size from $$list, log in $$dir/synth/synth.log"; \
	  if ! $(call pnr_synth,$$unit,$$list,$(PNR_SDC),$$dir/synth) > $$dir/synth/synth.log 2>&1; then \
	    echo "pnr: $$unit synthesis failed"; continue; \
	  fi; \
	  $(PNR_BENCH) bench-netlist_$$unit; \
	  if [ "$(PNR_LAYOUT)" = 0 ]; then echo "pnr: $$unit layout skipped"; continue; fi; \
	  echo "pnr: $$unit layout, log in $$dir/flow/flow.log"; \
	  if ! $(call pnr_flow,$$unit,$$dir/flow) > $$dir/flow/flow.log 2>&1; then \
	    tail -n 5 $$dir/flow/flow.log; echo "pnr: $$unit layout failed"; continue; \
	  fi; \
	  echo "pnr: $$unit timing and routing figures"; \
	  $(call pnr_signoff,$$unit,$$dir/flow) > $$dir/flow/signoff.log 2>&1 || echo "pnr: $$unit figures failed"; \
	  $(call pnr_equiv,$$unit,$$dir/synth,$$dir/flow/results/asap7/$$unit/base/6_final.v,$$dir/equiv) || true; \
	done
	@status=0; \
	$(PYTHON) pnr/check.py $(BUILD)/pnr $(or $(UNIT),$(PNR_UNITS)) || status=1; \
	$(PYTHON) dv/results.py $(foreach u,$(or $(UNIT),$(PNR_UNITS)),netlist_$(u)=$(BUILD)/netlist_$(u)) \
	  $(call known_failures,$(foreach u,$(or $(UNIT),$(PNR_UNITS)),netlist_$(u)),) || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)

FORCE:
