# Gather unit: input buffer, hits, pins and read path
BENCHES += unit_gather
unit_gather_TOP     := bw_gather
unit_gather_MODULE  := test_gather
unit_gather_DIR     := dv/units/gather
unit_gather_FILES   := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_gather_pick.v rtl/bw_gather_beat.v rtl/bw_gather_read.v rtl/bw_gather_bank.v rtl/bw_gather.v \
                       dv/checkers/bw_leaf_checker.sv dv/checkers/bw_gather_checker.sv
unit_gather_RANDOM  := 32
unit_gather_TIMEOUT := 900

# The functional tests on the reduced sizes of the layout. The rate tests, whose floors are for the full size,
# and the long length and throughput sweeps, which take minutes at the 64-byte chunk, are left out.
BENCHES += unit_gather_reduced
unit_gather_reduced_TOP     := bw_gather
unit_gather_reduced_MODULE  := test_gather
unit_gather_reduced_DIR     := dv/units/gather
unit_gather_reduced_FILES   := +incdir+syn $(unit_gather_FILES)
unit_gather_reduced_DEFINES := BW_SIZE_REDUCED
unit_gather_reduced_RANDOM  := 32
unit_gather_reduced_TIMEOUT := 900
unit_gather_reduced_TESTS   := test_hits_within_interval test_geometry_and_isolation test_interval_retire \
                               test_kill test_reset_mid_traffic test_kill_windows test_kill_half_reuse \
                               test_kill_marker_waits test_kill_offered_read
