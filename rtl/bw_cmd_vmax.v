// Interval size divider
`include "bw_defs.vh"

module bw_cmd_vmax (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [10:0] flen_in,
    input  wire [10:0] hidden,
    output wire        done,
    output wire [10:0] vmax
);

  localparam integer HALF_LOG2 = $clog2(`BW_PIPE_HALF_GRANULES);
  localparam [3:0] LAST_STEP = HALF_LOG2[3:0];
  localparam [13:0] VMAX_LIMIT = `BW_VMAX;

  reg busy_reg;
  reg done_reg;
  reg [3:0] step_reg;
  reg [7:0] divisor_reg;
  reg [7:0] remainder_reg;
  reg [13:0] quotient_reg;

  // Row length in 16-element groups, 1..128
  wire [7:0] groups = {1'b0, flen_in[10:4]} + {7'd0, |flen_in[3:0]} +
                        {1'b0, hidden[10:4]} + {7'd0, |hidden[3:0]};

  // One restoring step per cycle over the granules of a half, whose only set bit comes first
  wire [8:0] remainder_up = {remainder_reg, step_reg == 4'd0};
  wire fits = (remainder_up >= {1'b0, divisor_reg});
  wire [7:0] remainder_diff = remainder_up[7:0] - divisor_reg;
  wire [7:0] remainder_next = fits ? remainder_diff : remainder_up[7:0];

  assign done = done_reg;
  assign vmax = (quotient_reg >= VMAX_LIMIT) ? VMAX_LIMIT[10:0] : quotient_reg[10:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      done_reg      <= 1'b0;
      step_reg      <= 4'd0;
      divisor_reg   <= 8'd1;
      remainder_reg <= 8'd0;
      quotient_reg  <= 14'd0;
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg      <= 1'b1;
        step_reg      <= 4'd0;
        divisor_reg   <= groups;
        remainder_reg <= 8'd0;
        quotient_reg  <= 14'd0;
      end else if (busy_reg) begin
        remainder_reg <= remainder_next;
        quotient_reg  <= {quotient_reg[12:0], fits};
        step_reg      <= step_reg + 4'd1;
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

endmodule
