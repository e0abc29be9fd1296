# Top-level benches of bw_gnn

TOP_FILES := rtl/bw_gnn.f dv/checkers/checkers.f

# Register map, layers, faults and aborts
BENCHES += top
top_TOP     := bw_gnn
top_MODULE  := test_top
top_DIR     := dv/top
top_FILES   := $(TOP_FILES)
top_TIMEOUT := 900

# One layer from a random two-state start
BENCHES += top_random
top_random_TOP     := bw_gnn
top_random_MODULE  := test_random_start
top_random_DIR     := dv/top
top_random_FILES   := $(TOP_FILES)
top_random_RANDOM  := 7
top_random_TIMEOUT := 300

# Random mixes, ring wrap, reopen, quiesce and port masks
BENCHES += top_stress
top_stress_TOP     := bw_gnn
top_stress_MODULE  := test_stress
top_stress_DIR     := dv/top
top_stress_FILES   := $(TOP_FILES)
top_stress_TIMEOUT := 600

# BF16, sampling, GIN chains and readout
BENCHES += top_features
top_features_TOP        := bw_gnn
top_features_MODULE     := test_features
top_features_DIR        := dv/top
top_features_FILES      := $(TOP_FILES)
top_features_TIMEOUT    := 900

# Corner cases of the requirements
BENCHES += top_corners
top_corners_TOP        := bw_gnn
top_corners_MODULE     := test_corners
top_corners_DIR        := dv/top
top_corners_FILES      := $(TOP_FILES)
top_corners_TIMEOUT    := 900
$(eval $(call long_part,top_corners_b,top_corners,test_flen_500_602_bf16))

# Fairness, port utilization and victim slowdown targets
BENCHES += top_targets
top_targets_TOP        := bw_gnn
top_targets_MODULE     := test_targets
top_targets_DIR        := dv/top
top_targets_FILES      := $(TOP_FILES)
top_targets_TIMEOUT    := 1500

# A kill while the gather row stage waits behind another context's full slots
LONG_BENCHES += top_kill_stall
top_kill_stall_TOP     := bw_gnn
top_kill_stall_MODULE  := test_kill_stall
top_kill_stall_DIR     := dv/top
top_kill_stall_FILES   := $(TOP_FILES)
top_kill_stall_TIMEOUT := 900

# Two wide layers of one context alone, timed and checked against the model
LONG_BENCHES += top_wide_alone
top_wide_alone_TOP     := bw_gnn
top_wide_alone_MODULE  := test_wide_alone
top_wide_alone_DIR     := dv/top
top_wide_alone_FILES   := $(TOP_FILES)
top_wide_alone_TIMEOUT := 2400

# Rows ahead of edges: kills with the next interval's rows in flight or behind another context's
# rows, kills that free a half to another context, windows that wrap the slots at flen_in 500,
# geometry changes between intervals, and reset with rows in flight
BENCHES += top_rowahead
top_rowahead_TOP        := bw_gnn
top_rowahead_MODULE     := test_rowahead
top_rowahead_DIR        := dv/top
top_rowahead_FILES      := $(TOP_FILES)
top_rowahead_TIMEOUT    := 900

# Victims next to wide and throttled aggressors, slow completion records, aborts and windows
BENCHES += top_isolation
top_isolation_TOP        := bw_gnn
top_isolation_MODULE     := test_isolation
top_isolation_DIR        := dv/top
top_isolation_FILES      := $(TOP_FILES)
top_isolation_TIMEOUT    := 2400
top_isolation_KNOWN_FAIL := test_victim_single_term_runs test_victim_dense_hit_aggressor test_reopen_full_read_bucket

# Split combination: two contexts in combination at once, aborts, faults and reset among them,
# and BF16 readouts of -0 rows beside an INT8 readout
BENCHES += top_split
top_split_TOP        := bw_gnn
top_split_MODULE     := test_split
top_split_DIR        := dv/top
top_split_FILES      := $(TOP_FILES)
top_split_TIMEOUT    := 1500
top_split_KNOWN_FAIL := test_victim_two_aggressors

# Class order, aging and bank rotation after port stalls, a read held beside a write, port and
# bank masks, token buckets, wide outputs, read-limited contexts beside an unlimited one, reset
# under traffic
BENCHES += top_ports
top_ports_TOP        := bw_gnn
top_ports_MODULE     := test_ports
top_ports_DIR        := dv/top
top_ports_FILES      := $(TOP_FILES)
top_ports_TIMEOUT    := 1200

# Full-size citation graph, more random mixes and utilization at flen 500, run with make bench-top_long
top_long_TOP     := bw_gnn
top_long_MODULE  := test_long
top_long_DIR     := dv/top
top_long_FILES   := $(TOP_FILES)
top_long_TIMEOUT := 3600

# The longest tests of the slowest benches run as benches of their own, beside the rest
$(eval $(call long_part,top_features_b,top_features,test_random_feature_mix test_split_join_switch))
$(eval $(call long_part,top_isolation_b,top_isolation,test_back_to_back_slow_records))
$(eval $(call long_part,top_isolation_c,top_isolation,test_victim_dense_hit_aggressor test_victim_single_term_runs test_victim_after_hub_row_passes))

# Aggregation path: short runs, sparse work units, a write-throttled interval and mode changes
BENCHES += top_aggpath
top_aggpath_TOP        := bw_gnn
top_aggpath_MODULE     := test_aggpath
top_aggpath_DIR        := dv/top
top_aggpath_FILES      := $(TOP_FILES)
top_aggpath_TIMEOUT    := 1200

# More long benches, each run as two halves beside each other
$(eval $(call long_part,top_ports_b,top_ports,test_bank_rotation_across_batches test_class_order_after_stall test_class_order_full_queue test_aging_reads_before_writes))
$(eval $(call long_part,top_split_b,top_split,test_split_int8_bf16 test_split_gin_beside_gcn_bf16 test_split_fault_slverr))
$(eval $(call bench_part,top_split_d,top_split,test_victim_two_aggressors))
$(eval $(call long_part,top_split_e,top_split,test_split_random_mix))
$(eval $(call long_part,top_aggpath_b,top_aggpath,test_sparse_hub_two_contexts test_split_two_pass_matrix test_short_runs_windows \
  test_mode_change_cost))
$(eval $(call long_part,top_rowahead_b,top_rowahead,test_kill_half_reuse_500 test_fault_rows_ahead test_abort_rows_ahead test_reset_rows_in_flight))
$(eval $(call long_part,top_rowahead_c,top_rowahead,test_two_unit_500_wrap test_eight_contexts_one_shape test_rows_of_other_context_ahead test_keep_other_half))
$(eval $(call long_part,top_rowahead_d,top_rowahead,test_geometry_change_next_interval test_abort_behind_rows_500 test_flen_500_wrap \
  test_kill_beside_other_pass test_abort_behind_queued_rows))

# Third parts of the longest benches, and halves of the others with many long tests
$(eval $(call bench_part,top_features_c,top_features,test_sampled_mean test_sampled_bf16))
$(eval $(call long_part,top_features_d,top_features,test_split_two_contexts test_readout_bf16))
$(eval $(call bench_part,top_isolation_d,top_isolation,test_abort_waiting_on_bucket test_abort_holding_output_buffer test_window_wraps_top \
  test_window_ends_at_top test_reopen_full_read_bucket))
$(eval $(call bench_part,top_split_c,top_split,test_split_reset test_split_gin_beside_gcn test_readout_negative_zero \
  test_split_fault_row_range))
$(eval $(call bench_part,top_ports_c,top_ports,test_throttled_reads_beside_unlimited test_read_limited_turn_beside_unlimited))
$(eval $(call long_part,top_ports_d,top_ports,test_flen_out_1000 test_flen_500_then_128 test_read_held_beside_write \
  test_port_and_bank_remap))
$(eval $(call bench_part,top_b,top,test_gcn_int8 test_two_contexts test_random_latency test_dependent_layers test_mean_empty_vertex \
  test_hub_small_wu_cap test_flen_1_and_1024 test_reset_mid_traffic))
$(eval $(call bench_part,top_stress_b,top_stress,test_random_mix test_max_all_negative))
$(eval $(call bench_part,top_targets_b,top_targets,test_port_utilization test_port_utilization_flen_16))

# Edge shares of eight weighted contexts in every 40,000-cycle window of a sweep, read-limited
# and unlimited, a victim beside two wide layers, and a victim opened or reopened after the wide
# layers started alone, all on a fixed 170-cycle memory
BENCHES += top_shares
top_shares_TOP     := bw_gnn
top_shares_MODULE  := test_shares
top_shares_DIR     := dv/top
top_shares_FILES   := $(TOP_FILES)
top_shares_TIMEOUT := 1500
$(eval $(call bench_part,top_shares_b,top_shares,test_shares_unlimited))
$(eval $(call bench_part,top_shares_c,top_shares,test_victim_beside_wide_layers))
$(eval $(call bench_part,top_shares_d,top_shares,test_victim_opened_late))
$(eval $(call bench_part,top_shares_e,top_shares,test_victim_reopened_late))
$(eval $(call bench_part,top_shares_f,top_shares,test_victim_aborted_reopened_late test_victim_reopened_beside_wide_layers))

# Combination rate at the output rows of single layers of self loops, INT8 and BF16
BENCHES += top_comb_rate
top_comb_rate_TOP     := bw_gnn
top_comb_rate_MODULE  := test_comb_rate
top_comb_rate_DIR     := dv/top
top_comb_rate_FILES   := $(TOP_FILES)
top_comb_rate_TIMEOUT := 900
$(eval $(call bench_part,top_comb_rate_b,top_comb_rate,test_rate_int8_64_to_64 test_rate_int8_66_to_64 \
                                                     test_rate_int8_130_to_64 test_rate_int8_200_to_64))
$(eval $(call bench_part,top_comb_rate_c,top_comb_rate,test_rate_int8_300_to_64 test_rate_int8_67_to_128 \
                                                     test_rate_int8_96_to_128 test_rate_bf16_17_to_64))

# Offsets past 4 GB of a window, an abort swept across a completion record, small read buckets
# and QUANTUM 0, and the ring head after a kill until the reopen
BENCHES += top_offsets_regs
top_offsets_regs_TOP     := bw_gnn
top_offsets_regs_MODULE  := test_offsets_regs
top_offsets_regs_DIR     := dv/top
top_offsets_regs_FILES   := $(TOP_FILES)
top_offsets_regs_TIMEOUT := 900
$(eval $(call bench_part,top_offsets_regs_b,top_offsets_regs,test_abort_beside_record))

# One INT8 layer on the reduced sizes of the layout, so that the reduced build stays whole
BENCHES += top_smoke
NETLIST_TOP_PLUSARGS := +nv=160 +flen_in=32 +flen_out=16
top_smoke_TOP      := bw_gnn
top_smoke_MODULE   := test_netlist_top
top_smoke_DIR      := dv/netlist
top_smoke_FILES    := +incdir+syn rtl/bw_gnn.f dv/checkers/checkers.f
top_smoke_DEFINES  := BW_SIZE_REDUCED
top_smoke_PLUSARGS := $(NETLIST_TOP_PLUSARGS)
top_smoke_TIMEOUT  := 900

# Layers of odd lengths, every aggregation, readout, GIN, two and eight contexts, kills and
# faults on the reduced sizes of the layout, whose only visible difference is the WU_CAP limit
BENCHES += top_reduced
top_reduced_TOP      := bw_gnn
top_reduced_MODULE   := test_reduced
top_reduced_DIR      := dv/top
top_reduced_FILES    := +incdir+syn rtl/bw_gnn.f dv/checkers/checkers.f
top_reduced_DEFINES  := BW_SIZE_REDUCED
top_reduced_PLUSARGS := +wu_cap_max=512
top_reduced_TIMEOUT  := 900
$(eval $(call long_part,top_reduced_b,top_reduced,test_abort_and_kill_beside_running test_eight_contexts_weighted \
  test_int8_odd_lengths test_readout_and_gin test_bf16_odd_lengths test_sources_over_many_windows test_lane_and_tile_edges \
  test_spread_mean_self_loops))

# The same tests at full size, outside make test, run with make bench-top_reduced_full
top_reduced_full_TOP      := bw_gnn
top_reduced_full_MODULE   := test_reduced
top_reduced_full_DIR      := dv/top
top_reduced_full_FILES    := $(TOP_FILES)
top_reduced_full_PLUSARGS := +wu_cap_max=4096
top_reduced_full_TIMEOUT  := 900

# Release probe: random tenants of every layer kind on random port timing, with aborts, kills,
# faults and reopens injected into some contexts while the others run, three seeds
BENCHES += top_release
top_release_TOP        := bw_gnn
top_release_MODULE     := test_release
top_release_DIR        := dv/top
top_release_FILES      := $(TOP_FILES)
top_release_TIMEOUT    := 900
top_release_KNOWN_FAIL := test_reopened_limited_hub_pieces

# One seed of the release probe per bench, so that the three run beside each other
$(eval $(call long_part,top_release_b,top_release,test_release_probe/seed=2))
$(eval $(call long_part,top_release_c,top_release,test_release_probe/seed=3))
# The directed read-limited tests run beside the probe seeds
$(eval $(call long_part,top_release_d,top_release,test_reopened_limited_hub_pieces))
$(eval $(call long_part,top_release_f,top_release,test_example_context_rows_miss test_limited_weights_wait_beside_unlimited))
$(eval $(call long_part,top_release_e,top_release,test_release_probe_seed_127))

# The release probe over many more seeds, run with make bench-top_release_long
top_release_long_TOP     := bw_gnn
top_release_long_MODULE  := test_release_long
top_release_long_DIR     := dv/top
top_release_long_FILES   := $(TOP_FILES)
top_release_long_TIMEOUT := 14400

# Faults of a later layer held until the earlier layers of the context complete, and aborts,
# disables, resets and reopens while a fault is held
BENCHES += top_held_faults
top_held_faults_TOP     := bw_gnn
top_held_faults_MODULE  := test_held_faults
top_held_faults_DIR     := dv/top
top_held_faults_FILES   := $(TOP_FILES)
top_held_faults_TIMEOUT := 1500
$(eval $(call long_part,top_held_faults_b,top_held_faults,test_held_slverr_weights test_held_window_weights test_held_earlier_layer_wins \
  test_held_first_fault_kept test_held_colptr test_held_slverr_descriptor))
$(eval $(call bench_part,top_held_faults_c,top_held_faults,test_abort_while_held test_quiesce_while_held test_disable_while_held test_reset_while_held test_reopen_after_held))

# BF16 intervals in split combination beside INT8 and BF16 intervals, joined and split in turn,
# an abort of one side, and BF16 NaN and infinity under MAX on a split side
BENCHES += top_split_bf16
top_split_bf16_TOP     := bw_gnn
top_split_bf16_MODULE  := test_split_bf16
top_split_bf16_DIR     := dv/top
top_split_bf16_FILES   := $(TOP_FILES)
top_split_bf16_TIMEOUT := 1500
$(eval $(call long_part,top_split_bf16_b,top_split_bf16,test_join_split_switch test_abort_bf16_side test_bf16_max_specials_split))

# Interval order in combination: four contexts of BF16 layers on random port timing, an abort
# while AW is held low, and BF16 groups wider than an output-buffer half beside a write-limited
# context
BENCHES += top_combine_order
top_combine_order_TOP        := bw_gnn
top_combine_order_MODULE     := test_combine_order
top_combine_order_DIR        := dv/top
top_combine_order_FILES      := $(TOP_FILES)
top_combine_order_TIMEOUT    := 900
top_combine_order_SKIP_TESTS := test_record_after_rows_mean_readout
$(eval $(call long_part,top_combine_order_b,top_combine_order,test_wide_bf16_groups_write_limited test_order_four_contexts_bf16))

# The record of a BF16 MEAN layer with a readout beside three contexts, on the reduced sizes
BENCHES += top_combine_order_reduced
top_combine_order_reduced_TOP      := bw_gnn
top_combine_order_reduced_MODULE   := test_combine_order
top_combine_order_reduced_DIR      := dv/top
top_combine_order_reduced_FILES    := +incdir+syn rtl/bw_gnn.f dv/checkers/checkers.f
top_combine_order_reduced_DEFINES  := BW_SIZE_REDUCED
top_combine_order_reduced_PLUSARGS := +wu_cap_max=512
top_combine_order_reduced_TIMEOUT  := 600
top_combine_order_reduced_TESTS    := test_record_after_rows_mean_readout

# Reopens right after STATUS shows a context quiesced beside other contexts' output groups, and
# an abort while AW is held low on both ports
BENCHES += top_quiesce_races
top_quiesce_races_TOP     := bw_gnn
top_quiesce_races_MODULE  := test_quiesce_races
top_quiesce_races_DIR     := dv/top
top_quiesce_races_FILES   := $(TOP_FILES)
top_quiesce_races_TIMEOUT := 900
$(eval $(call long_part,top_quiesce_races_b,top_quiesce_races,test_reopen_beside_output_traffic))

# Top-level benches under Verilator share one model, and the build is counted in the time-out
TOP_VERILATOR_BENCHES := $(foreach b,top top_random top_stress top_features top_targets,$(b) $($(b)_PARTS))
$(foreach b,$(TOP_VERILATOR_BENCHES),$(eval $(b)_VERILATOR_BUILD := top))
$(foreach b,$(TOP_VERILATOR_BENCHES),$(eval $(b)_VERILATOR_TIMEOUT := 3600))
$(foreach b,$(TOP_VERILATOR_BENCHES),$(eval $(b)_VERILATOR_JOBS := 4))

# Compile the whole-block model without optimization: one of its generated functions takes
# gcc over twenty minutes at -Os, and the benches that share the model run one layer each
$(foreach b,$(TOP_VERILATOR_BENCHES),$(eval $(b)_VERILATOR_MAKE_ARGS := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0))

# Victims opened late on a fixed 170-cycle memory: reopened after a descriptor fault beside BF16
# layers of two intervals and beside INT8 1,024 to 256 layers, and opened after a reset beside
# a GIN chain and beside work units of 512-byte rows
BENCHES += top_late_victims
top_late_victims_TOP        := bw_gnn
top_late_victims_MODULE     := test_late_victims
top_late_victims_DIR        := dv/top
top_late_victims_FILES      := $(TOP_FILES)
top_late_victims_TIMEOUT    := 1200
$(eval $(call bench_part,top_late_victims_b,top_late_victims,test_victim_beside_wide_row_units))
$(eval $(call bench_part,top_late_victims_c,top_late_victims,test_victim_beside_gin_chain))
$(eval $(call bench_part,top_late_victims_d,top_late_victims,test_victim_after_fault_beside_int8))
$(eval $(call bench_part,top_late_victims_e,top_late_victims,test_victim_open_beside_wide_row_units))
$(eval $(call bench_part,top_late_victims_f,top_late_victims,test_victim_beside_wide_sum_units))
$(eval $(call bench_part,top_late_victims_g,top_late_victims,test_victim_open_beside_wide_sum_units))

# A context alone on a fixed 170-cycle memory, with intervals of more combination than reads:
# read-port utilization at flen_in 500 and the time of an INT8 256 to 256 layer
LONG_BENCHES += top_overlap
top_overlap_TOP     := bw_gnn
top_overlap_MODULE  := test_overlap
top_overlap_DIR     := dv/top
top_overlap_FILES   := $(TOP_FILES)
top_overlap_TIMEOUT := 1500
$(eval $(call bench_part,top_overlap_b,top_overlap,test_utilization_flen_500_alone))

# Four contexts of BF16 layers of the five aggregations in split combination on random port
# timing, on both builds
LONG_BENCHES += top_split_order
top_split_order_TOP     := bw_gnn
top_split_order_MODULE  := test_split_order
top_split_order_DIR     := dv/top
top_split_order_FILES   := $(TOP_FILES)
top_split_order_TIMEOUT := 1500

BENCHES += top_split_order_reduced
top_split_order_reduced_TOP      := bw_gnn
top_split_order_reduced_MODULE   := test_split_order
top_split_order_reduced_DIR      := dv/top
top_split_order_reduced_FILES    := +incdir+syn rtl/bw_gnn.f dv/checkers/checkers.f
top_split_order_reduced_DEFINES  := BW_SIZE_REDUCED
top_split_order_reduced_PLUSARGS := +wu_cap_max=512 +split_nv=16,32
top_split_order_reduced_TIMEOUT  := 900

# Aborts of contexts whose graph reads wait while AR is held low, among eight contexts on the
# reduced sizes
BENCHES += top_graph_read_kill
top_graph_read_kill_TOP      := bw_gnn
top_graph_read_kill_MODULE   := test_graph_read_kill
top_graph_read_kill_DIR      := dv/top
top_graph_read_kill_FILES    := +incdir+syn rtl/bw_gnn.f dv/checkers/checkers.f
top_graph_read_kill_DEFINES  := BW_SIZE_REDUCED
top_graph_read_kill_PLUSARGS := +wu_cap_max=512
top_graph_read_kill_TIMEOUT  := 900
top_graph_read_kill_KNOWN_FAIL := test_abort_graph_read_held
