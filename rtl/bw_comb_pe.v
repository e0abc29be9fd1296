// Combination processing element
`include "bw_defs.vh"

module bw_comb_pe (
    input  wire                  clk,
    input  wire                  rst_n,

    input  wire [7:0]            a_in,
    input  wire                  valid_in,
    input  wire                  first_in,
    input  wire                  last_in,
    input  wire [7:0]            w_in,

    output wire [7:0]            a_out,
    output wire                  valid_out,
    output wire                  first_out,
    output wire                  last_out,
    output wire [7:0]            w_out,

    output wire [`BW_ACC_W-1:0]  result
);

    reg  [7:0]           a_reg;
    reg  [7:0]           w_reg;
    reg                  valid_reg;
    reg                  first_reg;
    reg                  last_reg;
    reg  [15:0]          product_reg;
    reg                  product_valid_reg;
    reg                  product_first_reg;
    reg                  product_last_reg;
    reg  [`BW_ACC_W-1:0] acc_reg;
    reg  [`BW_ACC_W-1:0] result_reg;

    wire [`BW_ACC_W-1:0] product_wide = {{(`BW_ACC_W - 16){product_reg[15]}}, product_reg};
    wire [`BW_ACC_W-1:0] sum = product_first_reg ? product_wide : acc_reg + product_wide;

    assign a_out     = a_reg;
    assign valid_out = valid_reg;
    assign first_out = first_reg;
    assign last_out  = last_reg;
    assign w_out     = w_reg;
    assign result    = result_reg;

    // Pass operands on
    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= 1'b0;
        end else begin
            valid_reg <= valid_in;
        end
        a_reg     <= a_in;
        w_reg     <= w_in;
        first_reg <= first_in;
        last_reg  <= last_in;
    end

    // Multiply
    always @(posedge clk) begin
        if (!rst_n) begin
            product_valid_reg <= 1'b0;
        end else begin
            product_valid_reg <= valid_reg;
        end
        product_reg       <= $signed(a_reg) * $signed(w_reg);
        product_first_reg <= first_reg;
        product_last_reg  <= last_reg;
    end

    // Accumulate and hold the finished sum until the next tile ends
    always @(posedge clk) begin
        if (product_valid_reg) begin
            acc_reg <= sum;
            if (product_last_reg) begin
                result_reg <= sum;
            end
        end
    end

endmodule
