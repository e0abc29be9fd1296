// Aggregation reduction of one element to INT8
`include "bw_defs.vh"

module bw_comb_lane (
    input  wire                  clk,

    input  wire [`BW_ACC_W-1:0]  acc,
    input  wire [32:0]           recip,
    input  wire                  mean,
    input  wire                  empty,
    input  wire [15:0]           mult,
    input  wire [5:0]            shift,

    output wire [7:0]            h
);

    // Multiply the sum by the reciprocal in eight partial products of 16 by 8 or 9 bits
    // The products are split because one 16 by 16 product and its carry chain take a whole
    // cycle at the slow corner, leaving nothing for the fan-out of the shared reciprocal.
    reg signed [24:0] mean_hh_a_reg;
    reg signed [25:0] mean_hh_b_reg;
    reg signed [24:0] mean_hl_a_reg;
    reg signed [24:0] mean_hl_b_reg;
    reg        [23:0] mean_lh_a_reg;
    reg        [24:0] mean_lh_b_reg;
    reg        [23:0] mean_ll_a_reg;
    reg        [23:0] mean_ll_b_reg;
    reg        [`BW_ACC_W-1:0] acc0_reg;
    reg               mean0_reg;
    reg               empty0_reg;
    reg        [15:0] mult0_reg;
    reg        [5:0]  shift0_reg;

    always @(posedge clk) begin
        mean_hh_a_reg <= $signed(acc[31:16]) * $signed({1'b0, recip[23:16]});
        mean_hh_b_reg <= $signed(acc[31:16]) * $signed({1'b0, recip[32:24]});
        mean_hl_a_reg <= $signed(acc[31:16]) * $signed({1'b0, recip[7:0]});
        mean_hl_b_reg <= $signed(acc[31:16]) * $signed({1'b0, recip[15:8]});
        mean_lh_a_reg <= acc[15:0] * recip[23:16];
        mean_lh_b_reg <= acc[15:0] * recip[32:24];
        mean_ll_a_reg <= acc[15:0] * recip[7:0];
        mean_ll_b_reg <= acc[15:0] * recip[15:8];
        acc0_reg      <= acc;
        mean0_reg     <= mean;
        empty0_reg    <= empty;
        mult0_reg     <= mult;
        shift0_reg    <= shift;
    end

    // Join them into four partial products of 16 by 16 or 17 bits
    reg signed [32:0] mean_hh_reg;
    reg signed [32:0] mean_hl_reg;
    reg        [32:0] mean_lh_reg;
    reg        [31:0] mean_ll_reg;
    reg        [`BW_ACC_W-1:0] acc1_reg;
    reg               mean1_reg;
    reg               empty1_reg;
    reg        [15:0] mult1_reg;
    reg        [5:0]  shift1_reg;

    always @(posedge clk) begin
        mean_hh_reg <= $signed({{8{mean_hh_a_reg[24]}}, mean_hh_a_reg}) + ($signed({{7{mean_hh_b_reg[25]}}, mean_hh_b_reg}) <<< 8);
        mean_hl_reg <= $signed({{8{mean_hl_a_reg[24]}}, mean_hl_a_reg}) + ($signed({{8{mean_hl_b_reg[24]}}, mean_hl_b_reg}) <<< 8);
        mean_lh_reg <= {9'd0, mean_lh_a_reg} + {mean_lh_b_reg, 8'd0};
        mean_ll_reg <= {8'd0, mean_ll_a_reg} + {mean_ll_b_reg, 8'd0};
        acc1_reg    <= acc0_reg;
        mean1_reg   <= mean0_reg;
        empty1_reg  <= empty0_reg;
        mult1_reg   <= mult0_reg;
        shift1_reg  <= shift0_reg;
    end

    // Sum the partial products in two parts, from bit 16 up and below it
    // Rounding away from zero by 17 bits adds 2^16 and, for a negative product, takes off one.
    // That one borrows out of the low 16 bits only when they are zero, so both reduce to the
    // carry into bit 16 and the low 16 bits of the product are never summed.
    wire              mean_borrow = acc1_reg[31] && (mean_ll_reg[15:0] == 16'd0);

    reg signed [33:0] mean_top_reg;
    // Bit 0 of the low sum is shifted out with the rounding
    /* verilator lint_off UNUSEDSIGNAL */
    reg        [17:0] mean_low_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    reg        [`BW_ACC_W-1:0] acc2_reg;
    reg               mean2_reg;
    reg               empty2_reg;
    reg        [15:0] mult2_reg;
    reg        [5:0]  shift2_reg;

    always @(posedge clk) begin
        mean_top_reg <= $signed({mean_hh_reg[32], mean_hh_reg}) + $signed({{17{mean_hl_reg[32]}}, mean_hl_reg[32:16]}) +
                        $signed({17'd0, mean_lh_reg[32:16]});
        mean_low_reg <= {2'b00, mean_hl_reg[15:0]} + {2'b00, mean_lh_reg[15:0]} + {2'b00, mean_ll_reg[31:16]} +
                        {17'd0, !mean_borrow};
        acc2_reg     <= acc1_reg;
        mean2_reg    <= mean1_reg;
        empty2_reg   <= empty1_reg;
        mult2_reg    <= mult1_reg;
        shift2_reg   <= shift1_reg;
    end

    // Add the carry of the low part and pick the aggregated value
    // Only bits 48 to 17 of the rounded product survive the shift
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [33:0] mean_high  = mean_top_reg + $signed({32'd0, mean_low_reg[17:16]});
    /* verilator lint_on UNUSEDSIGNAL */
    wire        [47:0] mean_value = {mean_high[32:0], mean_low_reg[15:1]};

    reg signed [47:0] value_reg;
    reg        [15:0] mult3_reg;
    reg        [5:0]  shift3_reg;

    always @(posedge clk) begin
        if (!mean2_reg) begin
            value_reg <= {{16{acc2_reg[31]}}, acc2_reg};
        end else if (empty2_reg) begin
            value_reg <= 48'sd0;
        end else begin
            value_reg <= $signed(mean_value);
        end
        mult3_reg  <= mult2_reg;
        shift3_reg <= shift2_reg;
    end

    // Multiply by the requantization factor in six partial products of 16 by 8 bits
    reg signed [24:0] scale_high_a_reg;
    reg signed [24:0] scale_high_b_reg;
    reg        [23:0] scale_mid_a_reg;
    reg        [23:0] scale_mid_b_reg;
    reg        [23:0] scale_low_a_reg;
    reg        [23:0] scale_low_b_reg;
    reg        [5:0]  shift4_reg;

    always @(posedge clk) begin
        scale_high_a_reg <= $signed(value_reg[47:32]) * $signed({1'b0, mult3_reg[7:0]});
        scale_high_b_reg <= $signed(value_reg[47:32]) * $signed({1'b0, mult3_reg[15:8]});
        scale_mid_a_reg  <= value_reg[31:16] * mult3_reg[7:0];
        scale_mid_b_reg  <= value_reg[31:16] * mult3_reg[15:8];
        scale_low_a_reg  <= value_reg[15:0] * mult3_reg[7:0];
        scale_low_b_reg  <= value_reg[15:0] * mult3_reg[15:8];
        shift4_reg       <= shift3_reg;
    end

    // Join them into three partial products of 16 by 16 bits
    reg signed [32:0] scale_high_reg;
    reg        [31:0] scale_mid_reg;
    reg        [31:0] scale_low_reg;
    reg        [5:0]  shift5_reg;

    always @(posedge clk) begin
        scale_high_reg <= $signed({{8{scale_high_a_reg[24]}}, scale_high_a_reg}) +
                          ($signed({{8{scale_high_b_reg[24]}}, scale_high_b_reg}) <<< 8);
        scale_mid_reg  <= {8'd0, scale_mid_a_reg} + {scale_mid_b_reg, 8'd0};
        scale_low_reg  <= {8'd0, scale_low_a_reg} + {scale_low_b_reg, 8'd0};
        shift5_reg     <= shift4_reg;
    end

    // Add the low and middle partial products
    reg signed [32:0] scale_top_reg;
    reg        [32:0] scale_sum_reg;
    reg        [15:0] scale_bottom_reg;
    reg        [5:0]  shift6_reg;

    always @(posedge clk) begin
        scale_top_reg    <= scale_high_reg;
        scale_sum_reg    <= {1'b0, scale_mid_reg} + {17'd0, scale_low_reg[31:16]};
        scale_bottom_reg <= scale_low_reg[15:0];
        shift6_reg       <= shift5_reg;
    end

    // Add the high partial product
    // The scaled value fits in 65 bits, so the top bit of the sum is a copy of its sign
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [33:0] scale_upper = $signed({scale_top_reg[32], scale_top_reg}) +
                                     $signed({17'd0, scale_sum_reg[32:16]});
    /* verilator lint_on UNUSEDSIGNAL */

    reg signed [64:0] scaled_reg;
    reg        [5:0]  shift7_reg;

    always @(posedge clk) begin
        scaled_reg <= {scale_upper[32:0], scale_sum_reg[15:0], scale_bottom_reg};
        shift7_reg <= shift6_reg;
    end

    // Shift twice the value right by the shift count, round half away from zero and saturate
    // The shifted value keeps one bit below the result, so rounding needs only that bit, a
    // borrow for negative values whose shifted-out bits are zero, and a 10-bit add.
    wire signed [65:0] doubled    = {scaled_reg, 1'b0};
    wire signed [65:0] halved     = doubled >>> shift7_reg;
    wire        [65:0] low_mask   = ~({66{1'b1}} << shift7_reg);
    wire               low_zero   = (doubled & low_mask) == 66'd0;
    wire               round_less = (shift7_reg != 6'd0) && scaled_reg[64] && low_zero;
    wire               fits       = (halved[65:9] == {57{1'b0}}) || (halved[65:9] == {57{1'b1}});
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [10:0] rounded    = $signed({halved[9], halved[9:0]}) + 11'sd1 - $signed({10'd0, round_less});
    /* verilator lint_on UNUSEDSIGNAL */
    wire signed [9:0]  result     = rounded[10:1];

    reg [7:0] h_reg;

    always @(posedge clk) begin
        if (!fits) begin
            h_reg <= halved[65] ? 8'h80 : 8'h7F;
        end else if (result > 10'sd127) begin
            h_reg <= 8'h7F;
        end else if (result < -10'sd128) begin
            h_reg <= 8'h80;
        end else begin
            h_reg <= result[7:0];
        end
    end

    assign h = h_reg;

endmodule
