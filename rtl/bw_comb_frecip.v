// Pipelined binary32 reciprocal of a term count
`include "bw_defs.vh"

module bw_comb_frecip #(
    parameter LATENCY = 33
) (
    input  wire                  clk,
    input  wire [`BW_VTX_W-1:0]  count,
    output wire [31:0]           recip
);

    localparam QUOT_BITS = 25;
    localparam PAD       = LATENCY - QUOT_BITS - 2;

    genvar stage;
    integer bit_index;

    // Normalize the count to [2^23, 2^24)
    reg [4:0] leading;

    always @* begin
        leading = 5'd0;
        for (bit_index = 0; bit_index < `BW_VTX_W; bit_index = bit_index + 1) begin
            if (count[bit_index]) begin
                leading = 5'd23 - bit_index[4:0];
            end
        end
    end

    reg [23:0] divisor_reg;
    reg [7:0]  exp_reg;
    reg        power_reg;
    reg        empty_reg;

    always @(posedge clk) begin
        divisor_reg <= count << leading;
        // The reciprocal's biased exponent is 127 minus the bit length of the count
        exp_reg     <= 8'd103 + {3'd0, leading};
        power_reg   <= (count & (count - 1'b1)) == {`BW_VTX_W{1'b0}};
        empty_reg   <= count == {`BW_VTX_W{1'b0}};
    end

    // One quotient bit of 2^49 / divisor per stage after the leading one
    reg [24:0]          rem_reg           [0:QUOT_BITS-1];
    reg [QUOT_BITS-1:0] quot_reg          [0:QUOT_BITS-1];
    reg [23:0]          divisor_delay_reg [0:QUOT_BITS-1];
    reg [7:0]           exp_delay_reg     [0:QUOT_BITS-1];
    reg                 power_delay_reg   [0:QUOT_BITS-1];
    reg                 empty_delay_reg   [0:QUOT_BITS-1];

    generate
        for (stage = 0; stage < QUOT_BITS; stage = stage + 1) begin : g_stage
            wire [24:0]          rem_in     = (stage == 0) ? ({1'b1, 24'd0} - {1'b0, divisor_reg}) : rem_reg[stage-1];
            // The top bit shifts out after the last stage
            /* verilator lint_off UNUSEDSIGNAL */
            wire [QUOT_BITS-1:0] quot_in    = (stage == 0) ? {QUOT_BITS{1'b0}} : quot_reg[stage-1];
            /* verilator lint_on UNUSEDSIGNAL */
            wire [23:0]          divisor_in = (stage == 0) ? divisor_reg : divisor_delay_reg[stage-1];
            wire [25:0]          shifted    = {rem_in, 1'b0};
            wire [25:0]          difference = shifted - {2'b00, divisor_in};
            wire                 fits       = !difference[25];

            always @(posedge clk) begin
                rem_reg[stage]           <= fits ? difference[24:0] : shifted[24:0];
                quot_reg[stage]          <= {quot_in[QUOT_BITS-2:0], fits};
                divisor_delay_reg[stage] <= divisor_in;
                exp_delay_reg[stage]     <= (stage == 0) ? exp_reg : exp_delay_reg[stage-1];
                power_delay_reg[stage]   <= (stage == 0) ? power_reg : power_delay_reg[stage-1];
                empty_delay_reg[stage]   <= (stage == 0) ? empty_reg : empty_delay_reg[stage-1];
            end
        end
    endgenerate

    // Round to nearest even
    wire [QUOT_BITS-1:0] quotient = quot_reg[QUOT_BITS-1];
    wire                 guard    = quotient[1];
    wire                 sticky   = quotient[0] || (rem_reg[QUOT_BITS-1] != 25'd0);
    wire                 round_up = guard && (sticky || quotient[2]);
    wire [23:0]          rounded  = {1'b1, quotient[24:2]} + {23'd0, round_up};
    wire                 carry    = (rounded == 24'd0);
    wire [7:0]           exponent = exp_delay_reg[QUOT_BITS-1];

    reg [31:0] result_reg;

    always @(posedge clk) begin
        if (empty_delay_reg[QUOT_BITS-1]) begin
            result_reg <= 32'd0;
        end else if (power_delay_reg[QUOT_BITS-1]) begin
            result_reg <= {1'b0, exponent + 8'd1, 23'd0};
        end else if (carry) begin
            result_reg <= {1'b0, exponent + 8'd1, 23'd0};
        end else begin
            result_reg <= {1'b0, exponent, rounded[22:0]};
        end
    end

    // Delay to the latency of the integer reciprocal
    generate
        if (PAD > 0) begin : g_pad
            reg [31:0] pad_reg [0:PAD-1];
            integer    depth;

            always @(posedge clk) begin
                pad_reg[0] <= result_reg;
                for (depth = 1; depth < PAD; depth = depth + 1) begin
                    pad_reg[depth] <= pad_reg[depth-1];
                end
            end

            assign recip = pad_reg[PAD-1];
        end else begin : g_direct
            assign recip = result_reg;
        end
    endgenerate

endmodule
