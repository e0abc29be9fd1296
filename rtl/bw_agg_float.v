// BF16 aggregation lane with a binary32 adder

module bw_agg_float (
    input wire clk,
    input wire advance,

    // Stage 1 operands
    input wire [15:0] feature,
    input wire [15:0] multiplier,

    // Stage 2 operands
    input wire [31:0] acc_in,
    input wire        start,
    input wire [ 1:0] op,

    output wire [31:0] sum
);

  localparam [1:0] OP_ADD = 2'd0;
  localparam [1:0] OP_MAX = 2'd1;

  localparam [31:0] CANONICAL_NAN = 32'h7FC0_0000;

  // Exact product, stage 1
  wire x_sign = feature[15];
  wire [7:0] x_exp = feature[14:7];
  wire [6:0] x_frac = feature[6:0];
  wire m_sign = multiplier[15];
  wire [7:0] m_exp = multiplier[14:7];
  wire [6:0] m_frac = multiplier[6:0];

  wire x_zero = x_exp == 8'd0;
  wire m_zero = m_exp == 8'd0;
  wire x_inf = x_exp == 8'hFF && x_frac == 7'd0;
  wire m_inf = m_exp == 8'hFF && m_frac == 7'd0;
  wire x_nan = x_exp == 8'hFF && x_frac != 7'd0;
  wire m_nan = m_exp == 8'hFF && m_frac != 7'd0;

  wire product_sign = x_sign ^ m_sign;
  wire product_nan = x_nan || m_nan || (x_inf && m_zero) || (m_inf && x_zero);
  wire product_inf = (x_inf || m_inf) && !product_nan;

  wire [15:0] significand = {1'b1, x_frac} * {1'b1, m_frac};
  wire [9:0] product_exp = {2'b00, x_exp} + {2'b00, m_exp} + {9'd0, significand[15]} - 10'd127;
  wire [22:0] product_frac = significand[15] ? {significand[14:0], 8'd0} : {significand[13:0], 9'd0};

  reg [31:0] term_next;
  always @* begin
    if (product_nan) begin
      term_next = CANONICAL_NAN;
    end else if (product_inf || (!product_exp[9] && product_exp >= 10'd255)) begin
      term_next = {product_sign, 8'hFF, 23'd0};
    end else if (x_zero || m_zero || product_exp[9] || product_exp == 10'd0) begin
      term_next = {product_sign, 31'd0};
    end else begin
      term_next = {product_sign, product_exp[7:0], product_frac};
    end
  end

  reg     [31:0] term_reg;

  // Add stage A: specials, order by magnitude, align, compare
  wire    [31:0] a = term_reg;
  wire    [31:0] b = acc_in;

  wire           a_nan = a[30:23] == 8'hFF && a[22:0] != 23'd0;
  wire           b_nan = b[30:23] == 8'hFF && b[22:0] != 23'd0;
  wire           a_inf = a[30:23] == 8'hFF && a[22:0] == 23'd0;
  wire           b_inf = b[30:23] == 8'hFF && b[22:0] == 23'd0;
  wire           a_zero = a[30:23] == 8'd0;
  wire           b_zero = b[30:23] == 8'd0;

  wire           sum_nan = a_nan || b_nan || (a_inf && b_inf && a[31] != b[31]);
  wire           sum_inf = (a_inf || b_inf) && !sum_nan;
  wire           inf_sign = a_inf ? a[31] : b[31];

  wire           a_greater = a[30:0] >= b[30:0];
  wire    [31:0] greater = a_greater ? a : b;
  // Form both exponent differences beside the compare, so only a select follows it
  wire    [ 7:0] exp_a_over_b = a[30:23] - b[30:23];
  wire    [ 7:0] exp_b_over_a = b[30:23] - a[30:23];

  wire    [26:0] greater_sig = (a_greater ? a_zero : b_zero) ? 27'd0 : {1'b1, greater[22:0], 3'd0};
  wire    [26:0] a_sig = a_zero ? 27'd0 : {1'b1, a[22:0], 3'd0};
  wire    [26:0] b_sig = b_zero ? 27'd0 : {1'b1, b[22:0], 3'd0};

  // Align each operand to the other beside the compare, which then only selects one. The
  // running value reaches this stage through the bypass select, so the shift must not wait
  // for the compare. A shift loses a one exactly when it is longer than the trailing zeros
  // of the significand, which are counted from the operand while the exponents subtract.
  reg     [ 4:0] a_trailing;
  reg     [ 4:0] b_trailing;
  integer        bit_index;
  always @* begin
    a_trailing = 5'd26;
    b_trailing = 5'd26;
    for (bit_index = 25; bit_index >= 0; bit_index = bit_index - 1) begin
      if (a_sig[bit_index]) begin
        a_trailing = bit_index[4:0];
      end
      if (b_sig[bit_index]) begin
        b_trailing = bit_index[4:0];
      end
    end
  end

  // Keep both shifted operands, because synthesis otherwise moves the select in front of a
  // single shifter and puts the compare back ahead of the shift
  (* keep *)wire [26:0] b_aligned = (exp_a_over_b >= 8'd27) ? 27'd0 : b_sig >> exp_a_over_b;
  (* keep *)wire [26:0] a_aligned = (exp_b_over_a >= 8'd27) ? 27'd0 : a_sig >> exp_b_over_a;
  (* keep *)wire        b_sticky = !b_zero && (exp_a_over_b > {3'd0, b_trailing});
  (* keep *)wire        a_sticky = !a_zero && (exp_b_over_a > {3'd0, a_trailing});

  wire [26:0] aligned = a_greater ? b_aligned : a_aligned;
  wire        sticky = a_greater ? b_sticky : a_sticky;

  // Order with -0 below +0 for MAX and MIN
  wire [31:0] a_key = a[31] ? ~a : {1'b1, a[30:0]};
  wire [31:0] b_key = b[31] ? ~b : {1'b1, b[30:0]};
  wire        a_above = a_key > b_key;

  reg  [31:0] pass_next;
  always @* begin
    if (start) begin
      pass_next = a;
    end else if (a_nan || b_nan) begin
      pass_next = CANONICAL_NAN;
    end else if (op == OP_MAX) begin
      pass_next = a_above ? a : b;
    end else begin
      pass_next = a_above ? b : a;
    end
  end

  reg stage_a_pass_reg;
  reg [31:0] stage_a_value_reg;
  reg stage_a_nan_reg;
  reg stage_a_inf_reg;
  reg stage_a_sign_reg;
  reg stage_a_subtract_reg;
  reg stage_a_zero_sign_reg;
  reg [7:0] stage_a_exp_reg;
  reg [26:0] stage_a_greater_reg;
  reg [26:0] stage_a_lesser_reg;

  // Add stage B: add or subtract magnitudes, count leading zeros
  wire [27:0] magnitude = stage_a_subtract_reg ?
                          ({1'b0, stage_a_greater_reg} - {1'b0, stage_a_lesser_reg}) :
                          ({1'b0, stage_a_greater_reg} + {1'b0, stage_a_lesser_reg});

  // Anticipate the leading one of a difference from the operands, beside the subtraction.
  // Digit i of greater minus lesser is +1, 0 or -1, and the leading one of the difference sits
  // at the highest digit that is not 0 and is not followed by -1, or one place below it. Stage C
  // makes that last shift. The count matters only for a cancelling subtraction, where the
  // greater operand is the larger one.
  wire [26:0] digit_differs = stage_a_greater_reg ^ stage_a_lesser_reg;
  wire [25:0] digit_borrows = ~stage_a_greater_reg[25:0] & stage_a_lesser_reg[25:0];
  wire [26:0] leading_marks = digit_differs & ~{digit_borrows[25:0], 1'b0};

  reg [4:0] leading;
  integer zero_index;
  always @* begin
    leading = 5'd27;
    for (zero_index = 0; zero_index < 27; zero_index = zero_index + 1) begin
      if (leading_marks[zero_index]) begin
        leading = 5'd26 - zero_index[4:0];
      end
    end
  end

  reg         stage_b_pass_reg;
  reg  [31:0] stage_b_value_reg;
  reg         stage_b_nan_reg;
  reg         stage_b_inf_reg;
  reg         stage_b_sign_reg;
  reg         stage_b_zero_sign_reg;
  reg  [ 7:0] stage_b_exp_reg;
  reg  [27:0] stage_b_magnitude_reg;
  reg  [ 4:0] stage_b_leading_reg;

  // Add stage C: normalize, round to nearest even, flush tiny results
  // A result with two or more leading zeros comes from a subtraction of operands at most one
  // exponent apart, which is exact, so its long normalizing shift is kept apart from the
  // rounding add to shorten the stage. The sticky bit sits in bit 0 of the aligned operand,
  // which keeps rounding exact for subtraction.
  wire [27:0] magnitude_b = stage_b_magnitude_reg;
  wire        carry_out = magnitude_b[27];
  wire        shift_one = !magnitude_b[27] && !magnitude_b[26] && magnitude_b[25];
  wire        exact = !magnitude_b[27] && !magnitude_b[26] && !magnitude_b[25];

  // Round path: carry out, or one place of cancellation
  reg  [26:0] round_normal;
  reg  [ 9:0] round_exp;
  always @* begin
    if (carry_out) begin
      round_normal = {magnitude_b[27:2], magnitude_b[1] | magnitude_b[0]};
      round_exp    = {2'b00, stage_b_exp_reg} + 10'd1;
    end else if (shift_one) begin
      round_normal = {magnitude_b[25:0], 1'b0};
      round_exp    = {2'b00, stage_b_exp_reg} - 10'd1;
    end else begin
      round_normal = magnitude_b[26:0];
      round_exp    = {2'b00, stage_b_exp_reg};
    end
  end

  wire round_up = round_normal[2] && (round_normal[1] || round_normal[0] || round_normal[3]);
  wire [24:0] rounded = {1'b0, round_normal[26:3]} + {24'd0, round_up};
  wire [9:0] round_exp_up = round_exp + 10'd1;

  // Judge both exponents while the rounding add runs
  wire        round_tiny = rounded[24] ? (round_exp_up[9] || round_exp_up == 10'd0) :
                                         (round_exp[9] || round_exp == 10'd0);
  wire        round_huge = rounded[24] ? (!round_exp_up[9] && round_exp_up >= 10'd255) :
                                         (!round_exp[9] && round_exp >= 10'd255);
  wire [7:0] round_field = rounded[24] ? round_exp_up[7:0] : round_exp[7:0];
  wire [22:0] round_frac = rounded[24] ? rounded[23:1] : rounded[22:0];

  // Exact path: long shift by the anticipated count, one place more if it fell short, no rounding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [26:0] exact_shifted = magnitude_b[26:0] << stage_b_leading_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire exact_short = !exact_shifted[26];
  wire [22:0] exact_frac = exact_short ? exact_shifted[24:2] : exact_shifted[25:3];
  wire [9:0] exact_exp = {2'b00, stage_b_exp_reg} - {5'd0, stage_b_leading_reg};
  wire [9:0] exact_exp_down = exact_exp - 10'd1;
  wire        exact_tiny = exact_short ? (exact_exp_down[9] || exact_exp_down == 10'd0) :
                                         (exact_exp[9] || exact_exp == 10'd0);
  wire [7:0] exact_field = exact_short ? exact_exp_down[7:0] : exact_exp[7:0];

  reg [31:0] result_next;
  always @* begin
    if (stage_b_pass_reg) begin
      result_next = stage_b_value_reg;
    end else if (stage_b_nan_reg) begin
      result_next = CANONICAL_NAN;
    end else if (stage_b_inf_reg) begin
      result_next = {stage_b_sign_reg, 8'hFF, 23'd0};
    end else if (magnitude_b == 28'd0) begin
      result_next = {stage_b_zero_sign_reg, 31'd0};
    end else if (exact) begin
      result_next = exact_tiny ? {stage_b_sign_reg, 31'd0} :
                                 {stage_b_sign_reg, exact_field, exact_frac};
    end else if (round_tiny) begin
      result_next = {stage_b_sign_reg, 31'd0};
    end else if (round_huge) begin
      result_next = {stage_b_sign_reg, 8'hFF, 23'd0};
    end else begin
      result_next = {stage_b_sign_reg, round_field, round_frac};
    end
  end

  reg [31:0] sum_reg;

  assign sum = sum_reg;

  always @(posedge clk) begin
    if (advance) begin
      term_reg              <= term_next;

      stage_a_pass_reg      <= start || op != OP_ADD;
      stage_a_value_reg     <= pass_next;
      stage_a_nan_reg       <= sum_nan;
      stage_a_inf_reg       <= sum_inf;
      stage_a_sign_reg      <= sum_inf ? inf_sign : greater[31];
      stage_a_subtract_reg  <= a[31] != b[31];
      stage_a_zero_sign_reg <= a[31] && b[31];
      stage_a_exp_reg       <= greater[30:23];
      stage_a_greater_reg   <= greater_sig;
      stage_a_lesser_reg    <= {aligned[26:1], aligned[0] | sticky};

      stage_b_pass_reg      <= stage_a_pass_reg;
      stage_b_value_reg     <= stage_a_value_reg;
      stage_b_nan_reg       <= stage_a_nan_reg;
      stage_b_inf_reg       <= stage_a_inf_reg;
      stage_b_sign_reg      <= stage_a_sign_reg;
      stage_b_zero_sign_reg <= stage_a_zero_sign_reg;
      stage_b_exp_reg       <= stage_a_exp_reg;
      stage_b_magnitude_reg <= magnitude;
      stage_b_leading_reg   <= leading;

      sum_reg               <= result_next;
    end
  end

endmodule
