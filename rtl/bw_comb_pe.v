// Combination processing element
`include "bw_defs.vh"

module bw_comb_pe #(
    parameter HOLD_WEIGHT = 0
) (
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

    output wire [`BW_ACC_W-1:0]  result,

    // BF16 mode: operand hold and binary32 sums from the cluster adder
    input  wire                  float_mode,
    input  wire [`BW_ACC_W-1:0]  float_sum,
    input  wire                  float_write,
    input  wire                  float_final,
    output wire [15:0]           hold,
    output wire [`BW_ACC_W-1:0]  acc
);

    reg  [7:0]           a_reg;
    reg  [7:0]           w_reg;
    reg                  valid_reg;
    reg                  first_reg;
    reg                  last_reg;
    reg  [15:0]          product_reg;
    reg                  product_valid_reg;
    reg                  product_last_reg;
    reg  [`BW_ACC_W-1:0] acc_reg;
    reg  [`BW_ACC_W-1:0] result_reg;

    // Keep one copy of the first flag per byte and select after the add, so the flag neither gates the adder
    // inputs nor drives all 32 bits from one register
    (* keep *) reg [3:0] product_first_reg;

    wire [`BW_ACC_W-1:0] product_wide = {{(`BW_ACC_W - 16){product_reg[15]}}, product_reg};
    wire [`BW_ACC_W-1:0] total        = acc_reg + product_wide;
    wire [`BW_ACC_W-1:0] sum;

    genvar part;

    generate
        for (part = 0; part < 4; part = part + 1) begin : g_first
            assign sum[8*part +: 8] = product_first_reg[part] ? product_wide[8*part +: 8] : total[8*part +: 8];
        end
    endgenerate

    // A BF16 operand arrives low byte first, so the high byte is on the input link when the low one is held
    wire [15:0] operand = (HOLD_WEIGHT != 0) ? {w_in, w_reg} : {a_in, a_reg};

    assign a_out     = a_reg;
    assign valid_out = valid_reg;
    assign first_out = first_reg;
    assign last_out  = last_reg;
    assign w_out     = w_reg;
    assign result    = result_reg;
    assign hold      = product_reg;
    assign acc       = acc_reg;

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

    // Multiply, or hold a whole BF16 operand for the cluster
    always @(posedge clk) begin
        if (!rst_n) begin
            product_valid_reg <= 1'b0;
        end else begin
            product_valid_reg <= valid_reg && !float_mode;
        end
        if (!float_mode) begin
            product_reg <= $signed(a_reg) * $signed(w_reg);
        end else if (valid_reg) begin
            product_reg <= operand;
        end
        product_first_reg <= {4{first_reg}};
        product_last_reg  <= last_reg;
    end

    // Accumulate and hold the finished sum until the next tile ends
    always @(posedge clk) begin
        if (float_write) begin
            acc_reg <= float_sum;
            if (float_final) begin
                result_reg <= float_sum;
            end
        end else if (product_valid_reg) begin
            acc_reg <= sum;
            if (product_last_reg) begin
                result_reg <= sum;
            end
        end
    end

endmodule
