// BF16 output of one element
`include "bw_defs.vh"

module bw_post_flane (
    input  wire         clk,

    input  wire [31:0]  sum,
    input  wire [31:0]  bias,
    input  wire         relu,

    output wire [15:0]  out
);

    localparam [15:0] CANONICAL_NAN = 16'h7FC0;

    // Add the bias in binary32
    wire [31:0] z;

    bw_post_fadd u_bias (
        .clk (clk),
        .a   (sum),
        .b   (bias),
        .sum (z)
    );

    reg relu_delay_reg [0:2];

    always @(posedge clk) begin
        relu_delay_reg[0] <= relu;
        relu_delay_reg[1] <= relu_delay_reg[0];
        relu_delay_reg[2] <= relu_delay_reg[1];
    end

    // Apply ReLU, which passes NaN and turns -0 into +0
    wire       z_nan = (z[30:23] == 8'hFF) && (z[22:0] != 23'd0);

    reg [31:0] active_reg;

    always @(posedge clk) begin
        if (relu_delay_reg[2] && z[31] && !z_nan) begin
            active_reg <= 32'd0;
        end else begin
            active_reg <= z;
        end
    end

    // Round to BF16, nearest even
    wire active_nan  = (active_reg[30:23] == 8'hFF) && (active_reg[22:0] != 23'd0);
    wire active_tiny = active_reg[30:23] == 8'd0;
    wire round_up    = active_reg[15] && ((active_reg[14:0] != 15'd0) || active_reg[16]);

    reg [15:0] out_reg;

    always @(posedge clk) begin
        if (active_nan) begin
            out_reg <= CANONICAL_NAN;
        end else if (active_tiny) begin
            out_reg <= {active_reg[31], 15'd0};
        end else begin
            out_reg <= active_reg[31:16] + {15'd0, round_up};
        end
    end

    assign out = out_reg;

endmodule
