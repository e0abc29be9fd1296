// Combination tile output
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_out (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Tile ends from the array sequencer
    input  wire                                   tile_end,
    input  wire                                   tile_bf16,
    input  wire                                   tile_split,
    input  wire                                   tile_second,
    input  wire [`BW_FLEN_W-1:0]                  tile_flen_out,
    input  wire [`BW_WUI_W-1:0]                   tile_info,
    input  wire [`BW_VTX_W-1:0]                   tile_vertex,
    input  wire [`BW_COMB_ROW_W:0]                tile_rows,
    input  wire [`BW_FLEN_W-1:0]                  tile_col,
    input  wire                                   tile_iv_last,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      tile_bias,
    input  wire [`BW_COMB_ORDER_W-1:0]            tile_order,
    input  wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0]   other_retired,
    output wire                                   tile_room,
    output wire                                   start_room,
    output wire                                   start_room_split,

    // Row readout of the array
    output wire                                   drain_valid,
    output wire [`BW_COMB_ROW_W-1:0]              drain_row,
    output wire                                   drain_split,
    input  wire                                   row_valid,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      row_data,

    // Accumulator tiles to bw_post
    output wire                                   m_tile_valid,
    input  wire                                   m_tile_ready,
    output wire [`BW_WUI_W-1:0]                   m_tile_info,
    output wire [`BW_VTX_W-1:0]                   m_tile_vertex,
    output wire [`BW_FLEN_W-1:0]                  m_tile_col,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      m_tile_data,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      m_tile_bias,
    output wire                                   m_tile_iv_last,
    output wire                                   m_tile_pass,

    // Tile fully sent or dropped
    output wire                                   retire_valid,
    output wire [`BW_CTX_W-1:0]                   retire_ctx
);

    localparam ROWS        = `BW_COMB_ROWS;
    localparam ROW_W       = `BW_COMB_ROW_W;
    localparam TILE_BITS   = `BW_TILE_OUT * `BW_ACC_W;
    localparam ORDER_W     = `BW_COMB_ORDER_W;
    localparam META_W      = ORDER_W + `BW_WUI_W + 1 + `BW_FLEN_W + `BW_VTX_W + ROW_W + 1 + `BW_FLEN_W + 1 + TILE_BITS;
    localparam META_DEPTH  = 4;
    // Hold three tiles of rows: a tile starts only with room for its rows, and when it starts, the rows of
    // the last two tiles can still be in the FIFO, because a row is read out 69 (BF16 76) cycles after its
    // tile's last k, later than the next tile of 66 or more cycles starts
    localparam DRAIN_DEPTH = 3 * ROWS;
    localparam CREDIT_W    = ROW_W + 2;
    // Cycles from the issue of a tile's last k to the readout of its row 0. A smaller array finishes
    // earlier and holds its results until the next tile ends, so the readout keeps the full-size time.
    localparam DRAIN_LAT   = 69;
    localparam DRAIN_BF16  = 76;
    localparam DRAIN_DEEP  = DRAIN_BF16 - 1;
    localparam INT8_ENTRY  = DRAIN_BF16 - DRAIN_LAT;

    integer index;
    genvar  lane;

    reg                  drain_active_reg;
    reg  [ROW_W-1:0]     drain_row_reg;
    reg                  drain_split_reg;
    reg  [ROW_W:0]       drain_rows_reg;
    reg  [CREDIT_W-1:0]  drain_credit_reg;
    reg                  meta_push_reg;
    wire [$clog2(META_DEPTH+1)-1:0] meta_level;

    assign drain_valid = drain_active_reg;
    assign drain_row   = drain_row_reg;
    assign drain_split = drain_split_reg;
    assign tile_room   = (drain_credit_reg >= {1'b0, tile_rows}) && (meta_level < META_DEPTH - 1) && !meta_push_reg;

    // Start a tile only with room for its rows, and a split tile with room for both of its halves
    wire [$clog2(META_DEPTH+1):0] meta_taken = {1'b0, meta_level} + {{$clog2(META_DEPTH+1){1'b0}}, meta_push_reg};

    assign start_room       = (drain_credit_reg >= ROWS) && (meta_taken < META_DEPTH - 1);
    assign start_room_split = (drain_credit_reg >= ROWS) && (meta_taken < META_DEPTH - 2);


    // Time the readout of each finished tile. Both formats enter the delay line at the end of the tile, a
    // BF16 tile at stage 0 and an INT8 one at stage INT8_ENTRY.
    // A pair changes format only after 128 quiet cycles, so the two entries never meet.
    reg [DRAIN_DEEP-1:0] drain_delay_valid_reg;
    reg [ROW_W:0]        drain_delay_rows_reg [0:DRAIN_DEEP-1];
    reg [DRAIN_DEEP-1:0] drain_delay_split_reg;
    wire                 int_end   = tile_end && !tile_bf16;
    wire                 float_end = tile_end && tile_bf16;

    always @(posedge clk) begin
        if (!rst_n) begin
            drain_delay_valid_reg <= {DRAIN_DEEP{1'b0}};
            drain_active_reg      <= 1'b0;
        end else begin
            for (index = 1; index < DRAIN_DEEP; index = index + 1) begin
                drain_delay_valid_reg[index] <= drain_delay_valid_reg[index-1] || ((index == INT8_ENTRY) && int_end);
            end
            drain_delay_valid_reg[0] <= float_end;
            if (drain_delay_valid_reg[DRAIN_DEEP-1]) begin
                drain_active_reg <= 1'b1;
            end else if (drain_active_reg && ({1'b0, drain_row_reg} == drain_rows_reg - 1'b1)) begin
                drain_active_reg <= 1'b0;
            end
        end
        drain_delay_rows_reg[0]  <= tile_rows;
        drain_delay_split_reg[0] <= tile_split;
        for (index = 1; index < DRAIN_DEEP; index = index + 1) begin
            if ((index == INT8_ENTRY) && int_end) begin
                drain_delay_rows_reg[index]  <= tile_rows;
                drain_delay_split_reg[index] <= tile_split;
            end else begin
                drain_delay_rows_reg[index]  <= drain_delay_rows_reg[index-1];
                drain_delay_split_reg[index] <= drain_delay_split_reg[index-1];
            end
        end
        if (drain_delay_valid_reg[DRAIN_DEEP-1]) begin
            drain_row_reg   <= {ROW_W{1'b0}};
            drain_rows_reg  <= drain_delay_rows_reg[DRAIN_DEEP-1];
            drain_split_reg <= drain_delay_split_reg[DRAIN_DEEP-1];
        end else if (drain_active_reg) begin
            drain_row_reg <= drain_row_reg + 1'b1;
        end
    end

    // Finished rows and their tile descriptions
    wire                 out_fire;
    wire                 out_drop;
    wire                 sums_valid;
    wire [TILE_BITS-1:0] sums_head;
    wire                 sums_pop = out_fire || out_drop;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (TILE_BITS),
        .DEPTH (DRAIN_DEPTH)
    ) u_sums (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (row_valid),
        .s_ready (),
        .s_data  (row_data),
        .m_valid (sums_valid),
        .m_ready (sums_pop),
        .m_data  (sums_head),
        .level   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Reserve room for a tile's rows when its last k is issued
    always @(posedge clk) begin
        if (!rst_n) begin
            drain_credit_reg <= DRAIN_DEPTH[CREDIT_W-1:0];
        end else begin
            drain_credit_reg <= drain_credit_reg - (tile_end ? {1'b0, tile_rows} : {CREDIT_W{1'b0}}) +
                                {{(CREDIT_W-1){1'b0}}, sums_pop};
        end
    end

    reg [`BW_WUI_W-1:0]  meta_info_reg;
    reg                  meta_second_reg;
    reg [`BW_FLEN_W-1:0] meta_flen_out_reg;
    reg [`BW_VTX_W-1:0]  meta_vertex_reg;
    reg [ROW_W:0]        meta_rows_reg;
    reg [`BW_FLEN_W-1:0] meta_col_reg;
    reg                  meta_iv_last_reg;
    reg [ORDER_W-1:0]    meta_order_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            meta_push_reg <= 1'b0;
        end else begin
            meta_push_reg <= tile_end;
        end
        meta_info_reg    <= tile_info;
        meta_second_reg  <= tile_second;
        meta_flen_out_reg <= tile_flen_out;
        meta_vertex_reg  <= tile_vertex;
        meta_rows_reg    <= tile_rows;
        meta_col_reg     <= tile_col;
        meta_iv_last_reg <= tile_iv_last;
        meta_order_reg   <= tile_order;
    end

    // Clear bias lanes past flen_out, which the loader never wrote
    wire [`BW_FLEN_W-1:0] meta_columns  = meta_flen_out_reg - meta_col_reg;
    wire [TILE_BITS-1:0]  bias_masked;

    generate
        for (lane = 0; lane < `BW_TILE_OUT; lane = lane + 1) begin : g_bias_mask
            assign bias_masked[`BW_ACC_W*lane +: `BW_ACC_W] =
                (lane < meta_columns) ? tile_bias[`BW_ACC_W*lane +: `BW_ACC_W] : {`BW_ACC_W{1'b0}};
        end
    endgenerate

    wire              meta_valid;
    wire [META_W-1:0] meta_head;
    wire              meta_pop;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (META_W),
        .DEPTH (META_DEPTH)
    ) u_meta (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (meta_push_reg),
        .s_ready (),
        .s_data  ({meta_order_reg, meta_info_reg, meta_second_reg, meta_flen_out_reg, meta_vertex_reg, meta_rows_reg, meta_col_reg,
                   meta_iv_last_reg, bias_masked}),
        .m_valid (meta_valid),
        .m_ready (meta_pop),
        .m_data  (meta_head),
        .level   (meta_level)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Send one beat per row, dropping rows of a killed context that are not yet offered
    wire [ORDER_W-1:0]    out_order   = meta_head[META_W-1 -: ORDER_W];
    wire [`BW_WUI_W-1:0]  out_info    = meta_head[META_W-ORDER_W-1 -: `BW_WUI_W];
    wire                  out_second  = meta_head[TILE_BITS+1+`BW_FLEN_W+ROW_W+1+`BW_VTX_W+`BW_FLEN_W];
    wire [`BW_FLEN_W-1:0] out_flen_out = meta_head[TILE_BITS+1+`BW_FLEN_W+ROW_W+1+`BW_VTX_W +: `BW_FLEN_W];
    wire [`BW_VTX_W-1:0]  out_base    = meta_head[TILE_BITS+1+`BW_FLEN_W+ROW_W+1 +: `BW_VTX_W];
    wire [ROW_W:0]        out_rows    = meta_head[TILE_BITS+1+`BW_FLEN_W +: ROW_W+1];
    wire [`BW_FLEN_W-1:0] out_col     = meta_head[TILE_BITS+1 +: `BW_FLEN_W];
    wire                  out_iv_last = meta_head[TILE_BITS];
    wire [TILE_BITS-1:0]  out_bias    = meta_head[TILE_BITS-1:0];
    wire [`BW_CTX_W-1:0]  out_ctx     = out_info[`BW_WUI_CTX];

    reg  [ROW_W-1:0] out_row_reg;
    reg        out_offered_reg;

    // Clear sum lanes past flen_out, where a BF16 product of a zero weight can be NaN
    wire [`BW_FLEN_W-1:0] out_columns = out_flen_out - out_col;
    wire [TILE_BITS-1:0]  sums_masked;

    generate
        for (lane = 0; lane < `BW_TILE_OUT; lane = lane + 1) begin : g_sums_mask
            assign sums_masked[`BW_ACC_W*lane +: `BW_ACC_W] =
                (lane < out_columns) ? sums_head[`BW_ACC_W*lane +: `BW_ACC_W] : {`BW_ACC_W{1'b0}};
        end
    endgenerate

    wire out_ready_row = sums_valid && meta_valid;
    wire out_row_last  = ({1'b0, out_row_reg} == out_rows - 1'b1);

    // Hold a tile until the other stream has retired every tile of its context that had ended before it.
    // Those are older, and the other stream's younger tiles wait for this one, so the count never passes the mark.
    // A kill moves the other count ahead by the tiles it retires at once. A beat of a killed tile
    // kept on offer therefore no longer waits, to keep it valid until taken.
    wire [ORDER_W-1:0] order_seen = other_retired[ORDER_W*out_ctx +: ORDER_W] - out_order;
    wire               out_wait   = order_seen[ORDER_W-1] && !ctx_kill[out_ctx];

    assign out_drop = out_ready_row && ctx_kill[out_ctx] && !out_offered_reg;
    assign out_fire = m_tile_valid && m_tile_ready;
    assign meta_pop = (out_fire || out_drop) && out_row_last;

    assign m_tile_valid   = rst_n && out_ready_row && !out_drop && !out_wait;
    assign m_tile_info    = out_info;
    assign m_tile_vertex  = out_base + {{(`BW_VTX_W-ROW_W){1'b0}}, out_row_reg};
    assign m_tile_col     = out_col;
    assign m_tile_data    = sums_masked;
    assign m_tile_bias    = out_bias;
    assign m_tile_iv_last = out_iv_last && out_row_last;
    assign m_tile_pass    = out_second;

    always @(posedge clk) begin
        if (!rst_n) begin
            out_row_reg     <= {ROW_W{1'b0}};
            out_offered_reg <= 1'b0;
        end else begin
            if (meta_pop) begin
                out_row_reg <= {ROW_W{1'b0}};
            end else if (out_fire || out_drop) begin
                out_row_reg <= out_row_reg + 1'b1;
            end
            out_offered_reg <= m_tile_valid && !m_tile_ready;
        end
    end

    assign retire_valid = meta_pop;
    assign retire_ctx   = out_ctx;

endmodule
