dv/checkers/bw_agg_checker.sv
dv/checkers/bw_cmd_checker.sv
dv/checkers/bw_comb_checker.sv
dv/checkers/bw_comb_cluster_checker.sv
dv/checkers/bw_edge_checker.sv
dv/checkers/bw_gather_checker.sv
dv/checkers/bw_host_checker.sv
dv/checkers/bw_leaf_checker.sv
dv/checkers/bw_marb_checker.sv
dv/checkers/bw_mpu_checker.sv
dv/checkers/bw_pipe_checker.sv
dv/checkers/bw_post_checker.sv
dv/checkers/bw_rob_checker.sv
