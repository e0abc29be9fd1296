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

    // Multiply the sum by the reciprocal in four partial products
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
        mean_hh_reg <= $signed(acc[31:16]) * $signed({1'b0, recip[32:16]});
        mean_hl_reg <= $signed(acc[31:16]) * $signed({1'b0, recip[15:0]});
        mean_lh_reg <= acc[15:0] * recip[32:16];
        mean_ll_reg <= acc[15:0] * recip[15:0];
        acc1_reg    <= acc;
        mean1_reg   <= mean;
        empty1_reg  <= empty;
        mult1_reg   <= mult;
        shift1_reg  <= shift;
    end

    // Add the middle partial products
    reg signed [64:0] mean_outer_reg;
    reg signed [34:0] mean_middle_reg;
    reg        [`BW_ACC_W-1:0] acc2_reg;
    reg               mean2_reg;
    reg               empty2_reg;
    reg        [15:0] mult2_reg;
    reg        [5:0]  shift2_reg;

    always @(posedge clk) begin
        mean_outer_reg  <= $signed({mean_hh_reg, mean_ll_reg});
        mean_middle_reg <= $signed({{2{mean_hl_reg[32]}}, mean_hl_reg}) + $signed({2'b00, mean_lh_reg});
        acc2_reg        <= acc1_reg;
        mean2_reg       <= mean1_reg;
        empty2_reg      <= empty1_reg;
        mult2_reg       <= mult1_reg;
        shift2_reg      <= shift1_reg;
    end

    // Form the full product
    reg signed [64:0] mean_product_reg;
    reg        [`BW_ACC_W-1:0] acc3_reg;
    reg               mean3_reg;
    reg               empty3_reg;
    reg        [15:0] mult3_reg;
    reg        [5:0]  shift3_reg;

    always @(posedge clk) begin
        mean_product_reg <= mean_outer_reg + ($signed({{14{mean_middle_reg[34]}}, mean_middle_reg}) <<< 16);
        acc3_reg         <= acc2_reg;
        mean3_reg        <= mean2_reg;
        empty3_reg       <= empty2_reg;
        mult3_reg        <= mult2_reg;
        shift3_reg       <= shift2_reg;
    end

    // Round the mean away from zero by 17 bits and pick the aggregated value
    // The low 17 bits of the rounded sum are shifted out
    /* verilator lint_off UNUSEDSIGNAL */
    wire signed [64:0] mean_rounded = mean_product_reg + 65'sd65536 - {64'd0, mean_product_reg[64]};
    /* verilator lint_on UNUSEDSIGNAL */
    wire        [47:0] mean_shifted = mean_rounded[64:17];

    reg signed [47:0] value_reg;
    reg        [15:0] mult4_reg;
    reg        [5:0]  shift4_reg;

    always @(posedge clk) begin
        if (!mean3_reg) begin
            value_reg <= {{16{acc3_reg[31]}}, acc3_reg};
        end else if (empty3_reg) begin
            value_reg <= 48'sd0;
        end else begin
            value_reg <= $signed(mean_shifted);
        end
        mult4_reg  <= mult3_reg;
        shift4_reg <= shift3_reg;
    end

    // Multiply by the requantization factor in three partial products
    reg signed [32:0] scale_high_reg;
    reg        [31:0] scale_mid_reg;
    reg        [31:0] scale_low_reg;
    reg        [5:0]  shift5_reg;

    always @(posedge clk) begin
        scale_high_reg <= $signed(value_reg[47:32]) * $signed({1'b0, mult4_reg});
        scale_mid_reg  <= value_reg[31:16] * mult4_reg;
        scale_low_reg  <= value_reg[15:0] * mult4_reg;
        shift5_reg     <= shift4_reg;
    end

    reg signed [64:0] scale_outer_reg;
    reg        [31:0] scale_middle_reg;
    reg        [5:0]  shift6_reg;

    always @(posedge clk) begin
        scale_outer_reg  <= $signed({scale_high_reg, scale_low_reg});
        scale_middle_reg <= scale_mid_reg;
        shift6_reg       <= shift5_reg;
    end

    reg signed [64:0] scaled_reg;
    reg        [5:0]  shift7_reg;

    always @(posedge clk) begin
        scaled_reg <= scale_outer_reg + $signed({17'd0, scale_middle_reg, 16'd0});
        shift7_reg <= shift6_reg;
    end

    // Round away from zero, then shift and saturate
    wire        [64:0] half_step = (shift7_reg == 6'd0) ? 65'd0 : (65'd1 << (shift7_reg - 6'd1));
    wire        [64:0] bias_down = {64'd0, (shift7_reg != 6'd0) && scaled_reg[64]};

    reg signed [64:0] rounded_reg;
    reg        [5:0]  shift8_reg;

    always @(posedge clk) begin
        rounded_reg <= scaled_reg + $signed(half_step) - $signed(bias_down);
        shift8_reg  <= shift7_reg;
    end

    wire signed [64:0] shifted = rounded_reg >>> shift8_reg;
    wire               too_high = !shifted[64] && (shifted[63:7] != 57'd0);
    wire               too_low  = shifted[64] && (shifted[63:7] != {57{1'b1}});

    reg [7:0] h_reg;

    always @(posedge clk) begin
        if (too_high) begin
            h_reg <= 8'h7F;
        end else if (too_low) begin
            h_reg <= 8'h80;
        end else begin
            h_reg <= shifted[7:0];
        end
    end

    assign h = h_reg;

endmodule
