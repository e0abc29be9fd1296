# Post-processing unit: requantization, write coalescing and completion
POST_FILES := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_comb_recip.v rtl/bw_post_lane.v rtl/bw_post_front.v \
  rtl/bw_post_readout.v rtl/bw_post_done.v rtl/bw_post.v dv/checkers/bw_post_checker.sv

BENCHES += post_unit
post_unit_TOP     := bw_post
post_unit_MODULE  := test_post
post_unit_DIR     := dv/units/post
post_unit_FILES   := $(POST_FILES)
post_unit_RANDOM  := 32

VERILATOR_BENCHES += post_unit
