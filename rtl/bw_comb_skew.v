// Systolic input skew
`include "bw_defs.vh"

module bw_comb_skew #(
    parameter LANES = 32,
    parameter WIDTH = 8,
    parameter FLAGS = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [LANES*WIDTH-1:0] data_in,
    input  wire                   valid_in,
    input  wire                   first_in,
    input  wire                   last_in,
    output wire [LANES*WIDTH-1:0] data_out,
    output wire [LANES-1:0]       valid_out,
    output wire [LANES-1:0]       first_out,
    output wire [LANES-1:0]       last_out
);

    genvar lane;

    // Pass lane 0 straight through
    assign data_out[WIDTH-1:0] = data_in[WIDTH-1:0];
    assign valid_out[0]        = valid_in;
    assign first_out[0]        = first_in;
    assign last_out[0]         = last_in;

    // Sink the reset of a skew without flags
    generate
        if (FLAGS == 0) begin : g_reset_unused
            wire unused_rst_n;
            assign unused_rst_n = rst_n;
        end
    endgenerate

    // Delay lane n by n cycles
    generate
        for (lane = 1; lane < LANES; lane = lane + 1) begin : g_lane
            reg [WIDTH-1:0] data_reg [0:lane-1];
            integer         depth;

            always @(posedge clk) begin
                data_reg[0] <= data_in[WIDTH*lane +: WIDTH];
                for (depth = 1; depth < lane; depth = depth + 1) begin
                    data_reg[depth] <= data_reg[depth-1];
                end
            end

            assign data_out[WIDTH*lane +: WIDTH] = data_reg[lane-1];

            if (FLAGS != 0) begin : g_flags
                reg [lane-1:0] valid_reg;
                reg [lane-1:0] first_reg;
                reg [lane-1:0] last_reg;

                always @(posedge clk) begin
                    if (!rst_n) begin
                        valid_reg <= {lane{1'b0}};
                    end else begin
                        valid_reg[0] <= valid_in;
                        for (depth = 1; depth < lane; depth = depth + 1) begin
                            valid_reg[depth] <= valid_reg[depth-1];
                        end
                    end
                    first_reg[0] <= first_in;
                    last_reg[0]  <= last_in;
                    for (depth = 1; depth < lane; depth = depth + 1) begin
                        first_reg[depth] <= first_reg[depth-1];
                        last_reg[depth]  <= last_reg[depth-1];
                    end
                end

                assign valid_out[lane] = valid_reg[lane-1];
                assign first_out[lane] = first_reg[lane-1];
                assign last_out[lane]  = last_reg[lane-1];
            end else begin : g_no_flags
                assign valid_out[lane] = 1'b0;
                assign first_out[lane] = 1'b0;
                assign last_out[lane]  = 1'b0;
            end
        end
    endgenerate

endmodule
