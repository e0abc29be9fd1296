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

    output wire [ROWS*COLS*`BW_ACC_W-1:0]  result,

    input  wire                            float_mode
);

    // Horizontal links carry activations and flags, vertical links weights
    wire [8*ROWS*(COLS+1)-1:0] a_link;
    wire [ROWS*(COLS+1)-1:0]   valid_link;
    wire [ROWS*(COLS+1)-1:0]   first_link;
    wire [ROWS*(COLS+1)-1:0]   last_link;
    wire [8*(ROWS+1)*COLS-1:0] w_link;

    genvar row;
    genvar col;

    // Copy the format once per row, so one register does not drive every element
    reg  [ROWS-1:0]                      float_row_reg;
    wire [16*ROWS*COLS-1:0]              hold;
    wire [`BW_ACC_W*ROWS*COLS-1:0]       acc;
    wire [`BW_ACC_W*(ROWS/2)*(COLS/2)-1:0] float_sum;
    wire [ROWS*COLS-1:0]                 float_write;
    wire [(ROWS/2)*(COLS/2)-1:0]         float_last;

    always @(posedge clk) begin
        float_row_reg <= {ROWS{float_mode}};
    end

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
                bw_comb_pe #(
                    .HOLD_WEIGHT ((row % 2) != (col % 2))
                ) u_pe (
                    .clk         (clk),
                    .rst_n       (rst_n),
                    .a_in        (a_link[8*(row*(COLS+1)+col) +: 8]),
                    .valid_in    (valid_link[row*(COLS+1)+col]),
                    .first_in    (first_link[row*(COLS+1)+col]),
                    .last_in     (last_link[row*(COLS+1)+col]),
                    .w_in        (w_link[8*(row*COLS+col) +: 8]),
                    .a_out       (a_link[8*(row*(COLS+1)+col+1) +: 8]),
                    .valid_out   (valid_link[row*(COLS+1)+col+1]),
                    .first_out   (first_link[row*(COLS+1)+col+1]),
                    .last_out    (last_link[row*(COLS+1)+col+1]),
                    .w_out       (w_link[8*((row+1)*COLS+col) +: 8]),
                    .result      (result[`BW_ACC_W*(row*COLS+col) +: `BW_ACC_W]),
                    .float_mode  (float_row_reg[row]),
                    .float_sum   (float_sum[`BW_ACC_W*((row/2)*(COLS/2)+col/2) +: `BW_ACC_W]),
                    .float_write (float_write[4*((row/2)*(COLS/2)+col/2) + 2*(row%2) + (col%2)]),
                    .float_final (float_last[(row/2)*(COLS/2)+col/2]),
                    .hold        (hold[16*(row*COLS+col) +: 16]),
                    .acc         (acc[`BW_ACC_W*(row*COLS+col) +: `BW_ACC_W])
                );
            end
        end

        for (row = 0; row < ROWS / 2; row = row + 1) begin : g_cluster_row
            for (col = 0; col < COLS / 2; col = col + 1) begin : g_cluster
                localparam TOP_LEFT     = (2*row)*COLS + 2*col;
                localparam TOP_RIGHT    = TOP_LEFT + 1;
                localparam BOTTOM_LEFT  = TOP_LEFT + COLS;
                localparam BOTTOM_RIGHT = BOTTOM_LEFT + 1;

                bw_comb_cluster u_cluster (
                    .clk          (clk),
                    .rst_n        (rst_n),
                    .float_mode   (float_row_reg[2*row]),
                    .valid_in     (valid_link[(2*row)*(COLS+1)+2*col+1]),
                    .first_in     (first_link[(2*row)*(COLS+1)+2*col+1]),
                    .last_in      (last_link[(2*row)*(COLS+1)+2*col+1]),
                    .act_top      (hold[16*TOP_LEFT +: 16]),
                    .act_bottom   (hold[16*BOTTOM_RIGHT +: 16]),
                    .weight_left  (hold[16*BOTTOM_LEFT +: 16]),
                    .weight_right (hold[16*TOP_RIGHT +: 16]),
                    .acc          ({acc[`BW_ACC_W*BOTTOM_RIGHT +: `BW_ACC_W], acc[`BW_ACC_W*BOTTOM_LEFT +: `BW_ACC_W],
                                    acc[`BW_ACC_W*TOP_RIGHT +: `BW_ACC_W], acc[`BW_ACC_W*TOP_LEFT +: `BW_ACC_W]}),
                    .sum          (float_sum[`BW_ACC_W*(row*(COLS/2)+col) +: `BW_ACC_W]),
                    .write        (float_write[4*(row*(COLS/2)+col) +: 4]),
                    .write_last   (float_last[row*(COLS/2)+col])
                );
            end
        end
    endgenerate

endmodule
