# Host register block
BENCHES += unit_host
unit_host_TOP      := bw_host
unit_host_MODULE   := test_host
unit_host_DIR      := dv/units/host
unit_host_FILES    := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_host_fault.v rtl/bw_host_held.v rtl/bw_host_config.v rtl/bw_host_cq.v \
                      rtl/bw_host.v dv/checkers/bw_host_checker.sv dv/checkers/bw_leaf_checker.sv
unit_host_RANDOM   := 4
VERILATOR_BENCHES += unit_host
