// Pipelined reciprocal of the MEAN term count
`include "bw_defs.vh"

module bw_comb_recip (
    input  wire                  clk,
    input  wire [`BW_VTX_W-1:0]  count,
    output wire [32:0]           recip
);

    // One quotient bit of floor(2^32 / count) per stage, most significant first
    localparam STAGES = 33;
    localparam REM_W  = `BW_VTX_W + 1;

    reg [REM_W-1:0]     rem_reg   [0:STAGES-1];
    reg [STAGES-1:0]    quot_reg  [0:STAGES-1];
    reg [`BW_VTX_W-1:0] count_reg [0:STAGES-1];

    genvar stage;

    generate
        for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
            wire [REM_W-1:0]     rem_in   = (stage == 0) ? {REM_W{1'b0}} : rem_reg[stage-1];
            wire [STAGES-1:0]    quot_in  = (stage == 0) ? {STAGES{1'b0}} : quot_reg[stage-1];
            wire [`BW_VTX_W-1:0] count_in = (stage == 0) ? count : count_reg[stage-1];

            // Shift in the next dividend bit; only bit 32 of the dividend is set
            wire                 dividend_bit = (stage == 0);
            wire [REM_W:0]       shifted      = {rem_in, dividend_bit};
            wire [REM_W:0]       difference   = shifted - {2'b00, count_in};
            wire                 fits         = !difference[REM_W];

            always @(posedge clk) begin
                rem_reg[stage]   <= fits ? difference[REM_W-1:0] : shifted[REM_W-1:0];
                quot_reg[stage]  <= (quot_in << 1) | {{(STAGES-1){1'b0}}, fits};
                count_reg[stage] <= count_in;
            end
        end
    endgenerate

    assign recip = quot_reg[STAGES-1];

endmodule
