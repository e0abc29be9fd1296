# Memory arbiter
BENCHES += unit_marb
unit_marb_TOP      := bw_marb
unit_marb_MODULE   := test_marb
unit_marb_DIR      := dv/units/marb
unit_marb_FILES    := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_marb_port.v rtl/bw_marb.v \
                      dv/checkers/bw_leaf_checker.sv dv/checkers/bw_marb_checker.sv
unit_marb_RANDOM   := 18

VERILATOR_BENCHES += unit_marb
