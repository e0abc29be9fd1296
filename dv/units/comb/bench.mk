# Combination engine against NumPy matrix products
COMB_FILES := rtl/bw_fifo.v rtl/bw_clock_gate.v rtl/bw_ram_sp.v rtl/bw_ram_1r1w.v rtl/bw_comb_pe.v rtl/bw_comb_module.v rtl/bw_comb_skew.v \
  rtl/bw_comb_array.v rtl/bw_comb_recip.v rtl/bw_comb_lane.v rtl/bw_comb_input.v rtl/bw_comb_fetch.v \
  rtl/bw_agg_float.v rtl/bw_comb_cluster.v rtl/bw_comb_frecip.v rtl/bw_comb_fmul.v rtl/bw_comb_flane.v \
  rtl/bw_comb_out.v rtl/bw_comb_seq.v rtl/bw_comb_plan.v rtl/bw_comb_side.v rtl/bw_comb_wbuf.v rtl/bw_comb.v \
  dv/checkers/bw_comb_checker.sv dv/checkers/bw_comb_cluster_checker.sv

# The unit bench runs on the reduced array of the layout (16 rows, 32 tile columns), whose model
# builds in a tenth of the time of the joined array's; comb_unit_full runs it at full size
BENCHES += comb_unit
comb_unit_TOP     := bw_comb
comb_unit_MODULE  := test_comb
comb_unit_DIR     := dv/units/comb
comb_unit_FILES   := +incdir+syn $(COMB_FILES)
comb_unit_DEFINES := BW_SIZE_REDUCED
comb_unit_RANDOM  := 31
comb_unit_TIMEOUT := 900

LONG_BENCHES += comb_unit_full
comb_unit_full_TOP     := bw_comb
comb_unit_full_MODULE  := test_comb
comb_unit_full_DIR     := dv/units/comb
comb_unit_full_FILES   := $(COMB_FILES)
comb_unit_full_RANDOM  := 31
comb_unit_full_TIMEOUT := 1800

VERILATOR_BENCHES += comb_unit

# INT8 reduction lane of the input stage
BENCHES += comb_lane
comb_lane_TOP    := bw_comb_lane
comb_lane_MODULE := test_lane
comb_lane_DIR    := dv/units/comb
comb_lane_FILES  := rtl/bw_comb_lane.v

# Split mode: two contexts, mode changes, streamed weights, preload and the rate of each pair
BENCHES += comb_split
comb_split_TOP     := bw_comb
comb_split_MODULE  := test_comb_split
comb_split_DIR     := dv/units/comb
comb_split_FILES   := $(COMB_FILES)
comb_split_RANDOM  := 33
comb_split_TIMEOUT := 1200
$(eval $(call bench_part,comb_split_b,comb_split,test_split_rate_bf16))
$(eval $(call long_part,comb_split_c,comb_split,test_split_bf16_beside_int8 test_split_two_bf16 \
  test_split_join_switch_bf16 test_split_kill_bf16 test_split_reset_mixed))

# Binary32 reciprocal and BF16 reduction lane of the input stage
BENCHES += comb_frecip
comb_frecip_TOP    := bw_comb_frecip
comb_frecip_MODULE := test_frecip
comb_frecip_DIR    := dv/units/comb
comb_frecip_FILES  := rtl/bw_comb_frecip.v

BENCHES += comb_flane
comb_flane_TOP    := bw_comb_flane
comb_flane_MODULE := test_flane
comb_flane_DIR    := dv/units/comb
comb_flane_FILES  := rtl/bw_comb_fmul.v rtl/bw_comb_flane.v

# BF16 clusters on the array, split pairs of both formats and format changes
BENCHES += comb_cluster
comb_cluster_TOP     := bw_comb_array
comb_cluster_MODULE  := test_cluster
comb_cluster_DIR     := dv/units/comb
comb_cluster_FILES   := rtl/bw_agg_float.v rtl/bw_comb_cluster.v rtl/bw_comb_pe.v rtl/bw_comb_module.v \
  rtl/bw_comb_skew.v rtl/bw_comb_array.v dv/checkers/bw_comb_cluster_checker.sv
comb_cluster_RANDOM  := 33
comb_cluster_TIMEOUT := 900

# Binary32 multiplier of the MEAN scaling
BENCHES += comb_fmul
comb_fmul_TOP    := bw_comb_fmul
comb_fmul_MODULE := test_fmul
comb_fmul_DIR    := dv/units/comb
comb_fmul_FILES  := rtl/bw_comb_fmul.v

# BF16 layers, mixed formats and the combination rates
BENCHES += comb_bf16
comb_bf16_TOP     := bw_comb
comb_bf16_MODULE  := test_comb_bf16
comb_bf16_DIR     := dv/units/comb
comb_bf16_FILES   := $(COMB_FILES)
comb_bf16_RANDOM  := 35
comb_bf16_TIMEOUT := 1800
$(eval $(call long_part,comb_bf16_b,comb_bf16,test_bf16_streamed test_bf16_preload))
$(eval $(call bench_part,comb_bf16_c,comb_bf16,test_follow_beside_stalled_job test_follow_between_groups))

# Chained layers
BENCHES += comb_chain
comb_chain_TOP     := bw_comb
comb_chain_MODULE  := test_comb_chain
comb_chain_DIR     := dv/units/comb
comb_chain_FILES   := $(COMB_FILES)
comb_chain_RANDOM  := 37
comb_chain_TIMEOUT := 900

# The BF16 bench on the reduced array, without the rate tests, outside CI with make bench-NAME
comb_bf16_reduced_TOP        := bw_comb
comb_bf16_reduced_MODULE     := test_comb_bf16
comb_bf16_reduced_DIR        := dv/units/comb
comb_bf16_reduced_FILES      := +incdir+syn $(COMB_FILES)
comb_bf16_reduced_DEFINES    := BW_SIZE_REDUCED
comb_bf16_reduced_RANDOM     := 35
comb_bf16_reduced_TIMEOUT    := 1800
comb_bf16_reduced_SKIP_TESTS := test_rate_int8 test_rate_int8_short test_rate_bf16 test_rate_bf16_17 test_rate_bf16_24 \
  test_rate_int8_66 test_rate_int8_80 test_rate_int8_256_64

# Chained layers on the reduced array, in make test-long
LONG_BENCHES += comb_chain_reduced
comb_chain_reduced_TOP     := bw_comb
comb_chain_reduced_MODULE  := test_comb_chain
comb_chain_reduced_DIR     := dv/units/comb
comb_chain_reduced_FILES   := +incdir+syn $(COMB_FILES)
comb_chain_reduced_DEFINES := BW_SIZE_REDUCED
comb_chain_reduced_RANDOM  := 37
comb_chain_reduced_TIMEOUT := 900

# The longest tests run as parts of their own on the same Verilator model, built at -Og with its
# functions split as for the aggregation engine's model
comb_unit_VERILATOR_JOBS      := 4
comb_unit_VERILATOR_ARGS      := --output-split-cfuncs 2000
comb_unit_VERILATOR_MAKE_ARGS := OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og
$(eval $(call verilator_part,comb_unit_b,comb_unit,test_random test_hub_intervals test_streamed test_preload))
$(eval $(call verilator_part,comb_unit_c,comb_unit,test_weights_past_4g test_order_after_many test_kill_behind_stalled_tiles))
