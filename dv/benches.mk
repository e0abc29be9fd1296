# Testbench registry

# Take some tests out of a bench into a bench of their own, listed in $(4): BENCHES for make
# test, LONG_BENCHES for make test-long
# $(1) new bench, $(2) bench the tests are taken from, $(3) tests, $(4) list
define take_tests
$(4) += $(1)
$(1)_TOP        := $$($(2)_TOP)
$(1)_MODULE     := $$($(2)_MODULE)
$(1)_DIR        := $$($(2)_DIR)
$(1)_FILES      := $$($(2)_FILES)
$(1)_PARAMS     := $$($(2)_PARAMS)
$(1)_DEFINES    := $$($(2)_DEFINES)
$(1)_PLUSARGS   := $$($(2)_PLUSARGS)
$(1)_RANDOM     := $$($(2)_RANDOM)
$(1)_TIMEOUT    := $$($(2)_TIMEOUT)
$(1)_TESTS      := $(3)
$(1)_KNOWN_FAIL := $$(filter $(3),$$($(2)_KNOWN_FAIL))
$(2)_SKIP_TESTS += $(3)
$(2)_KNOWN_FAIL := $$(filter-out $(3),$$($(2)_KNOWN_FAIL))
endef

# Run some tests of a long bench as a bench of their own, beside the rest
define bench_part
$(call take_tests,$(1),$(2),$(3),BENCHES)
$(2)_PARTS      += $(1)
endef

# Run some tests of a bench in make test-long instead of make test
define long_part
$(call take_tests,$(1),$(2),$(3),LONG_BENCHES)
endef

# The same under Verilator: the part shares the model of the bench it is taken from, and the
# parts run beside each other once the first of them has built it
define verilator_part
$(call bench_part,$(1),$(2),$(3))
VERILATOR_BENCHES += $(1)
$(2)_VERILATOR_BUILD := $$(or $$($(2)_VERILATOR_BUILD),$(2))
$(1)_VERILATOR_BUILD := $$($(2)_VERILATOR_BUILD)
$(1)_VERILATOR_TIMEOUT := $$($(2)_VERILATOR_TIMEOUT)
$(1)_VERILATOR_JOBS := $$($(2)_VERILATOR_JOBS)
$(1)_VERILATOR_MAKE_ARGS := $$($(2)_VERILATOR_MAKE_ARGS)
$(1)_VERILATOR_ARGS := $$($(2)_VERILATOR_ARGS)
endef

LEAF_FILES := rtl/bw_fifo.v rtl/bw_skid.v rtl/bw_ram_1r1w.v dv/checkers/bw_leaf_checker.sv

# FIFO in flops, odd depth
# Optional fields: _PARAMS, _DEFINES (NAME or NAME=VALUE), _PLUSARGS, _RANDOM (seed of a random
# two-state start of _RANDOM_MODULE, the toplevel by default), _TIMEOUT (seconds), _KNOWN_FAIL
# (failing tests listed as known issues), _TESTS (run only these tests) or _SKIP_TESTS (run all
# but these). bench_part takes tests out of a bench after its _KNOWN_FAIL is set. Paths are
# relative to the repository root.
BENCHES += leaf_fifo
leaf_fifo_TOP      := bw_fifo
leaf_fifo_MODULE   := test_fifo
leaf_fifo_DIR      := dv/units/leaf
leaf_fifo_FILES    := $(LEAF_FILES)
leaf_fifo_PARAMS   := WIDTH=8 DEPTH=5
leaf_fifo_PLUSARGS := +width=8 +depth=5
leaf_fifo_RANDOM   := 1

# FIFO in RAM
BENCHES += leaf_fifo_ram
leaf_fifo_ram_TOP      := bw_fifo
leaf_fifo_ram_MODULE   := test_fifo
leaf_fifo_ram_DIR      := dv/units/leaf
leaf_fifo_ram_FILES    := $(LEAF_FILES)
leaf_fifo_ram_PARAMS   := WIDTH=72 DEPTH=67
leaf_fifo_ram_PLUSARGS := +width=72 +depth=67
leaf_fifo_ram_RANDOM   := 2

# Skid buffer
BENCHES += leaf_skid
leaf_skid_TOP      := bw_skid
leaf_skid_MODULE   := test_skid
leaf_skid_DIR      := dv/units/leaf
leaf_skid_FILES    := $(LEAF_FILES)
leaf_skid_PARAMS   := WIDTH=16
leaf_skid_PLUSARGS := +width=16
leaf_skid_RANDOM   := 3

MACRO_MODELS := syn/macros/fakeram7_256x256.v syn/macros/fakeram7_2048x39.v \
                syn/macros/fakeram7_256x32.v syn/macros/fakeregfile_128x64.v

# Single-port RAM, behavioral and on each macro kind
BENCHES += leaf_ram_sp
leaf_ram_sp_TOP      := bw_ram_sp
leaf_ram_sp_MODULE   := test_ram_sp
leaf_ram_sp_DIR      := dv/units/leaf
leaf_ram_sp_FILES    := rtl/bw_ram_sp.v
leaf_ram_sp_PARAMS   := WIDTH=40 DEPTH=300
leaf_ram_sp_PLUSARGS := +width=40 +depth=300

BENCHES += leaf_ram_sp_wide
leaf_ram_sp_wide_TOP      := bw_ram_sp
leaf_ram_sp_wide_MODULE   := test_ram_sp
leaf_ram_sp_wide_DIR      := dv/units/leaf
leaf_ram_sp_wide_FILES    := rtl/bw_ram_sp.v rtl/bw_macro_sp.v $(MACRO_MODELS)
leaf_ram_sp_wide_DEFINES  := BW_MACROS
leaf_ram_sp_wide_PARAMS   := WIDTH=300 DEPTH=600
leaf_ram_sp_wide_PLUSARGS := +width=300 +depth=600

BENCHES += leaf_ram_sp_deep
leaf_ram_sp_deep_TOP      := bw_ram_sp
leaf_ram_sp_deep_MODULE   := test_ram_sp
leaf_ram_sp_deep_DIR      := dv/units/leaf
leaf_ram_sp_deep_FILES    := rtl/bw_ram_sp.v rtl/bw_macro_sp.v $(MACRO_MODELS)
leaf_ram_sp_deep_DEFINES  := BW_MACROS
leaf_ram_sp_deep_PARAMS   := WIDTH=40 DEPTH=2500
leaf_ram_sp_deep_PLUSARGS := +width=40 +depth=2500

BENCHES += leaf_ram_sp_narrow
leaf_ram_sp_narrow_TOP      := bw_ram_sp
leaf_ram_sp_narrow_MODULE   := test_ram_sp
leaf_ram_sp_narrow_DIR      := dv/units/leaf
leaf_ram_sp_narrow_FILES    := rtl/bw_ram_sp.v rtl/bw_macro_sp.v $(MACRO_MODELS)
leaf_ram_sp_narrow_DEFINES  := BW_MACROS
leaf_ram_sp_narrow_PARAMS   := WIDTH=40 DEPTH=300
leaf_ram_sp_narrow_PLUSARGS := +width=40 +depth=300

# One-read one-write RAM, behavioral and on register-file macros
BENCHES += leaf_ram_1r1w
leaf_ram_1r1w_TOP      := bw_ram_1r1w
leaf_ram_1r1w_MODULE   := test_ram_1r1w
leaf_ram_1r1w_DIR      := dv/units/leaf
leaf_ram_1r1w_FILES    := rtl/bw_ram_1r1w.v
leaf_ram_1r1w_PARAMS   := WIDTH=72 DEPTH=300
leaf_ram_1r1w_PLUSARGS := +width=72 +depth=300

BENCHES += leaf_ram_1r1w_macro
leaf_ram_1r1w_macro_TOP      := bw_ram_1r1w
leaf_ram_1r1w_macro_MODULE   := test_ram_1r1w
leaf_ram_1r1w_macro_DIR      := dv/units/leaf
leaf_ram_1r1w_macro_FILES    := rtl/bw_ram_1r1w.v rtl/bw_macro_1r1w.v $(MACRO_MODELS)
leaf_ram_1r1w_macro_DEFINES  := BW_MACROS
leaf_ram_1r1w_macro_PARAMS   := WIDTH=72 DEPTH=300
leaf_ram_1r1w_macro_PLUSARGS := +width=72 +depth=300

# Clock gate
BENCHES += leaf_clock_gate
leaf_clock_gate_TOP    := bw_clock_gate
leaf_clock_gate_MODULE := test_clock_gate
leaf_clock_gate_DIR    := dv/units/leaf
leaf_clock_gate_FILES  := rtl/bw_clock_gate.v

# Benches of the units and of the top
include $(sort $(wildcard dv/units/*/bench.mk)) dv/top/bench.mk

# Every unit bench that coverage counts runs under Verilator in make test, and there only. CI
# reads its coverage data, and make test-simulator runs the same benches on the simulator.
VERILATOR_BENCHES += unit_cmd unit_edge unit_gather pipe

# Benches that make test starts first, roughly slowest first. The parts that share a Verilator
# model come after the first few, so that they seldom wait for the model's build.
SLOW_BENCHES := top_overlap_b agg top_shares_b top_shares comb_unit top_corners comb_bf16 comb_bf16_c top_targets comb_split top_aggpath \
                top_targets_b top_rowahead top_ports top_b top_features top_split_bf16 top_split_c top_comb_rate \
                unit_edge top_isolation top_isolation_d top_held_faults_c top_release comb_split_b top top_split_d \
                top_held_faults top_offsets_regs_b comb_chain unit_gather top_split top_stress_b top_offsets_regs \
                agg_b comb_unit_b comb_unit_c unit_edge_b top_features_c unit_cmd top_combine_order \
                top_quiesce_races top_combine_order_reduced top_reduced top_ports_c top_shares_c top_shares_d top_shares_e \
                top_shares_f top_split_order_reduced top_graph_read_kill top_stress top_random
