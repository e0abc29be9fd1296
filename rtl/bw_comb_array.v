// Joined 32 by 64 systolic array
`include "bw_defs.vh"

module bw_comb_array (
    input  wire                                 clk,
    input  wire                                 rst_n,

    // Unskewed operands of one k
    input  wire [32*8-1:0]                      act,
    input  wire                                 act_valid,
    input  wire                                 act_first,
    input  wire                                 act_last,
    input  wire [`BW_TILE_OUT*8-1:0]            weight,

    // Row readout
    input  wire                                 drain_valid,
    input  wire [4:0]                           drain_row,
    output wire                                 row_valid,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]    row_data
);

    localparam ROWS      = 32;
    localparam COLS      = `BW_TILE_OUT;
    localparam MOD_ROWS  = 16;
    localparam MOD_COLS  = 32;
    localparam ROW_BITS  = COLS * `BW_ACC_W;

    genvar row;
    genvar col;
    genvar stage;

    // Skew activations by row and weights by column
    wire [ROWS*8-1:0] skew_act;
    wire [ROWS-1:0]   skew_valid;
    wire [ROWS-1:0]   skew_first;
    wire [ROWS-1:0]   skew_last;
    wire [COLS*8-1:0] skew_weight;

    assign skew_act[7:0] = act[7:0];
    assign skew_valid[0] = act_valid;
    assign skew_first[0] = act_first;
    assign skew_last[0]  = act_last;

    generate
        for (row = 1; row < ROWS; row = row + 1) begin : g_act_skew
            reg [7:0]     data_reg [0:row-1];
            reg [row-1:0] valid_reg;
            reg [row-1:0] first_reg;
            reg [row-1:0] last_reg;
            integer       depth;

            always @(posedge clk) begin
                if (!rst_n) begin
                    valid_reg <= {row{1'b0}};
                end else begin
                    valid_reg[0] <= act_valid;
                    for (depth = 1; depth < row; depth = depth + 1) begin
                        valid_reg[depth] <= valid_reg[depth-1];
                    end
                end
                data_reg[0]  <= act[8*row +: 8];
                first_reg[0] <= act_first;
                last_reg[0]  <= act_last;
                for (depth = 1; depth < row; depth = depth + 1) begin
                    data_reg[depth]  <= data_reg[depth-1];
                    first_reg[depth] <= first_reg[depth-1];
                    last_reg[depth]  <= last_reg[depth-1];
                end
            end

            assign skew_act[8*row +: 8] = data_reg[row-1];
            assign skew_valid[row]      = valid_reg[row-1];
            assign skew_first[row]      = first_reg[row-1];
            assign skew_last[row]       = last_reg[row-1];
        end

        assign skew_weight[7:0] = weight[7:0];

        for (col = 1; col < COLS; col = col + 1) begin : g_weight_skew
            reg [7:0] data_reg [0:col-1];
            integer   depth;

            always @(posedge clk) begin
                data_reg[0] <= weight[8*col +: 8];
                for (depth = 1; depth < col; depth = depth + 1) begin
                    data_reg[depth] <= data_reg[depth-1];
                end
            end

            assign skew_weight[8*col +: 8] = data_reg[col-1];
        end
    endgenerate

    // Join four modules: activations pass right, weights pass down
    wire [MOD_ROWS*8-1:0]                  top_a_link;
    wire [MOD_ROWS-1:0]                    top_valid_link;
    wire [MOD_ROWS-1:0]                    top_first_link;
    wire [MOD_ROWS-1:0]                    top_last_link;
    wire [MOD_ROWS*8-1:0]                  bottom_a_link;
    wire [MOD_ROWS-1:0]                    bottom_valid_link;
    wire [MOD_ROWS-1:0]                    bottom_first_link;
    wire [MOD_ROWS-1:0]                    bottom_last_link;
    wire [MOD_COLS*8-1:0]                  left_w_link;
    wire [MOD_COLS*8-1:0]                  right_w_link;
    wire [MOD_ROWS*MOD_COLS*`BW_ACC_W-1:0] result_top_left;
    wire [MOD_ROWS*MOD_COLS*`BW_ACC_W-1:0] result_top_right;
    wire [MOD_ROWS*MOD_COLS*`BW_ACC_W-1:0] result_bottom_left;
    wire [MOD_ROWS*MOD_COLS*`BW_ACC_W-1:0] result_bottom_right;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_comb_module #(
        .ROWS (MOD_ROWS),
        .COLS (MOD_COLS)
    ) u_top_left (
        .clk       (clk),
        .rst_n     (rst_n),
        .a_in      (skew_act[MOD_ROWS*8-1:0]),
        .valid_in  (skew_valid[MOD_ROWS-1:0]),
        .first_in  (skew_first[MOD_ROWS-1:0]),
        .last_in   (skew_last[MOD_ROWS-1:0]),
        .w_in      (skew_weight[MOD_COLS*8-1:0]),
        .a_out     (top_a_link),
        .valid_out (top_valid_link),
        .first_out (top_first_link),
        .last_out  (top_last_link),
        .w_out     (left_w_link),
        .result    (result_top_left)
    );

    bw_comb_module #(
        .ROWS (MOD_ROWS),
        .COLS (MOD_COLS)
    ) u_top_right (
        .clk       (clk),
        .rst_n     (rst_n),
        .a_in      (top_a_link),
        .valid_in  (top_valid_link),
        .first_in  (top_first_link),
        .last_in   (top_last_link),
        .w_in      (skew_weight[COLS*8-1:MOD_COLS*8]),
        .a_out     (),
        .valid_out (),
        .first_out (),
        .last_out  (),
        .w_out     (right_w_link),
        .result    (result_top_right)
    );

    bw_comb_module #(
        .ROWS (MOD_ROWS),
        .COLS (MOD_COLS)
    ) u_bottom_left (
        .clk       (clk),
        .rst_n     (rst_n),
        .a_in      (skew_act[ROWS*8-1:MOD_ROWS*8]),
        .valid_in  (skew_valid[ROWS-1:MOD_ROWS]),
        .first_in  (skew_first[ROWS-1:MOD_ROWS]),
        .last_in   (skew_last[ROWS-1:MOD_ROWS]),
        .w_in      (left_w_link),
        .a_out     (bottom_a_link),
        .valid_out (bottom_valid_link),
        .first_out (bottom_first_link),
        .last_out  (bottom_last_link),
        .w_out     (),
        .result    (result_bottom_left)
    );

    bw_comb_module #(
        .ROWS (MOD_ROWS),
        .COLS (MOD_COLS)
    ) u_bottom_right (
        .clk       (clk),
        .rst_n     (rst_n),
        .a_in      (bottom_a_link),
        .valid_in  (bottom_valid_link),
        .first_in  (bottom_first_link),
        .last_in   (bottom_last_link),
        .w_in      (right_w_link),
        .a_out     (),
        .valid_out (),
        .first_out (),
        .last_out  (),
        .w_out     (),
        .result    (result_bottom_right)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Gather each array row as one vector of 64 sums
    wire [ROWS*ROW_BITS-1:0] rows;

    generate
        for (row = 0; row < MOD_ROWS; row = row + 1) begin : g_rows
            assign rows[ROW_BITS*row +: ROW_BITS] =
                {result_top_right[MOD_COLS*`BW_ACC_W*row +: MOD_COLS*`BW_ACC_W],
                 result_top_left[MOD_COLS*`BW_ACC_W*row +: MOD_COLS*`BW_ACC_W]};
            assign rows[ROW_BITS*(row+MOD_ROWS) +: ROW_BITS] =
                {result_bottom_right[MOD_COLS*`BW_ACC_W*row +: MOD_COLS*`BW_ACC_W],
                 result_bottom_left[MOD_COLS*`BW_ACC_W*row +: MOD_COLS*`BW_ACC_W]};
        end
    endgenerate

    // Select a row in two registered steps
    reg [4*ROW_BITS-1:0] pick_reg;
    reg [1:0]            pick_set_reg;
    reg                  pick_valid_reg;
    reg [ROW_BITS-1:0]   row_data_reg;
    reg                  row_valid_reg;

    generate
        for (stage = 0; stage < 4; stage = stage + 1) begin : g_pick
            always @(posedge clk) begin
                pick_reg[ROW_BITS*stage +: ROW_BITS] <= rows[ROW_BITS*(8*stage + {29'd0, drain_row[2:0]}) +: ROW_BITS];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            pick_valid_reg <= 1'b0;
            row_valid_reg  <= 1'b0;
        end else begin
            pick_valid_reg <= drain_valid;
            row_valid_reg  <= pick_valid_reg;
        end
        pick_set_reg <= drain_row[4:3];
        row_data_reg <= pick_reg[ROW_BITS*pick_set_reg +: ROW_BITS];
    end

    assign row_valid = row_valid_reg;
    assign row_data  = row_data_reg;

endmodule
