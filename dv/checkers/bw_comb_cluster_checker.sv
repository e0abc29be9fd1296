// BF16 cluster and array readout checker

module bw_comb_cluster_checker (
  input logic       clk,
  input logic       rst_n,
  input logic [3:0] phase,
  input logic       start,
  input logic [3:0] term,
  input logic [3:0] write
);

  int failures = 0;

  // A held operand lasts four cycles, so a cluster takes a new k at most once every four cycles
  cluster_spacing: assert property (@(posedge clk) disable iff (!rst_n)
    start |-> phase[2:0] == 3'b000)
  else begin
    failures++;
    $error("bw_comb_cluster: operands of two k less than four cycles apart");
  end

  // The adder takes one term per cycle and writes one accumulator per cycle
  one_term: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(term) && $onehot0(write))
  else begin
    failures++;
    $error("bw_comb_cluster: two terms or two writes in one cycle");
  end

endmodule

module bw_comb_array_checker (
  input logic clk,
  input logic rst_n,
  input logic drain_valid,
  input logic row_valid,
  input logic drain_b_valid,
  input logic row_b_valid
);

  int failures = 0;

  row_follows_drain: assert property (@(posedge clk) disable iff (!rst_n)
    drain_valid |-> ##2 row_valid)
  else begin
    failures++;
    $error("bw_comb_array: row readout lost");
  end

  bottom_row_follows_drain: assert property (@(posedge clk) disable iff (!rst_n)
    drain_b_valid |-> ##2 row_b_valid)
  else begin
    failures++;
    $error("bw_comb_array: bottom row readout lost");
  end

  no_row_in_reset: assert property (@(posedge clk)
    !rst_n |=> !row_valid && !row_b_valid)
  else begin
    failures++;
    $error("bw_comb_array: row valid in reset");
  end

endmodule

bind bw_comb_cluster bw_comb_cluster_checker u_cluster_checker (
  .clk   (clk),
  .rst_n (rst_n),
  .phase (phase_reg),
  .start (start),
  .term  (term_reg),
  .write (done_term_reg[3])
);

bind bw_comb_array bw_comb_array_checker u_array_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .drain_valid   (drain_valid),
  .row_valid     (row_valid),
  .drain_b_valid (drain_b_valid),
  .row_b_valid   (row_b_valid)
);
