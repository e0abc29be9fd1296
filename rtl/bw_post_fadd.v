// Binary32 adder
`include "bw_defs.vh"

module bw_post_fadd (
    input  wire         clk,

    input  wire [31:0]  a,
    input  wire [31:0]  b,

    output wire [31:0]  sum
);

    localparam [31:0] CANONICAL_NAN = 32'h7FC0_0000;

    // Classify the operands, subnormal inputs as zero
    wire a_zero = a[30:23] == 8'd0;
    wire b_zero = b[30:23] == 8'd0;
    wire a_inf  = (a[30:23] == 8'hFF) && (a[22:0] == 23'd0);
    wire b_inf  = (b[30:23] == 8'hFF) && (b[22:0] == 23'd0);
    wire a_nan  = (a[30:23] == 8'hFF) && (a[22:0] != 23'd0);
    wire b_nan  = (b[30:23] == 8'hFF) && (b[22:0] != 23'd0);

    wire nan = a_nan || b_nan || (a_inf && b_inf && (a[31] != b[31]));
    wire inf = (a_inf || b_inf) && !nan;

    // Order by magnitude and align the smaller operand
    wire        a_larger     = a[30:0] >= b[30:0];
    wire [31:0] larger       = a_larger ? a : b;
    wire [30:0] smaller      = a_larger ? b[30:0] : a[30:0];
    wire        larger_zero  = a_larger ? a_zero : b_zero;
    wire        smaller_zero = a_larger ? b_zero : a_zero;
    wire [7:0]  exp_diff     = larger[30:23] - smaller[30:23];

    wire [26:0] larger_sig  = larger_zero ? 27'd0 : {1'b1, larger[22:0], 3'd0};
    wire [26:0] smaller_sig = smaller_zero ? 27'd0 : {1'b1, smaller[22:0], 3'd0};
    wire        far         = exp_diff >= 8'd27;
    wire [26:0] lost_mask   = far ? {27{1'b1}} : ((27'd1 << exp_diff[4:0]) - 27'd1);
    wire [26:0] aligned     = far ? 27'd0 : (smaller_sig >> exp_diff[4:0]);
    wire        sticky      = (smaller_sig & lost_mask) != 27'd0;

    reg        nan1_reg;
    reg        inf1_reg;
    reg        inf_sign1_reg;
    reg        sign1_reg;
    reg        subtract1_reg;
    reg        zero_sign1_reg;
    reg [7:0]  exp1_reg;
    reg [26:0] larger1_reg;
    reg [26:0] smaller1_reg;

    always @(posedge clk) begin
        nan1_reg       <= nan;
        inf1_reg       <= inf;
        inf_sign1_reg  <= a_inf ? a[31] : b[31];
        sign1_reg      <= larger[31];
        subtract1_reg  <= a[31] != b[31];
        zero_sign1_reg <= a[31] && b[31];
        exp1_reg       <= larger[30:23];
        larger1_reg    <= larger_sig;
        smaller1_reg   <= {aligned[26:1], aligned[0] | sticky};
    end

    // Add or subtract magnitudes and count leading zeros
    wire [27:0] magnitude = subtract1_reg ? ({1'b0, larger1_reg} - {1'b0, smaller1_reg}) :
                                            ({1'b0, larger1_reg} + {1'b0, smaller1_reg});

    reg [4:0] leading;
    integer   bit_index;

    always @* begin
        leading = 5'd27;
        for (bit_index = 0; bit_index < 27; bit_index = bit_index + 1) begin
            if (magnitude[bit_index]) begin
                leading = 5'd26 - bit_index[4:0];
            end
        end
    end

    reg        nan2_reg;
    reg        inf2_reg;
    reg        sign2_reg;
    reg        zero_sign2_reg;
    reg [7:0]  exp2_reg;
    reg [27:0] magnitude2_reg;
    reg [4:0]  leading2_reg;

    always @(posedge clk) begin
        nan2_reg       <= nan1_reg;
        inf2_reg       <= inf1_reg;
        sign2_reg      <= inf1_reg ? inf_sign1_reg : sign1_reg;
        zero_sign2_reg <= zero_sign1_reg;
        exp2_reg       <= exp1_reg;
        magnitude2_reg <= magnitude;
        leading2_reg   <= leading;
    end

    // Normalize, round to nearest even and flush results below the normal range
    // A sum, or a difference that cancels at most one bit, moves by at most one place and is
    // rounded. A difference that cancels two bits or more comes from exponents at most one
    // apart, so it is exact and takes the long shift without rounding. Both exponents and
    // their range checks are formed beside the rounding add.
    wire        far_shift = magnitude2_reg[27:25] == 3'b000;
    reg  [26:0] near;
    reg  [9:0]  near_exp;

    always @* begin
        if (magnitude2_reg[27]) begin
            near     = {magnitude2_reg[27:2], magnitude2_reg[1] | magnitude2_reg[0]};
            near_exp = {2'b00, exp2_reg} + 10'd1;
        end else if (magnitude2_reg[26]) begin
            near     = magnitude2_reg[26:0];
            near_exp = {2'b00, exp2_reg};
        end else begin
            near     = {magnitude2_reg[25:0], 1'b0};
            near_exp = {2'b00, exp2_reg} - 10'd1;
        end
    end

    wire        round_up    = near[2] && (near[1] || near[0] || near[3]);
    wire [24:0] rounded     = {1'b0, near[26:3]} + {24'd0, round_up};
    wire [9:0]  near_exp_up = near_exp + 10'd1;

    // The leading one and the three bits below the fraction are not kept
    /* verilator lint_off UNUSEDSIGNAL */
    wire [26:0] far_normal = magnitude2_reg[26:0] << leading2_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [9:0]  far_exp    = {2'b00, exp2_reg} - {5'd0, leading2_reg};

    wire near_under    = near_exp[9] || (near_exp == 10'd0);
    wire near_over     = !near_exp[9] && (near_exp >= 10'd255);
    wire near_up_under = near_exp_up[9] || (near_exp_up == 10'd0);
    wire near_up_over  = !near_exp_up[9] && (near_exp_up >= 10'd255);
    wire far_under     = far_exp[9] || (far_exp == 10'd0);

    // Pick the path and its range checks
    wire        under       = far_shift ? far_under : rounded[24] ? near_up_under : near_under;
    wire        over        = !far_shift && (rounded[24] ? near_up_over : near_over);
    wire [7:0]  result_exp  = far_shift ? far_exp[7:0] : rounded[24] ? near_exp_up[7:0] : near_exp[7:0];
    wire [22:0] result_frac = far_shift ? far_normal[25:3] : rounded[24] ? rounded[23:1] : rounded[22:0];

    reg [31:0] sum_reg;

    always @(posedge clk) begin
        if (nan2_reg) begin
            sum_reg <= CANONICAL_NAN;
        end else if (inf2_reg) begin
            sum_reg <= {sign2_reg, 8'hFF, 23'd0};
        end else if (magnitude2_reg == 28'd0) begin
            sum_reg <= {zero_sign2_reg, 31'd0};
        end else if (under) begin
            sum_reg <= {sign2_reg, 31'd0};
        end else if (over) begin
            sum_reg <= {sign2_reg, 8'hFF, 23'd0};
        end else begin
            sum_reg <= {sign2_reg, result_exp, result_frac};
        end
    end

    assign sum = sum_reg;

endmodule
