// Post unit input and group placement
`include "bw_defs.vh"
`include "bw_post_tile.vh"

module bw_post_front #(
    parameter DEPTH = 8
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Accumulator tiles from bw_comb
    input  wire                                   s_tile_valid,
    output wire                                   s_tile_ready,
    input  wire [`BW_WUI_W-1:0]                   s_tile_info,
    input  wire [`BW_VTX_W-1:0]                   s_tile_vertex,
    input  wire [`BW_FLEN_W-1:0]                  s_tile_col,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      s_tile_data,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      s_tile_bias,
    input  wire                                   s_tile_iv_last,
    input  wire                                   s_tile_pass,

    // Beat with its place in its group, taken by the caller
    output wire                                   beat_valid,
    input  wire                                   beat_take,
    output wire                                   beat_killed,
    output wire [`BW_CTX_W-1:0]                   beat_ctx,
    output wire                                   beat_first,
    output wire                                   beat_last,
    output wire [10:0]                            beat_span,
    output wire [5:0]                             beat_off,
    output wire [5:0]                             beat_final,
    output wire [15:0]                            beat_rel_byte,
    output wire [6:0]                             beat_bytes,
    output wire                                   beat_fold,
    output wire                                   beat_init,
    output wire                                   beat_max,
    output wire [`BW_POST_TILE_W-1:0]             beat_tile,
    output wire                                   beat_layer_end,
    output wire [1:0]                             beat_ro_mode,
    output wire [`BW_OFF_W-1:0]                   beat_ro_ptr,
    output wire [`BW_VTX_W-1:0]                   beat_ro_count,
    output wire [`BW_FLEN_W-1:0]                  beat_flen,
    output wire [`BW_OFF_W-1:0]                   beat_x_out,
    output wire [`BW_OFF_W-1:0]                   beat_product,
    output wire [`BW_RING_W-1:0]                  beat_ring,
    output wire [15:0]                            beat_mult,
    output wire [4:0]                             beat_shift,
    output wire                                   beat_relu,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      beat_data,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      beat_bias,
    output wire                                   beat_float,
    output wire                                   beat_sub,
    output wire                                   beat_sub_last,
    output wire                                   beat_hidden,
    output wire                                   beat_half,
    output wire [`BW_VOFF_W-1:0]                  beat_voff,
    output wire [`BW_VOFF_W-1:0]                  beat_col,
    output wire [`BW_POST_MASK_W-1:0]             beat_mask,
    output wire                                   beat_iv_last,

    // Beat taken into the queues
    output wire                                   beat_enter
);

    localparam TILE_BITS = `BW_TILE_OUT * `BW_ACC_W;
    localparam ROWS      = `BW_PIPE_ELEMS;
    localparam ROW_W     = $clog2(ROWS);
    localparam COL_W     = $clog2(`BW_TILE_OUT);
    localparam FLANES    = `BW_TILE_OUT / 2;
    localparam TILE_W    = `BW_POST_TILE_W;
    localparam MASK_W    = `BW_POST_MASK_W;
    localparam [6:0] TILE_BYTES = `BW_TILE_OUT;

    genvar group;

    // Hold the wide data until its beat is taken
    wire data_ready;
    wire data_valid;
    wire data_pop;

    // Accept a beat of a killed context also while the queues are full, and drop it then, so a kill
    // never waits for the beats ahead of it in this front. The ready that a kill gives comes a cycle
    // after the offer, from a register, to keep the kill lookup off the port's ready and the queue
    // write. A killed beat taken into the queues is dead there.
    reg  killed_offer_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            killed_offer_reg <= 1'b0;
        end else begin
            killed_offer_reg <= s_tile_valid && !s_tile_ready && ctx_kill[s_tile_info[`BW_WUI_CTX]];
        end
    end

    assign s_tile_ready = rst_n && (data_ready || killed_offer_reg);

    wire in_take = s_tile_valid && s_tile_ready && !killed_offer_reg;

    assign beat_enter = in_take;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (2 * TILE_BITS),
        .DEPTH (DEPTH)
    ) u_data (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (in_take),
        .s_ready (data_ready),
        .s_data  ({s_tile_data, s_tile_bias}),
        .m_valid (data_valid),
        .m_ready (data_pop),
        .m_data  ({beat_data, beat_bias}),
        .level   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Take the fields of the chained descriptor in the second pass
    // Only some info fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_WUI_W-1:0]  info      = s_tile_info;
    wire [`BW_DESC_W-1:0] first     = info[`BW_WUI_DESC];
    wire [`BW_DESC_W-1:0] second    = info[`BW_WUI_DESC2];
    wire                  in_chain  = first[`BW_D_MLP_NEXT];
    wire                  in_hidden = in_chain && !s_tile_pass;
    wire [`BW_DESC_W-1:0] desc      = (in_chain && s_tile_pass) ? second : first;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                  in_float  = first[`BW_D_FMT] == `BW_FMT_BF16;
    wire [`BW_FLEN_W-1:0] in_flen   = desc[`BW_D_FLEN_OUT];
    wire [`BW_FLEN_W:0]   in_row    = in_float ? {in_flen, 1'b0} : {1'b0, in_flen};
    wire [1:0]            in_ro     = in_hidden ? `BW_RO_NONE : desc[`BW_D_READOUT];

    // Register the control fields, form partial products of the registered fields, then add them
    // The vertex products take most of a cycle, so they start from registers rather than
    // from the tile port, which bw_comb drives from across the block. The row count of the group
    // is clamped before its product, so no wide difference of products follows the control queue.
    localparam [ROW_W:0] GROUP_ROWS = ROWS;
    localparam HALF_W    = `BW_VTX_W / 2;
    localparam PART_W    = HALF_W + `BW_FLEN_W + 1;
    localparam AT_W      = `BW_VTX_W + `BW_FLEN_W + 1;
    localparam PRODUCT_W = AT_W + 17 + 6;
    localparam F_W       = `BW_CTX_W + 1 + 5 * `BW_VTX_W + 3 * `BW_FLEN_W + 1 + 2 * `BW_PTR_W + 2 + 1 + 16 + 5 +
                           `BW_RING_W + 4;
    localparam C_W       = F_W + PRODUCT_W;

    reg                   in_valid_reg;
    reg [F_W-1:0]         in_fields_reg;
    reg [`BW_VTX_W-1:0]   in_vertex_reg;
    reg [`BW_VTX_W-1:0]   in_end_reg;
    reg [`BW_FLEN_W:0]    in_row_reg;
    reg                   part_valid_reg;
    reg [F_W-1:0]         part_fields_reg;
    reg [PART_W-1:0]      part_high_reg;
    reg [PART_W-1:0]      part_low_reg;
    reg [ROW_W:0]         part_rows_reg;
    reg [`BW_FLEN_W:0]    part_row_reg;
    reg                   word_valid_reg;
    reg [C_W-1:0]         in_word_reg;

    // Clamp the rows left in the interval to one group
    wire [`BW_VTX_W-1:0]  in_left  = in_end_reg - in_vertex_reg;
    wire [ROW_W:0]        in_rows  = (in_left >= ROWS) ? GROUP_ROWS : in_left[ROW_W:0];
    wire [AT_W-1:0]       part_at  = {part_high_reg, {HALF_W{1'b0}}} + {{(AT_W-PART_W){1'b0}}, part_low_reg};
    wire [16:0]           part_end = part_rows_reg * part_row_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            in_valid_reg   <= 1'b0;
            part_valid_reg <= 1'b0;
            word_valid_reg <= 1'b0;
        end else begin
            in_valid_reg   <= in_take;
            part_valid_reg <= in_valid_reg;
            word_valid_reg <= part_valid_reg;
        end
        in_fields_reg   <= {info[`BW_WUI_CTX], info[`BW_WUI_HALF], s_tile_vertex, s_tile_col, info[`BW_WUI_IV_BASE],
                            info[`BW_WUI_END_VERTEX], desc[`BW_D_RO_FIRST], desc[`BW_D_RO_LAST], in_flen, in_row,
                            desc[`BW_D_X_OUT], in_ro, desc[`BW_D_RO_PTR], desc[`BW_D_ACT],
                            desc[`BW_D_OUT_MULT], desc[`BW_D_OUT_SHIFT], info[`BW_WUI_RING_IDX],
                            s_tile_iv_last, info[`BW_WUI_LAYER_LAST] && !in_hidden, in_float, in_hidden};
        in_vertex_reg   <= s_tile_vertex;
        in_end_reg      <= info[`BW_WUI_END_VERTEX];
        in_row_reg      <= in_row;
        part_fields_reg <= in_fields_reg;
        part_high_reg   <= in_vertex_reg[`BW_VTX_W-1:HALF_W] * in_row_reg;
        part_low_reg    <= in_vertex_reg[HALF_W-1:0] * in_row_reg;
        part_rows_reg   <= in_rows;
        part_row_reg    <= in_row_reg;
        in_word_reg     <= {part_fields_reg, part_at, part_end, part_low_reg[5:0]};
    end

    wire           head_valid;
    wire [C_W-1:0] head;
    wire           p1_load;
    wire           head_done;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (C_W),
        .DEPTH (DEPTH)
    ) u_control (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (word_valid_reg),
        .s_ready (),
        .s_data  (in_word_reg),
        .m_valid (head_valid),
        .m_ready (p1_load && head_valid && head_done),
        .m_data  (head),
        .level   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    wire [`BW_CTX_W-1:0]  h_ctx;
    wire                  h_half;
    wire [`BW_VTX_W-1:0]  h_vertex;
    wire [`BW_FLEN_W-1:0] h_column;
    wire [`BW_VTX_W-1:0]  h_base;
    wire [`BW_VTX_W-1:0]  h_end;
    wire [`BW_VTX_W-1:0]  h_ro_first;
    wire [`BW_VTX_W-1:0]  h_ro_last;
    wire [`BW_FLEN_W-1:0] h_elements;
    wire [`BW_FLEN_W:0]   h_flen;
    wire [`BW_PTR_W-1:0]  h_x_out;
    wire [1:0]            h_ro_mode;
    wire [`BW_PTR_W-1:0]  h_ro_ptr;
    wire                  h_act;
    wire [15:0]           h_mult;
    wire [4:0]            h_shift;
    wire [`BW_RING_W-1:0] h_ring;
    wire                  h_iv_last;
    wire                  h_layer_last;
    wire                  h_float;
    wire                  h_hidden;
    wire [AT_W-1:0]       h_bytes_at;
    wire [16:0]           h_bytes;
    wire [5:0]            h_low;

    assign {h_ctx, h_half, h_vertex, h_column, h_base, h_end, h_ro_first, h_ro_last, h_elements, h_flen, h_x_out,
            h_ro_mode, h_ro_ptr, h_act, h_mult, h_shift, h_ring, h_iv_last, h_layer_last, h_float, h_hidden,
            h_bytes_at, h_bytes, h_low} = head;

    // Split a BF16 beat into two beats of BW_TILE_OUT bytes
    reg                   sub_reg;

    wire [`BW_FLEN_W-1:0] h_remain = h_elements - h_column;
    wire                  h_two    = h_float && (h_remain > FLANES);

    assign head_done = !h_two || sub_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            sub_reg <= 1'b0;
        end else if (p1_load && head_valid) begin
            sub_reg <= !head_done;
        end
    end

    wire [`BW_FLEN_W:0]   h_col = h_float ? ({h_column, 1'b0} + {{(`BW_FLEN_W-COL_W){1'b0}}, sub_reg, {COL_W{1'b0}}}) :
                                            {1'b0, h_column};

    // Enable the lane groups of a hidden row that lie inside the row, in BF16 those of the half in turn
    wire [MASK_W-1:0]     h_mask;

    generate
        for (group = 0; group < MASK_W; group = group + 1) begin : g_mask
            wire upper = (group >= MASK_W / 2);

            assign h_mask[group] = !(h_float && (sub_reg != upper)) && (h_remain > 16 * group);
        end
    endgenerate

    // Stage 1: differences and compares of single fields
    reg  [AT_W-1:0]       group_at_reg  [0:1];
    reg  [5:0]            group_off_reg [0:1];

    // Only the low bits of the row offset within its interval are needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_VTX_W-1:0]  h_rel     = h_vertex - h_base;
    wire [AT_W-1:0]       h_row_gap = h_bytes_at - group_at_reg[h_half];
    wire [5:0]            h_off_sum = h_low + h_x_out[5:0];
    /* verilator lint_on UNUSEDSIGNAL */
    wire                  h_first   = (h_col == 12'd0) && (h_rel[ROW_W-1:0] == {ROW_W{1'b0}}) && !h_hidden;
    wire [`BW_FLEN_W+1:0] h_col_end = {1'b0, h_col} + `BW_TILE_OUT;
    wire [`BW_FLEN_W:0]   h_left    = h_flen - h_col;

    reg                   p1_valid_reg;
    reg  [`BW_CTX_W-1:0]  p1_ctx_reg;
    reg                   p1_first_reg;
    reg                   p1_row_end_reg;
    reg                   p1_col_end_reg;
    reg  [16:0]           p1_bytes_reg;
    reg  [5:0]            p1_off_reg;
    reg  [15:0]           p1_row_gap_reg;
    reg  [`BW_FLEN_W:0]   p1_col_reg;
    reg  [`BW_FLEN_W:0]   p1_left_reg;
    reg                   p1_fold_reg;
    reg                   p1_init_reg;
    reg  [TILE_W-1:0]     p1_tile_reg;
    reg  [1:0]            p1_ro_mode_reg;
    reg  [`BW_OFF_W-1:0]  p1_ro_ptr_reg;
    reg  [`BW_VTX_W-1:0]  p1_ro_count_reg;
    reg  [`BW_FLEN_W-1:0] p1_flen_reg;
    reg  [`BW_OFF_W-1:0]  p1_x_out_reg;
    reg  [`BW_OFF_W-1:0]  p1_product_reg;
    reg  [`BW_RING_W-1:0] p1_ring_reg;
    reg  [15:0]           p1_mult_reg;
    reg  [4:0]            p1_shift_reg;
    reg                   p1_relu_reg;
    reg                   p1_layer_end_reg;
    reg                   p1_float_reg;
    reg                   p1_sub_reg;
    reg                   p1_sub_last_reg;
    reg                   p1_hidden_reg;
    reg                   p1_half_reg;
    reg  [`BW_VOFF_W-1:0] p1_voff_reg;
    reg  [`BW_VOFF_W-1:0] p1_column_reg;
    reg  [MASK_W-1:0]     p1_mask_reg;
    reg                   p1_iv_last_reg;

    wire p2_load;

    assign p1_load = !p1_valid_reg || p2_load;

    always @(posedge clk) begin
        if (!rst_n) begin
            p1_valid_reg <= 1'b0;
        end else if (p1_load) begin
            p1_valid_reg <= head_valid;
        end
        if (p1_load && head_valid) begin
            if (h_first) begin
                group_at_reg[h_half]  <= h_bytes_at;
                group_off_reg[h_half] <= h_off_sum;
            end
            p1_ctx_reg       <= h_ctx;
            p1_first_reg     <= h_first;
            p1_row_end_reg   <= (h_rel[ROW_W-1:0] == {ROW_W{1'b1}}) || (h_vertex + 1'b1 == h_end);
            p1_col_end_reg   <= (h_col_end >= {1'b0, h_flen});
            p1_bytes_reg     <= h_bytes;
            p1_off_reg       <= h_first ? h_off_sum : group_off_reg[h_half];
            p1_row_gap_reg   <= h_first ? 16'd0 : h_row_gap[15:0];
            p1_col_reg       <= h_col;
            p1_left_reg      <= h_left;
            p1_fold_reg      <= (h_ro_mode != `BW_RO_NONE) && (h_vertex >= h_ro_first) && (h_vertex <= h_ro_last);
            p1_init_reg      <= (h_vertex == h_ro_first);
            p1_tile_reg      <= h_column[9:COL_W];
            p1_ro_mode_reg   <= h_ro_mode;
            p1_ro_ptr_reg    <= {{(`BW_OFF_W - `BW_PTR_W) {1'b0}}, h_ro_ptr};
            p1_ro_count_reg  <= h_ro_last - h_ro_first + 1'b1;
            p1_flen_reg      <= h_elements;
            p1_x_out_reg     <= {{(`BW_OFF_W - `BW_PTR_W) {1'b0}}, h_x_out};
            p1_product_reg   <= h_bytes_at[`BW_OFF_W-1:0];
            p1_ring_reg      <= h_ring;
            p1_mult_reg      <= h_mult;
            p1_shift_reg     <= h_shift;
            p1_relu_reg      <= (h_act == `BW_ACT_RELU);
            p1_layer_end_reg <= h_iv_last && h_layer_last && head_done;
            p1_float_reg     <= h_float;
            p1_sub_reg       <= sub_reg;
            p1_sub_last_reg  <= head_done;
            p1_hidden_reg    <= h_hidden;
            p1_half_reg      <= h_half;
            p1_voff_reg      <= h_rel[`BW_VOFF_W-1:0];
            p1_column_reg    <= h_column[`BW_VOFF_W-1:0];
            p1_mask_reg      <= h_mask;
            p1_iv_last_reg   <= h_iv_last && head_done;
        end
    end

    // Stage 2: sums that place the group and the beat
    // Only whole beats and the low byte offset of the sums are needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire [17:0] p1_reach = {12'd0, p1_off_reg} + {1'b0, p1_bytes_reg} + 18'd63;
    wire [17:0] p1_final = {12'd0, p1_off_reg} + {1'b0, p1_bytes_reg} - 18'd1;
    /* verilator lint_on UNUSEDSIGNAL */

    localparam P_W = `BW_CTX_W + 2 + 11 + 6 + 6 + 16 + 7 + 2 + TILE_W + 2 + `BW_OFF_W + `BW_VTX_W + `BW_FLEN_W +
                     2 * `BW_OFF_W + `BW_RING_W + 16 + 5 + 2 + 3 + 2 + 2 * `BW_VOFF_W + MASK_W + 1;

    wire [P_W-1:0] p2_word = {p1_ctx_reg, p1_first_reg, p1_col_end_reg && p1_row_end_reg, p1_reach[16:6],
                              p1_off_reg, p1_final[5:0],
                              {10'd0, p1_off_reg} + p1_row_gap_reg + {4'd0, p1_col_reg},
                              (p1_left_reg > `BW_TILE_OUT) ? TILE_BYTES : p1_left_reg[6:0],
                              p1_fold_reg, p1_init_reg, p1_tile_reg, p1_ro_mode_reg, p1_ro_ptr_reg,
                              p1_ro_count_reg, p1_flen_reg, p1_x_out_reg, p1_product_reg, p1_ring_reg, p1_mult_reg,
                              p1_shift_reg, p1_relu_reg, p1_layer_end_reg, p1_float_reg, p1_sub_reg, p1_sub_last_reg,
                              p1_hidden_reg, p1_half_reg, p1_voff_reg, p1_column_reg, p1_mask_reg, p1_iv_last_reg};

    reg            p2_valid_reg;
    reg [P_W-1:0]  p2_word_reg;

    wire p3_load;

    assign p2_load = !p2_valid_reg || p3_load;

    always @(posedge clk) begin
        if (!rst_n) begin
            p2_valid_reg <= 1'b0;
        end else if (p2_load) begin
            p2_valid_reg <= p1_valid_reg;
        end
        if (p2_load && p1_valid_reg) begin
            p2_word_reg <= p2_word;
        end
    end

    // Stage 3 waits for ring space and is taken by the caller
    reg            p3_valid_reg;
    reg [P_W-1:0]  p3_word_reg;

    assign p3_load = !p3_valid_reg || beat_take;

    always @(posedge clk) begin
        if (!rst_n) begin
            p3_valid_reg <= 1'b0;
        end else if (p3_load) begin
            p3_valid_reg <= p2_valid_reg;
        end
        if (p3_load && p2_valid_reg) begin
            p3_word_reg <= p2_word_reg;
        end
    end

    wire [1:0]           p3_ro_mode;
    wire                 p3_sub_last;

    assign {beat_ctx, beat_first, beat_last, beat_span, beat_off, beat_final, beat_rel_byte, beat_bytes, beat_fold,
            beat_init, beat_tile, p3_ro_mode, beat_ro_ptr, beat_ro_count, beat_flen, beat_x_out,
            beat_product, beat_ring, beat_mult, beat_shift, beat_relu, beat_layer_end, beat_float, beat_sub,
            p3_sub_last, beat_hidden, beat_half, beat_voff, beat_col, beat_mask, beat_iv_last} = p3_word_reg;

    assign data_pop       = beat_take && p3_sub_last;
    assign beat_sub_last  = p3_sub_last;
    assign beat_valid     = p3_valid_reg && data_valid;
    assign beat_killed    = ctx_kill[beat_ctx];
    assign beat_max       = (p3_ro_mode == `BW_RO_MAX);
    assign beat_ro_mode   = p3_ro_mode;

endmodule
