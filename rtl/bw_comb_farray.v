// BF16 array of two by two clusters
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_farray (
    input  wire                                 clk,
    input  wire                                 rst_n,

    // Unskewed operands of one k, at most one k every four cycles
    input  wire [`BW_COMB_ROWS*16-1:0]          act,
    input  wire                                 act_valid,
    input  wire                                 act_first,
    input  wire                                 act_last,
    input  wire [`BW_TILE_OUT*16-1:0]           weight,

    // Row readout
    input  wire                                 drain_valid,
    input  wire [`BW_COMB_ROW_W-1:0]            drain_row,
    output wire                                 row_valid,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]    row_data
);

    localparam ROWS     = `BW_COMB_ROWS / 2;
    localparam COLS     = `BW_TILE_OUT / 2;
    localparam ROW_W    = `BW_COMB_ROW_W;
    localparam ROW_BITS = `BW_TILE_OUT * `BW_ACC_W;
    // Each readout step picks one of four sets of output rows
    localparam SET_W    = ROW_W - 2;

    genvar row;
    genvar col;
    genvar stage;

    // Skew operand pairs by cluster row and column
    wire [ROWS*32-1:0] skew_act;
    wire [ROWS-1:0]    skew_valid;
    wire [ROWS-1:0]    skew_first;
    wire [ROWS-1:0]    skew_last;
    wire [COLS*32-1:0] skew_weight;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_comb_skew #(
        .LANES (ROWS),
        .WIDTH (32),
        .FLAGS (1)
    ) u_act_skew (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_in   (act[ROWS*32-1:0]),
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
        .WIDTH (32),
        .FLAGS (0)
    ) u_weight_skew (
        .clk       (clk),
        .rst_n     (rst_n),
        .data_in   (weight[COLS*32-1:0]),
        .valid_in  (1'b0),
        .first_in  (1'b0),
        .last_in   (1'b0),
        .data_out  (skew_weight),
        .valid_out (),
        .first_out (),
        .last_out  ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Clusters: activations pass right, weights pass down
    // The links past the right and bottom edges are left unread
    /* verilator lint_off UNUSEDSIGNAL */
    wire [32*ROWS*(COLS+1)-1:0] a_link;
    wire [ROWS*(COLS+1)-1:0]    valid_link;
    wire [ROWS*(COLS+1)-1:0]    first_link;
    wire [ROWS*(COLS+1)-1:0]    last_link;
    wire [32*(ROWS+1)*COLS-1:0] w_link;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [128*ROWS*COLS-1:0]    results;

    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_row_edge
            assign a_link[32*(row*(COLS+1)) +: 32] = skew_act[32*row +: 32];
            assign valid_link[row*(COLS+1)]        = skew_valid[row];
            assign first_link[row*(COLS+1)]        = skew_first[row];
            assign last_link[row*(COLS+1)]         = skew_last[row];
        end

        for (col = 0; col < COLS; col = col + 1) begin : g_col_edge
            assign w_link[32*col +: 32] = skew_weight[32*col +: 32];
        end

        for (row = 0; row < ROWS; row = row + 1) begin : g_row
            for (col = 0; col < COLS; col = col + 1) begin : g_col
                bw_comb_cluster u_cluster (
                    .clk       (clk),
                    .rst_n     (rst_n),
                    .a_in      (a_link[32*(row*(COLS+1)+col) +: 32]),
                    .valid_in  (valid_link[row*(COLS+1)+col]),
                    .first_in  (first_link[row*(COLS+1)+col]),
                    .last_in   (last_link[row*(COLS+1)+col]),
                    .w_in      (w_link[32*(row*COLS+col) +: 32]),
                    .a_out     (a_link[32*(row*(COLS+1)+col+1) +: 32]),
                    .valid_out (valid_link[row*(COLS+1)+col+1]),
                    .first_out (first_link[row*(COLS+1)+col+1]),
                    .last_out  (last_link[row*(COLS+1)+col+1]),
                    .w_out     (w_link[32*((row+1)*COLS+col) +: 32]),
                    .result    (results[128*(row*COLS+col) +: 128])
                );
            end
        end
    endgenerate

    // Gather each output row as one vector of sums
    wire [2*ROWS*ROW_BITS-1:0] rows;

    generate
        for (row = 0; row < ROWS; row = row + 1) begin : g_rows
            for (col = 0; col < COLS; col = col + 1) begin : g_pair
                assign rows[ROW_BITS*(2*row) + 64*col +: 64]   = results[128*(row*COLS+col) +: 64];
                assign rows[ROW_BITS*(2*row+1) + 64*col +: 64] = results[128*(row*COLS+col) + 64 +: 64];
            end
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

endmodule
