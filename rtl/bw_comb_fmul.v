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

    // Form two partial products
    reg [35:0] high_reg;
    reg [35:0] low_reg;
    reg [9:0]  exp1_reg;
    reg        sign1_reg;
    reg        nan1_reg;
    reg        inf1_reg;
    reg        zero1_reg;

    always @(posedge clk) begin
        high_reg  <= a_sig * b_sig[23:12];
        low_reg   <= a_sig * b_sig[11:0];
        exp1_reg  <= exp_sum;
        sign1_reg <= a[31] ^ b[31];
        nan1_reg  <= nan;
        inf1_reg  <= inf;
        zero1_reg <= zero;
    end

    // Sum the partial products
    reg [47:0] full_reg;
    reg [9:0]  exp2_reg;
    reg        sign2_reg;
    reg        nan2_reg;
    reg        inf2_reg;
    reg        zero2_reg;

    always @(posedge clk) begin
        full_reg  <= {high_reg, 12'd0} + {12'd0, low_reg};
        exp2_reg  <= exp1_reg;
        sign2_reg <= sign1_reg;
        nan2_reg  <= nan1_reg;
        inf2_reg  <= inf1_reg;
        zero2_reg <= zero1_reg;
    end

    // Normalize and round to nearest even
    wire [23:0] kept      = full_reg[47] ? full_reg[47:24] : full_reg[46:23];
    wire        guard     = full_reg[47] ? full_reg[23] : full_reg[22];
    wire        sticky    = full_reg[47] ? (full_reg[22:0] != 23'd0) : (full_reg[21:0] != 22'd0);
    wire        round_up  = guard && (sticky || kept[0]);
    wire [24:0] rounded   = {1'b0, kept} + {24'd0, round_up};
    wire [9:0]  exp_norm  = exp2_reg + {9'd0, full_reg[47]} + {9'd0, rounded[24]};
    wire [22:0] fraction  = rounded[24] ? rounded[23:1] : rounded[22:0];

    reg [31:0] product_reg;

    // Flush results below the normal range and saturate to infinity above it
    always @(posedge clk) begin
        if (nan2_reg) begin
            product_reg <= CANONICAL_NAN;
        end else if (inf2_reg) begin
            product_reg <= {sign2_reg, 8'hFF, 23'd0};
        end else if (zero2_reg || exp_norm[9] || (exp_norm == 10'd0)) begin
            product_reg <= {sign2_reg, 31'd0};
        end else if (exp_norm >= 10'd255) begin
            product_reg <= {sign2_reg, 8'hFF, 23'd0};
        end else begin
            product_reg <= {sign2_reg, exp_norm[7:0], fraction};
        end
    end

    assign product = product_reg;

endmodule
