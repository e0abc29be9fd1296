// Restoring divider

module bw_cmd_div #(
    parameter NUM_W = 22,
    parameter DEN_W = 12
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             start,
    input  wire [NUM_W-1:0] numerator,
    input  wire [DEN_W-1:0] denominator,
    output wire             done,
    output wire [NUM_W-1:0] quotient
);

  localparam STEP_W = $clog2(NUM_W + 1);
  localparam [STEP_W-1:0] LAST_STEP = NUM_W - 1;

  reg             busy_reg;
  reg             done_reg;
  reg [STEP_W-1:0] step_reg;
  reg [DEN_W-1:0] divisor_reg;
  reg [DEN_W-1:0] remainder_reg;
  reg [NUM_W-1:0] shift_reg;

  // Take one quotient bit per cycle, dividend bits entering from the top
  wire [  DEN_W:0] remainder_up = {remainder_reg, shift_reg[NUM_W-1]};
  wire             fits = (remainder_up >= {1'b0, divisor_reg});
  wire [DEN_W-1:0] remainder_diff = remainder_up[DEN_W-1:0] - divisor_reg;
  wire [DEN_W-1:0] remainder_next = fits ? remainder_diff : remainder_up[DEN_W-1:0];

  assign done     = done_reg;
  assign quotient = shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      done_reg      <= 1'b0;
      step_reg      <= {STEP_W{1'b0}};
      divisor_reg   <= {{(DEN_W - 1) {1'b0}}, 1'b1};
      remainder_reg <= {DEN_W{1'b0}};
      shift_reg     <= {NUM_W{1'b0}};
    end else begin
      done_reg <= 1'b0;
      if (start) begin
        busy_reg      <= 1'b1;
        step_reg      <= {STEP_W{1'b0}};
        divisor_reg   <= denominator;
        remainder_reg <= {DEN_W{1'b0}};
        shift_reg     <= numerator;
      end else if (busy_reg) begin
        remainder_reg <= remainder_next;
        shift_reg     <= {shift_reg[NUM_W-2:0], fits};
        step_reg      <= step_reg + 1'b1;
        if (step_reg == LAST_STEP) begin
          busy_reg <= 1'b0;
          done_reg <= 1'b1;
        end
      end
    end
  end

endmodule
