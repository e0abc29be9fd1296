# Aggregation engine with the hand-off buffer
AGG_FILES := rtl/bw_ram_1r1w.v rtl/bw_agg_fold.v rtl/bw_agg_lane.v rtl/bw_agg_float.v rtl/bw_agg_core.v rtl/bw_agg_queue.v rtl/bw_agg_decode.v rtl/bw_agg_reorder.v \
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
