# Aggregation engine with the hand-off buffer
AGG_FILES := rtl/bw_ram_1r1w.v rtl/bw_skid.v rtl/bw_agg_fold.v rtl/bw_agg_lane.v rtl/bw_agg_float.v rtl/bw_agg_core.v rtl/bw_agg_queue.v rtl/bw_agg_decode.v rtl/bw_agg_reorder.v rtl/bw_agg_intake.v \
  rtl/bw_agg_scout.v rtl/bw_agg_count.v rtl/bw_agg_stages.v rtl/bw_agg_lanes.v rtl/bw_agg_report.v rtl/bw_agg.v \
  rtl/bw_pipe_half.v rtl/bw_pipe.v dv/units/agg/bw_agg_tb.v \
  dv/checkers/bw_agg_checker.sv dv/checkers/bw_pipe_checker.sv

BENCHES += agg
agg_TOP     := bw_agg_tb
agg_MODULE  := test_agg
agg_DIR     := dv/units/agg
agg_FILES   := $(AGG_FILES)
agg_RANDOM  := 21
agg_TIMEOUT := 2400

VERILATOR_BENCHES += agg

# BF16 lane alone
BENCHES += agg_float
agg_float_TOP    := bw_agg_float
agg_float_MODULE := test_float
agg_float_DIR    := dv/units/agg
agg_float_FILES  := rtl/bw_agg_float.v

# The same bench on the reduced sizes of the layout build, with the tests whose rows fit its halves
BENCHES += agg_reduced
agg_reduced_TOP      := bw_agg_tb
agg_reduced_MODULE   := test_agg
agg_reduced_DIR      := dv/units/agg
agg_reduced_FILES    := +incdir+syn $(AGG_FILES)
agg_reduced_DEFINES  := BW_SIZE_REDUCED
agg_reduced_PLUSARGS := +agg_lanes=64 +pipe_elems=16
agg_reduced_RANDOM   := 21
agg_reduced_TIMEOUT  := 1800
agg_reduced_TESTS    := test_sum_coef_128 test_mean_counts test_max_negative test_kill_mid_unit \
  test_reset_mid_traffic test_two_halves_in_order test_bf16_sum_coef test_bf16_short_rows test_bf16_max_special \
  test_bf16_mean_hub test_kill_with_next_queued test_flen_602 test_small_layers

# The rate and random tests run as a part of their own on the same Verilator model. The model's
# build takes most of the bench's time, so it gets more compile jobs.
agg_VERILATOR_JOBS := 6

# Build the model at -Og with its functions split at 2,000 statements. The lanes flatten into
# functions of over 30,000 lines, which take the compiler far longer at -Os, and the tests run
# about as fast either way.
agg_VERILATOR_ARGS      := --output-split-cfuncs 2000
agg_VERILATOR_MAKE_ARGS := OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-Og
$(eval $(call verilator_part,agg_b,agg,test_random_layers test_gcn_rate test_short_runs_rate test_bf16_rate \
  test_bf16_interleave))
