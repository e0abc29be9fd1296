+incdir+rtl
rtl/bw_fifo.v
rtl/bw_skid.v
rtl/bw_ram_sp.v
rtl/bw_ram_1r1w.v
rtl/bw_clock_gate.v
rtl/bw_host.v
rtl/bw_host_fault.v
rtl/bw_host_held.v
rtl/bw_host_config.v
rtl/bw_host_cq.v
rtl/bw_mpu.v
rtl/bw_mpu_lane.v
rtl/bw_marb_port.v
rtl/bw_marb.v
rtl/bw_rob_write.v
rtl/bw_rob.v
rtl/bw_cmd_check.v
rtl/bw_cmd_vmax.v
rtl/bw_cmd_div.v
rtl/bw_cmd_ring.v
rtl/bw_cmd_plan_layer.v
rtl/bw_cmd_plan_cut.v
rtl/bw_cmd_plan_est.v
rtl/bw_cmd_plan_fetch.v
rtl/bw_cmd_plan.v
rtl/bw_cmd_sched.v
rtl/bw_cmd.v
rtl/bw_edge.v
rtl/bw_edge_out.v
rtl/bw_edge_queue.v
rtl/bw_edge_heads.v
rtl/bw_edge_init.v
rtl/bw_edge_sort.v
rtl/bw_edge_dedup.v
rtl/bw_edge_pick.v
rtl/bw_edge_column.v
rtl/bw_edge_run.v
rtl/bw_edge_beats.v
rtl/bw_edge_flat.v
rtl/bw_edge_start.v
rtl/bw_edge_scan.v
rtl/bw_edge_pair.v
rtl/bw_edge_rows.v
rtl/bw_gather_pick.v
rtl/bw_gather_beat.v
rtl/bw_gather_stage.v
rtl/bw_gather_read.v
rtl/bw_gather_bank.v
rtl/bw_gather.v
rtl/bw_agg_fold.v
rtl/bw_agg_lane.v
rtl/bw_agg_float.v
rtl/bw_agg_core.v
rtl/bw_agg_queue.v
rtl/bw_agg_decode.v
rtl/bw_agg_reorder.v
rtl/bw_agg_intake.v
rtl/bw_agg_scout.v
rtl/bw_agg_count.v
rtl/bw_agg_stages.v
rtl/bw_agg_lanes.v
rtl/bw_agg_report.v
rtl/bw_agg.v
rtl/bw_pipe_half.v
rtl/bw_pipe.v
rtl/bw_comb_pe.v
rtl/bw_comb_skew.v
rtl/bw_comb_module.v
rtl/bw_comb_array.v
rtl/bw_comb_recip.v
rtl/bw_comb_lane.v
rtl/bw_comb_frecip.v
rtl/bw_comb_fmul.v
rtl/bw_comb_flane.v
rtl/bw_comb_cluster.v
rtl/bw_comb_input.v
rtl/bw_comb_fetch.v
rtl/bw_comb_out.v
rtl/bw_comb_seq.v
rtl/bw_comb_plan.v
rtl/bw_comb_side.v
rtl/bw_comb_wbuf.v
rtl/bw_comb.v
rtl/bw_post_fadd.v
rtl/bw_post_flane.v
rtl/bw_post_lane.v
rtl/bw_post_front.v
rtl/bw_post_intake.v
rtl/bw_post_readout.v
rtl/bw_post_done.v
rtl/bw_post_hidden.v
rtl/bw_post_buffer.v
rtl/bw_post.v
rtl/bw_gnn.v
