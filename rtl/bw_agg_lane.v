// Aggregation lane
`include "bw_defs.vh"

module bw_agg_lane (
    input wire clk,
    input wire advance,

    // Folded terms of the element
    input wire [`BW_FOLD_W-1:0] operand,

    // Stage 2 operands
    input wire [31:0] acc_in,
    input wire        start,
    input wire [ 1:0] op,

    output wire [31:0] sum
);

  localparam [1:0] OP_ADD = 2'd0;
  localparam [1:0] OP_MAX = 2'd1;

  localparam [31:0] SAT_MAX = 32'h7FFF_FFFF;
  localparam [31:0] SAT_MIN = 32'h8000_0000;

  reg [31:0] sum_reg;
  reg [31:0] sum_next;

  wire [26:0] total = operand[`BW_FOLD_W-1-:27];
  wire [31:0] low = operand[98+:32];
  wire [31:0] high = operand[66+:32];
  wire [32:0] low_gap = operand[33+:33];
  wire [32:0] high_gap = operand[32:0];

  // A first term starts from the identity of the operation
  wire [31:0] base = !start ? acc_in : (op == OP_ADD) ? 32'd0 : (op == OP_MAX) ? SAT_MIN : SAT_MAX;

  // Add with the folded bounds, or compare. The sum is used only between the bounds, where it fits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] moved = {base[31], base} + {{6{total[26]}}, total};
  /* verilator lint_on UNUSEDSIGNAL */
  wire under = $signed({base[31], base}) < $signed(low_gap);
  wire over = $signed({base[31], base}) > $signed(high_gap);
  wire [31:0] extreme = {{5{total[26]}}, total};
  wire extreme_gt = $signed(extreme) > $signed(base);

  assign sum = sum_reg;

  always @* begin
    if (op == OP_ADD) begin
      sum_next = under ? low : over ? high : moved[31:0];
    end else if (op == OP_MAX) begin
      sum_next = extreme_gt ? extreme : base;
    end else begin
      sum_next = (extreme_gt || extreme == base) ? base : extreme;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      sum_reg <= sum_next;
    end
  end

endmodule
