# Edge unit: fetch, checks and shard windows
BENCHES += unit_edge
unit_edge_TOP      := bw_edge
unit_edge_MODULE   := test_edge
unit_edge_DIR      := dv/units/edge
unit_edge_FILES    := rtl/bw_fifo.v rtl/bw_ram_1r1w.v rtl/bw_edge_out.v rtl/bw_edge_queue.v rtl/bw_edge_heads.v \
                      rtl/bw_edge_init.v rtl/bw_edge_sort.v rtl/bw_edge_dedup.v rtl/bw_edge_pick.v rtl/bw_edge_run.v \
                      rtl/bw_edge_column.v rtl/bw_edge_beats.v rtl/bw_edge_flat.v rtl/bw_edge_start.v rtl/bw_edge_scan.v rtl/bw_edge_pair.v rtl/bw_edge_rows.v rtl/bw_edge.v \
                      dv/checkers/bw_leaf_checker.sv dv/checkers/bw_edge_checker.sv
unit_edge_RANDOM   := 31
unit_edge_TIMEOUT  := 900
unit_edge_KNOWN_FAIL := test_sparse_rate test_sparse_port_rate

# Edge unit at the reduced layout sizes: four slots, 128 columns, a work-unit cap of 512 and windows
# of up to 256 rows
BENCHES += unit_edge_reduced
unit_edge_reduced_TOP      := bw_edge
unit_edge_reduced_MODULE   := test_edge
unit_edge_reduced_DIR      := dv/units/edge
unit_edge_reduced_FILES    := +incdir+syn $(unit_edge_FILES)
unit_edge_reduced_DEFINES  := BW_SIZE_REDUCED
unit_edge_reduced_PLUSARGS := +cap=512 +columns=128 +slots=4 +buffer_slots=512
unit_edge_reduced_RANDOM   := 31
unit_edge_reduced_TIMEOUT  := 900
unit_edge_reduced_TESTS    := test_sliding_windows test_gcn_layer test_empty_and_dedup test_hub_pieces test_faults \
                              test_reset_mid_traffic test_sampled test_kill_in_flight

# The sparse port-rate measure runs as a part of its own on the same Verilator model
$(eval $(call verilator_part,unit_edge_b,unit_edge,test_sparse_port_rate))
