// Aggregation reduction of one element to BF16
`include "bw_defs.vh"

module bw_comb_flane (
    input  wire         clk,

    input  wire [31:0]  acc,
    input  wire [31:0]  recip,
    input  wire         mean,
    input  wire         empty,

    output wire [15:0]  h
);

    localparam LATENCY = 9;
    localparam PAD     = LATENCY - 5;

    localparam [15:0] CANONICAL_NAN = 16'h7FC0;

    integer depth;

    // Register the inputs
    // The reciprocal reaches all 32 lanes from one divider, so each lane takes its own copy
    // before the multiplier to keep that fan-out off the multiplier paths.
    reg [31:0] acc0_reg;
    reg [31:0] recip0_reg;
    reg        mean0_reg;
    reg        empty0_reg;

    always @(posedge clk) begin
        acc0_reg   <= acc;
        recip0_reg <= recip;
        mean0_reg  <= mean;
        empty0_reg <= empty;
    end

    // Scale by fp32(1/n) with one rounding
    wire [31:0] scaled;

    bw_comb_fmul u_scale (
        .clk     (clk),
        .a       (acc0_reg),
        .b       (recip0_reg),
        .product (scaled)
    );

    reg [31:0] acc_delay_reg   [0:2];
    reg        mean_delay_reg  [0:2];
    reg        empty_delay_reg [0:2];

    always @(posedge clk) begin
        acc_delay_reg[0]   <= acc0_reg;
        mean_delay_reg[0]  <= mean0_reg;
        empty_delay_reg[0] <= empty0_reg;
        for (depth = 1; depth < 3; depth = depth + 1) begin
            acc_delay_reg[depth]   <= acc_delay_reg[depth-1];
            mean_delay_reg[depth]  <= mean_delay_reg[depth-1];
            empty_delay_reg[depth] <= empty_delay_reg[depth-1];
        end
    end

    // Pick the aggregated value, +0 for a MEAN without terms
    reg [31:0] value_reg;

    always @(posedge clk) begin
        if (!mean_delay_reg[2]) begin
            value_reg <= acc_delay_reg[2];
        end else if (empty_delay_reg[2]) begin
            value_reg <= 32'd0;
        end else begin
            value_reg <= scaled;
        end
    end

    // Round to BF16, nearest even
    wire        value_nan  = (value_reg[30:23] == 8'hFF) && (value_reg[22:0] != 23'd0);
    wire        value_tiny = value_reg[30:23] == 8'd0;
    wire        round_up   = value_reg[15] && ((value_reg[14:0] != 15'd0) || value_reg[16]);

    reg [15:0] h_reg [0:PAD-1];

    always @(posedge clk) begin
        if (value_nan) begin
            h_reg[0] <= CANONICAL_NAN;
        end else if (value_tiny) begin
            h_reg[0] <= {value_reg[31], 15'd0};
        end else begin
            h_reg[0] <= value_reg[31:16] + {15'd0, round_up};
        end
        for (depth = 1; depth < PAD; depth = depth + 1) begin
            h_reg[depth] <= h_reg[depth-1];
        end
    end

    assign h = h_reg[PAD-1];

endmodule
