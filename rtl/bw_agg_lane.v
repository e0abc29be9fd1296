// Aggregation lane

module bw_agg_lane (
    input wire clk,
    input wire advance,

    // Stage 1 operands
    input wire [ 7:0] feature,
    input wire [15:0] multiplier,
    input wire [ 1:0] shift,

    // Stage 2 operands
    input wire [31:0] acc_in,
    input wire        start,
    input wire [ 1:0] op,

    output wire [31:0] sum
);

  localparam [1:0] SHIFT_NONE = 2'd0;
  localparam [1:0] SHIFT_ONE = 2'd1;

  localparam [1:0] OP_ADD = 2'd0;
  localparam [1:0] OP_MAX = 2'd1;

  localparam [31:0] SAT_MAX = 32'h7FFF_FFFF;
  localparam [31:0] SAT_MIN = 32'h8000_0000;

  reg         [24:0] term_reg;
  reg         [24:0] term_next;
  reg         [31:0] sum_reg;
  reg         [31:0] sum_next;

  wire signed [23:0] product = $signed(feature) * $signed(multiplier);

  wire        [31:0] term_wide = {{7{term_reg[24]}}, term_reg};
  wire        [32:0] total = {acc_in[31], acc_in} + {term_wide[31], term_wide};
  wire               term_gt = $signed(term_wide) > $signed(acc_in);

  assign sum = sum_reg;

  // Scale the product
  always @* begin
    case (shift)
      SHIFT_NONE: term_next = {product[23], product};
      SHIFT_ONE:  term_next = {product, 1'b0};
      default:    term_next = {{2{feature[7]}}, feature, 15'd0};
    endcase
  end

  // Accumulate with saturation, or compare
  always @* begin
    if (start) begin
      sum_next = term_wide;
    end else if (op == OP_ADD) begin
      if (total[32] != total[31]) begin
        sum_next = total[32] ? SAT_MIN : SAT_MAX;
      end else begin
        sum_next = total[31:0];
      end
    end else if (op == OP_MAX) begin
      sum_next = term_gt ? term_wide : acc_in;
    end else begin
      sum_next = (term_gt || term_wide == acc_in) ? acc_in : term_wide;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      term_reg <= term_next;
      sum_reg  <= sum_next;
    end
  end

endmodule
