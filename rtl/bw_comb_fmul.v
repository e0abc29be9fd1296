// Binary32 multiplier
`include "bw_defs.vh"

module bw_comb_fmul (
    input  wire         clk,

    input  wire [31:0]  a,
    input  wire [31:0]  b,

    output wire [31:0]  product
);

    localparam [31:0] CANONICAL_NAN = 32'h7FC0_0000;

    // Classify the operands
    wire       a_zero = a[30:23] == 8'd0;
    wire       b_zero = b[30:23] == 8'd0;
    wire       a_inf  = (a[30:23] == 8'hFF) && (a[22:0] == 23'd0);
    wire       b_inf  = (b[30:23] == 8'hFF) && (b[22:0] == 23'd0);
    wire       a_nan  = (a[30:23] == 8'hFF) && (a[22:0] != 23'd0);
    wire       b_nan  = (b[30:23] == 8'hFF) && (b[22:0] != 23'd0);
    wire       nan    = a_nan || b_nan || (a_inf && b_zero) || (b_inf && a_zero);
    wire       inf    = (a_inf || b_inf) && !nan;
    wire       zero   = (a_zero || b_zero) && !nan && !inf;
    wire [9:0] exp_sum = {2'b00, a[30:23]} + {2'b00, b[30:23]} - 10'd127;

    wire [23:0] a_sig = {1'b1, a[22:0]};
    wire [23:0] b_sig = {1'b1, b[22:0]};

    // Form eight 12 x 6 partial products, each half of a by each quarter of b
    reg [17:0] part_reg [0:7];

    integer part;

    always @(posedge clk) begin
        for (part = 0; part < 8; part = part + 1) begin
            part_reg[part] <= a_sig[12 * (part / 4) +: 12] * b_sig[6 * (part % 4) +: 6];
        end
    end

    reg [9:0]  exp1_reg;
    reg        sign1_reg;
    reg        nan1_reg;
    reg        inf1_reg;
    reg        zero1_reg;

    always @(posedge clk) begin
        exp1_reg  <= exp_sum;
        sign1_reg <= a[31] ^ b[31];
        nan1_reg  <= nan;
        inf1_reg  <= inf;
        zero1_reg <= zero;
    end

    // Sum the partial products at their weights
    wire [47:0] term [0:7];

    genvar place;

    generate
        for (place = 0; place < 8; place = place + 1) begin : g_term
            assign term[place] = {30'd0, part_reg[place]} << (12 * (place / 4) + 6 * (place % 4));
        end
    endgenerate

    reg [47:0] full_reg;
    reg [7:0]  exp2_reg;
    reg [2:0]  under2_reg;
    reg [2:0]  over2_reg;
    reg        sign2_reg;
    reg        nan2_reg;
    reg        inf2_reg;
    reg        zero2_reg;

    wire [9:0] exp_one = exp1_reg + 10'd1;
    wire [9:0] exp_two = exp1_reg + 10'd2;

    always @(posedge clk) begin
        full_reg   <= term[0] + term[1] + term[2] + term[3] + term[4] + term[5] + term[6] + term[7];
        exp2_reg   <= exp1_reg[7:0];
        under2_reg <= {exp_two[9] || (exp_two == 10'd0), exp_one[9] || (exp_one == 10'd0),
                       exp1_reg[9] || (exp1_reg == 10'd0)};
        over2_reg  <= {exp_two >= 10'd255, exp_one >= 10'd255, exp1_reg >= 10'd255};
        sign2_reg  <= sign1_reg;
        nan2_reg   <= nan1_reg;
        inf2_reg   <= inf1_reg;
        zero2_reg  <= zero1_reg;
    end

    // Normalize and round to nearest even
    wire [23:0] kept      = full_reg[47] ? full_reg[47:24] : full_reg[46:23];
    wire        guard     = full_reg[47] ? full_reg[23] : full_reg[22];
    wire        sticky    = full_reg[47] ? (full_reg[22:0] != 23'd0) : (full_reg[21:0] != 22'd0);
    wire        round_up  = guard && (sticky || kept[0]);
    wire [24:0] rounded   = {1'b0, kept} + {24'd0, round_up};
    wire [22:0] fraction  = rounded[24] ? rounded[23:1] : rounded[22:0];

    // Pick the exponent and its range checks, made a stage early for each of the three steps
    wire        carry     = round_up && (kept == 24'hFF_FFFF);
    wire [1:0]  step      = {1'b0, full_reg[47]} + {1'b0, carry};
    wire [7:0]  exp_norm  = exp2_reg + {6'd0, step};
    wire        under     = under2_reg[step];
    wire        over      = over2_reg[step];

    reg [31:0] product_reg;

    // Flush results below the normal range and saturate to infinity above it
    always @(posedge clk) begin
        if (nan2_reg) begin
            product_reg <= CANONICAL_NAN;
        end else if (inf2_reg) begin
            product_reg <= {sign2_reg, 8'hFF, 23'd0};
        end else if (zero2_reg || under) begin
            product_reg <= {sign2_reg, 31'd0};
        end else if (over) begin
            product_reg <= {sign2_reg, 8'hFF, 23'd0};
        end else begin
            product_reg <= {sign2_reg, exp_norm, fraction};
        end
    end

    assign product = product_reg;

endmodule
