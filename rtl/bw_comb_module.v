// Systolic module of 16 by 32 elements
`include "bw_defs.vh"

module bw_comb_module #(
    parameter ROWS = 16,
    parameter COLS = 32
) (
    input  wire                            clk,
    input  wire                            rst_n,

    input  wire [ROWS*8-1:0]               a_in,
    input  wire [ROWS-1:0]                 valid_in,
    input  wire [ROWS-1:0]                 first_in,
    input  wire [ROWS-1:0]                 last_in,
    input  wire [COLS*8-1:0]               w_in,

    output wire [ROWS*8-1:0]               a_out,
    output wire [ROWS-1:0]                 valid_out,
    output wire [ROWS-1:0]                 first_out,
    output wire [ROWS-1:0]                 last_out,
    output wire [COLS*8-1:0]               w_out,

    output wire [ROWS*COLS*`BW_ACC_W-1:0]  result
);

    // Horizontal links carry activations and flags, vertical links weights
    wire [8*ROWS*(COLS+1)-1:0] a_link;
    wire [ROWS*(COLS+1)-1:0]   valid_link;
    wire [ROWS*(COLS+1)-1:0]   first_link;
    wire [ROWS*(COLS+1)-1:0]   last_link;
    wire [8*(ROWS+1)*COLS-1:0] w_link;

    genvar row;
    genvar col;

    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_row_edge
            assign a_link[8*(row*(COLS+1)) +: 8]   = a_in[8*row +: 8];
            assign valid_link[row*(COLS+1)]        = valid_in[row];
            assign first_link[row*(COLS+1)]        = first_in[row];
            assign last_link[row*(COLS+1)]         = last_in[row];
            assign a_out[8*row +: 8]               = a_link[8*(row*(COLS+1)+COLS) +: 8];
            assign valid_out[row]                  = valid_link[row*(COLS+1)+COLS];
            assign first_out[row]                  = first_link[row*(COLS+1)+COLS];
            assign last_out[row]                   = last_link[row*(COLS+1)+COLS];
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col_edge
            assign w_link[8*col +: 8]             = w_in[8*col +: 8];
            assign w_out[8*col +: 8]              = w_link[8*(ROWS*COLS+col) +: 8];
        end

        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            for (col = 0; col < COLS; col = col + 1) begin : g_col
                bw_comb_pe u_pe (
                    .clk       (clk),
                    .rst_n     (rst_n),
                    .a_in      (a_link[8*(row*(COLS+1)+col) +: 8]),
                    .valid_in  (valid_link[row*(COLS+1)+col]),
                    .first_in  (first_link[row*(COLS+1)+col]),
                    .last_in   (last_link[row*(COLS+1)+col]),
                    .w_in      (w_link[8*(row*COLS+col) +: 8]),
                    .a_out     (a_link[8*(row*(COLS+1)+col+1) +: 8]),
                    .valid_out (valid_link[row*(COLS+1)+col+1]),
                    .first_out (first_link[row*(COLS+1)+col+1]),
                    .last_out  (last_link[row*(COLS+1)+col+1]),
                    .w_out     (w_link[8*((row+1)*COLS+col) +: 8]),
                    .result    (result[`BW_ACC_W*(row*COLS+col) +: `BW_ACC_W])
                );
            end
        end
    endgenerate

endmodule
