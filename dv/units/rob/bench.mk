# Read and write tracker
BENCHES += unit_rob
unit_rob_TOP      := bw_rob
unit_rob_MODULE   := test_rob
unit_rob_DIR      := dv/units/rob
unit_rob_FILES    := rtl/bw_fifo.v rtl/bw_skid.v rtl/bw_ram_1r1w.v rtl/bw_rob_write.v rtl/bw_rob.v \
                     dv/checkers/bw_leaf_checker.sv dv/checkers/bw_rob_checker.sv
unit_rob_RANDOM   := 17

VERILATOR_BENCHES += unit_rob
