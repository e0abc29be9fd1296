+incdir+rtl
rtl/bw_fifo.v
rtl/bw_skid.v
rtl/bw_ram_sp.v
rtl/bw_ram_1r1w.v
rtl/bw_clock_gate.v
rtl/bw_host.v
rtl/bw_mpu.v
rtl/bw_marb.v
rtl/bw_rob.v
rtl/bw_cmd.v
rtl/bw_edge.v
rtl/bw_gather.v
rtl/bw_agg.v
rtl/bw_pipe.v
rtl/bw_comb.v
rtl/bw_post.v
rtl/bw_gnn.v
