// Output requantization of one element
`include "bw_defs.vh"

module bw_post_lane (
    input  wire                  clk,

    input  wire [`BW_ACC_W-1:0]  sum,
    input  wire [`BW_ACC_W-1:0]  bias,
    input  wire [15:0]           mult,
    input  wire [4:0]            shift,
    input  wire                  relu,

    output wire [7:0]            out
);

    // Add bias and saturate to 32 bits
    wire signed [32:0] biased = $signed({sum[31], sum}) + $signed({bias[31], bias});

    reg  signed [31:0] z_reg;
    reg         [15:0] mult1_reg;
    reg         [4:0]  shift1_reg;
    reg                relu1_reg;

    always @(posedge clk) begin
        if (biased[32] != biased[31]) begin
            z_reg <= biased[32] ? 32'sh8000_0000 : 32'sh7FFF_FFFF;
        end else begin
            z_reg <= biased[31:0];
        end
        mult1_reg  <= mult;
        shift1_reg <= shift;
        relu1_reg  <= relu;
    end

    // Multiply in four partial products, one per byte of z
    reg signed [24:0] top_reg;
    reg        [23:0] upper_reg;
    reg        [23:0] middle_reg;
    reg        [23:0] low_reg;
    reg        [4:0]  shift2_reg;
    reg               relu2_reg;

    always @(posedge clk) begin
        top_reg    <= $signed(z_reg[31:24]) * $signed({1'b0, mult1_reg});
        upper_reg  <= z_reg[23:16] * mult1_reg;
        middle_reg <= z_reg[15:8] * mult1_reg;
        low_reg    <= z_reg[7:0] * mult1_reg;
        shift2_reg <= shift1_reg;
        relu2_reg  <= relu1_reg;
    end

    reg signed [48:0] product_reg;
    reg        [30:0] half_step_reg;
    reg        [4:0]  shift3_reg;
    reg               relu3_reg;

    always @(posedge clk) begin
        product_reg   <= $signed({top_reg, 24'd0}) + $signed({9'd0, upper_reg, 16'd0}) +
                         $signed({17'd0, middle_reg, 8'd0}) + $signed({25'd0, low_reg});
        half_step_reg <= (shift2_reg == 5'd0) ? 31'd0 : (31'd1 << (shift2_reg - 5'd1));
        shift3_reg    <= shift2_reg;
        relu3_reg     <= relu2_reg;
    end

    // Round half away from zero, with the half step decoded a stage early
    wire [48:0] half_step = {18'd0, half_step_reg};
    wire [48:0] bias_down = {48'd0, (shift3_reg != 5'd0) && product_reg[48]};

    reg signed [48:0] rounded_reg;
    reg        [4:0]  shift4_reg;
    reg               relu4_reg;

    always @(posedge clk) begin
        rounded_reg <= product_reg + $signed(half_step) - $signed(bias_down);
        shift4_reg  <= shift3_reg;
        relu4_reg   <= relu3_reg;
    end

    // Shift, saturate to 8 bits and apply ReLU
    wire signed [48:0] shifted  = rounded_reg >>> shift4_reg;
    wire               negative = shifted[48];
    wire               too_high = !negative && (shifted[47:7] != 41'd0);
    wire               too_low  = negative && (shifted[47:7] != {41{1'b1}});

    reg [7:0] out_reg;

    always @(posedge clk) begin
        if (negative && relu4_reg) begin
            out_reg <= 8'd0;
        end else if (too_high) begin
            out_reg <= 8'h7F;
        end else if (too_low) begin
            out_reg <= 8'h80;
        end else begin
            out_reg <= shifted[7:0];
        end
    end

    assign out = out_reg;

endmodule
