// BF16 array checker

module bw_comb_farray_checker (
  input logic clk,
  input logic rst_n,
  input logic act_valid,
  input logic drain_valid,
  input logic row_valid
);

  int failures = 0;

  // A cluster steps through four accumulators per k
  act_spacing: assert property (@(posedge clk) disable iff (!rst_n)
    act_valid |=> !act_valid [*3])
  else begin
    failures++;
    $error("bw_comb_farray: operands of two k less than four cycles apart");
  end

  row_follows_drain: assert property (@(posedge clk) disable iff (!rst_n)
    drain_valid |-> ##2 row_valid)
  else begin
    failures++;
    $error("bw_comb_farray: row readout lost");
  end

  no_row_in_reset: assert property (@(posedge clk)
    !rst_n |=> !row_valid)
  else begin
    failures++;
    $error("bw_comb_farray: row valid in reset");
  end

endmodule

module bw_comb_cluster_checker (
  input logic clk,
  input logic rst_n,
  input logic valid_in
);

  int failures = 0;

  cluster_spacing: assert property (@(posedge clk) disable iff (!rst_n)
    valid_in |=> !valid_in [*3])
  else begin
    failures++;
    $error("bw_comb_cluster: operands of two k less than four cycles apart");
  end

endmodule

bind bw_comb_farray bw_comb_farray_checker u_farray_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .act_valid   (act_valid),
  .drain_valid (drain_valid),
  .row_valid   (row_valid)
);

bind bw_comb_cluster bw_comb_cluster_checker u_cluster_checker (
  .clk      (clk),
  .rst_n    (rst_n),
  .valid_in (valid_in)
);
