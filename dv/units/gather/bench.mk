# Gather unit: input buffer, hits, pins and read path
BENCHES += unit_gather
unit_gather_TOP     := bw_gather
unit_gather_MODULE  := test_gather
unit_gather_DIR     := dv/units/gather
unit_gather_FILES   := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_gather_pick.v rtl/bw_gather_beat.v rtl/bw_gather_read.v rtl/bw_gather_bank.v rtl/bw_gather.v \
                       dv/checkers/bw_leaf_checker.sv dv/checkers/bw_gather_checker.sv
unit_gather_RANDOM  := 32
unit_gather_TIMEOUT := 900
