# Post-processing unit: requantization, write coalescing and completion
POST_FILES := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_comb_recip.v rtl/bw_comb_frecip.v rtl/bw_comb_fmul.v \
  rtl/bw_post_fadd.v rtl/bw_post_flane.v rtl/bw_post_lane.v rtl/bw_post_front.v rtl/bw_post_intake.v rtl/bw_post_readout.v \
  rtl/bw_post_done.v rtl/bw_post_hidden.v rtl/bw_post_buffer.v rtl/bw_post.v dv/checkers/bw_post_checker.sv

BENCHES += post_unit
post_unit_TOP     := bw_post
post_unit_MODULE  := test_post
post_unit_DIR     := dv/units/post
post_unit_FILES   := $(POST_FILES)
post_unit_RANDOM  := 32

VERILATOR_BENCHES += post_unit

# BF16 output lane
BENCHES += post_flane
post_flane_TOP    := bw_post_flane
post_flane_MODULE := test_flane
post_flane_DIR    := dv/units/post
post_flane_FILES  := rtl/bw_post_fadd.v rtl/bw_post_flane.v

# Binary32 bias adder
BENCHES += post_fadd
post_fadd_TOP    := bw_post_fadd
post_fadd_MODULE := test_fadd
post_fadd_DIR    := dv/units/post
post_fadd_FILES  := rtl/bw_post_fadd.v

# The same bench on the reduced sizes of the layout: beats of 32 values and groups of 16 vertices
BENCHES += post_unit_reduced
post_unit_reduced_TOP      := bw_post
post_unit_reduced_MODULE   := test_post
post_unit_reduced_DIR      := dv/units/post
post_unit_reduced_FILES    := +incdir+syn $(POST_FILES)
post_unit_reduced_DEFINES  := BW_SIZE_REDUCED
post_unit_reduced_PLUSARGS := +rows=16
post_unit_reduced_RANDOM   := 32
