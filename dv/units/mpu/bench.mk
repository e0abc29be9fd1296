# Memory protection unit
BENCHES += unit_mpu
unit_mpu_TOP      := bw_mpu
unit_mpu_MODULE   := test_mpu
unit_mpu_DIR      := dv/units/mpu
unit_mpu_FILES    := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_mpu_lane.v rtl/bw_mpu.v dv/checkers/bw_mpu_checker.sv \
                     dv/checkers/bw_leaf_checker.sv
unit_mpu_RANDOM   := 5
VERILATOR_BENCHES += unit_mpu
