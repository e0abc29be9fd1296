// Systolic array of four modules, joined or split in two pairs
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_array (
    input  wire                                 clk,
    input  wire                                 rst_n,

    // Unskewed operands of one INT8 k, or one byte of each operand of a BF16 k
    input  wire [`BW_COMB_ROWS*8-1:0]           act,
    input  wire                                 act_valid,
    input  wire                                 act_first,
    input  wire                                 act_last,
    input  wire [`BW_TILE_OUT*8-1:0]            weight,

    // Format of each pair, BF16 when set
    input  wire                                 float_top,
    input  wire                                 float_bottom,

    // Bottom pair runs on its own operands in split mode
    input  wire                                 split,
    input  wire [`BW_COMB_ROWS*4-1:0]           act_b,
    input  wire                                 act_b_valid,
    input  wire                                 act_b_first,
    input  wire                                 act_b_last,
    input  wire [`BW_TILE_OUT*8-1:0]            weight_b,

    // Row readout
    input  wire                                 drain_valid,
    input  wire [`BW_COMB_ROW_W-1:0]            drain_row,
    output wire                                 row_valid,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]    row_data,

    // Row readout of the bottom pair in split mode
    input  wire                                 drain_b_valid,
    input  wire [`BW_COMB_ROW_W-2:0]            drain_b_row,
    output wire                                 row_b_valid,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]    row_b_data
);

    localparam ROWS      = `BW_COMB_ROWS;
    localparam ROW_W     = `BW_COMB_ROW_W;
    localparam COLS      = `BW_TILE_OUT;
    localparam MOD_ROWS  = ROWS / 2;
    localparam MOD_COLS  = COLS / 2;
    localparam ROW_BITS  = COLS * `BW_ACC_W;
    // Each readout step picks one of four sets of rows, by the upper two bits of the row
    localparam SET_W     = ROW_W - 2;

    genvar row;
    genvar stage;

    // Skew activations by row and weights by column
    wire [ROWS*8-1:0] skew_act;
    wire [ROWS-1:0]    skew_valid;
    wire [ROWS-1:0]    skew_first;
    wire [ROWS-1:0]    skew_last;
    wire [COLS*8-1:0] skew_weight;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_comb_skew #(
        .LANES (ROWS),
        .WIDTH (8),
        .FLAGS (1)
    ) u_act_skew (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_in   (act[ROWS*8-1:0]),
        .valid_in  (act_valid),
        .first_in  (act_first),
        .last_in   (act_last),
        .data_out  (skew_act),
        .valid_out (skew_valid),
        .first_out (skew_first),
        .last_out  (skew_last)
    );

    bw_comb_skew #(
        .LANES (COLS),
        .WIDTH (8),
        .FLAGS (0)
    ) u_weight_skew (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_in   (weight[COLS*8-1:0]),
        .valid_in  (1'b0),
        .first_in  (1'b0),
        .last_in   (1'b0),
        .data_out  (skew_weight),
        .valid_out (),
        .first_out (),
        .last_out  ()
    );

    // Skew the bottom pair's own operands as the top pair's, so both pairs keep the joined timing of the upper rows
    wire [MOD_ROWS*8-1:0] skew_b_act;
    wire [MOD_ROWS-1:0]   skew_b_valid;
    wire [MOD_ROWS-1:0]   skew_b_first;
    wire [MOD_ROWS-1:0]   skew_b_last;
    wire [COLS*8-1:0]     skew_b_weight;

    bw_comb_skew #(
        .LANES (MOD_ROWS),
        .WIDTH (8),
        .FLAGS (1)
    ) u_act_b_skew (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_in   (act_b),
        .valid_in  (act_b_valid),
        .first_in  (act_b_first),
        .last_in   (act_b_last),
        .data_out  (skew_b_act),
        .valid_out (skew_b_valid),
        .first_out (skew_b_first),
        .last_out  (skew_b_last)
    );

    bw_comb_skew #(
        .LANES (COLS),
        .WIDTH (8),
        .FLAGS (0)
    ) u_weight_b_skew (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_in   (weight_b),
        .valid_in  (1'b0),
        .first_in  (1'b0),
        .last_in   (1'b0),
        .data_out  (skew_b_weight),
        .valid_out (),
        .first_out (),
        .last_out  ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Select the bottom pair's operands by mode
    wire [MOD_ROWS*8-1:0] bottom_act   = split ? skew_b_act   : skew_act[ROWS*8-1:MOD_ROWS*8];
    wire [MOD_ROWS-1:0]   bottom_valid = split ? skew_b_valid : skew_valid[ROWS-1:MOD_ROWS];
    wire [MOD_ROWS-1:0]   bottom_first = split ? skew_b_first : skew_first[ROWS-1:MOD_ROWS];
    wire [MOD_ROWS-1:0]   bottom_last  = split ? skew_b_last  : skew_last[ROWS-1:MOD_ROWS];
    wire [MOD_COLS*8-1:0] bottom_left_w;
    wire [MOD_COLS*8-1:0] bottom_right_w;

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

    assign bottom_left_w  = split ? skew_b_weight[MOD_COLS*8-1:0]      : left_w_link;
    assign bottom_right_w = split ? skew_b_weight[COLS*8-1:MOD_COLS*8] : right_w_link;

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
        .result    (result_top_left),
        .float_mode (float_top)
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
        .result    (result_top_right),
        .float_mode (float_top)
    );

    bw_comb_module #(
        .ROWS (MOD_ROWS),
        .COLS (MOD_COLS)
    ) u_bottom_left (
        .clk       (clk),
        .rst_n     (rst_n),
        .a_in      (bottom_act),
        .valid_in  (bottom_valid),
        .first_in  (bottom_first),
        .last_in   (bottom_last),
        .w_in      (bottom_left_w),
        .a_out     (bottom_a_link),
        .valid_out (bottom_valid_link),
        .first_out (bottom_first_link),
        .last_out  (bottom_last_link),
        .w_out     (),
        .result    (result_bottom_left),
        .float_mode (float_bottom)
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
        .w_in      (bottom_right_w),
        .a_out     (),
        .valid_out (),
        .first_out (),
        .last_out  (),
        .w_out     (),
        .result    (result_bottom_right),
        .float_mode (float_bottom)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Gather each array row as one vector of sums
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
            localparam [1:0] SET = stage;

            always @(posedge clk) begin
                pick_reg[ROW_BITS*stage +: ROW_BITS] <=
                    rows[ROW_BITS*{{(32-ROW_W){1'b0}}, SET, drain_row[SET_W-1:0]} +: ROW_BITS];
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
        pick_set_reg <= drain_row[ROW_W-1 -: 2];
        row_data_reg <= pick_reg[ROW_BITS*pick_set_reg +: ROW_BITS];
    end

    assign row_valid = row_valid_reg;
    assign row_data  = row_data_reg;

    // Select a bottom row in two registered steps
    reg [4*ROW_BITS-1:0] pick_b_reg;
    reg [1:0]            pick_b_set_reg;
    reg                  pick_b_valid_reg;
    reg [ROW_BITS-1:0]   row_b_data_reg;
    reg                  row_b_valid_reg;

    generate
        for (stage = 0; stage < 4; stage = stage + 1) begin : g_pick_b
            localparam [1:0] SET = stage;

            always @(posedge clk) begin
                pick_b_reg[ROW_BITS*stage +: ROW_BITS] <=
                    rows[ROW_BITS*{{(32-ROW_W){1'b0}}, 1'b1, SET, drain_b_row[SET_W-2:0]} +: ROW_BITS];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            pick_b_valid_reg <= 1'b0;
            row_b_valid_reg  <= 1'b0;
        end else begin
            pick_b_valid_reg <= drain_b_valid;
            row_b_valid_reg  <= pick_b_valid_reg;
        end
        pick_b_set_reg <= drain_b_row[ROW_W-2 -: 2];
        row_b_data_reg <= pick_b_reg[ROW_BITS*pick_b_set_reg +: ROW_BITS];
    end

    assign row_b_valid = row_b_valid_reg;
    assign row_b_data  = row_b_data_reg;

endmodule
