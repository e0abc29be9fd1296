// Tile intake of the post unit from both halves
`include "bw_defs.vh"
`include "bw_post_tile.vh"

module bw_post_intake (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Accumulator tiles from bw_comb, one stream per half
    input  wire [1:0]                             s_tile_valid,
    output wire [1:0]                             s_tile_ready,
    input  wire [2*`BW_WUI_W-1:0]                 s_tile_info,
    input  wire [2*`BW_VTX_W-1:0]                 s_tile_vertex,
    input  wire [2*`BW_FLEN_W-1:0]                s_tile_col,
    input  wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    s_tile_data,
    input  wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    s_tile_bias,
    input  wire [1:0]                             s_tile_iv_last,
    input  wire [1:0]                             s_tile_pass,

    // Beat of the front in turn, taken by the caller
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
    output wire                                   beat_hidden,
    output wire                                   beat_half,
    output wire [`BW_VOFF_W-1:0]                  beat_voff,
    output wire [`BW_VOFF_W-1:0]                  beat_col,
    output wire [`BW_POST_MASK_W-1:0]             beat_mask,
    output wire                                   beat_iv_last,

    // Contexts with a beat in either front
    output reg  [`BW_NCTX-1:0]                    held
);

    localparam LANES  = `BW_TILE_OUT;
    localparam FRONT_DEPTH = 8;
    localparam RING_W = 10;

    // Front of each tile stream, one per half
    wire front_valid [0:1];
    wire front_killed [0:1];
    wire [`BW_CTX_W-1:0] front_ctx [0:1];
    wire front_first [0:1];
    wire front_last [0:1];
    wire [RING_W:0] front_span [0:1];
    wire [5:0] front_off [0:1];
    wire [5:0] front_final [0:1];
    wire [15:0] front_rel_byte [0:1];
    wire [6:0] front_bytes [0:1];
    wire front_fold [0:1];
    wire front_init [0:1];
    wire front_max [0:1];
    wire [`BW_POST_TILE_W-1:0] front_tile [0:1];
    wire front_layer_end [0:1];
    wire [1:0] front_ro_mode [0:1];
    wire [`BW_OFF_W-1:0] front_ro_ptr [0:1];
    wire [`BW_VTX_W-1:0] front_ro_count [0:1];
    wire [`BW_FLEN_W-1:0] front_flen [0:1];
    wire [`BW_OFF_W-1:0] front_x_out [0:1];
    wire [`BW_OFF_W-1:0] front_product [0:1];
    wire [`BW_RING_W-1:0] front_ring [0:1];
    wire [15:0] front_mult [0:1];
    wire [4:0] front_shift [0:1];
    wire front_relu [0:1];
    wire [LANES*`BW_ACC_W-1:0] front_data [0:1];
    wire [LANES*`BW_ACC_W-1:0] front_bias [0:1];
    wire front_float [0:1];
    wire front_sub [0:1];
    wire front_hidden [0:1];
    wire front_half [0:1];
    wire [`BW_VOFF_W-1:0] front_voff [0:1];
    wire [`BW_VOFF_W-1:0] front_col [0:1];
    wire [`BW_POST_MASK_W-1:0] front_mask [0:1];
    wire front_iv_last [0:1];
    wire [1:0]            front_take;
    wire [1:0]            front_sub_done;
    wire [1:0]            front_in;

    genvar stream;

    generate
        for (stream = 0; stream < 2; stream = stream + 1) begin : g_front
            bw_post_front #(
                .DEPTH (FRONT_DEPTH)
            ) u_front (
                .clk            (clk),
                .rst_n          (rst_n),
                .ctx_kill       (ctx_kill),
                .s_tile_valid   (s_tile_valid[stream]),
                .s_tile_ready   (s_tile_ready[stream]),
                .s_tile_info    (s_tile_info[`BW_WUI_W*stream +: `BW_WUI_W]),
                .s_tile_vertex  (s_tile_vertex[`BW_VTX_W*stream +: `BW_VTX_W]),
                .s_tile_col     (s_tile_col[`BW_FLEN_W*stream +: `BW_FLEN_W]),
                .s_tile_data    (s_tile_data[LANES*`BW_ACC_W*stream +: LANES*`BW_ACC_W]),
                .s_tile_bias    (s_tile_bias[LANES*`BW_ACC_W*stream +: LANES*`BW_ACC_W]),
                .s_tile_iv_last (s_tile_iv_last[stream]),
                .s_tile_pass    (s_tile_pass[stream]),
                .beat_valid     (front_valid[stream]),
                .beat_take      (front_take[stream]),
                .beat_killed    (front_killed[stream]),
                .beat_ctx       (front_ctx[stream]),
                .beat_first     (front_first[stream]),
                .beat_last      (front_last[stream]),
                .beat_span      (front_span[stream]),
                .beat_off       (front_off[stream]),
                .beat_final     (front_final[stream]),
                .beat_rel_byte  (front_rel_byte[stream]),
                .beat_bytes     (front_bytes[stream]),
                .beat_fold      (front_fold[stream]),
                .beat_init      (front_init[stream]),
                .beat_max       (front_max[stream]),
                .beat_tile      (front_tile[stream]),
                .beat_layer_end (front_layer_end[stream]),
                .beat_ro_mode   (front_ro_mode[stream]),
                .beat_ro_ptr    (front_ro_ptr[stream]),
                .beat_ro_count  (front_ro_count[stream]),
                .beat_flen      (front_flen[stream]),
                .beat_x_out     (front_x_out[stream]),
                .beat_product   (front_product[stream]),
                .beat_ring      (front_ring[stream]),
                .beat_mult      (front_mult[stream]),
                .beat_shift     (front_shift[stream]),
                .beat_relu      (front_relu[stream]),
                .beat_data      (front_data[stream]),
                .beat_bias      (front_bias[stream]),
                .beat_float     (front_float[stream]),
                .beat_sub       (front_sub[stream]),
                .beat_sub_last  (front_sub_done[stream]),
                .beat_hidden    (front_hidden[stream]),
                .beat_half      (front_half[stream]),
                .beat_voff      (front_voff[stream]),
                .beat_col       (front_col[stream]),
                .beat_mask      (front_mask[stream]),
                .beat_iv_last   (front_iv_last[stream]),
                .beat_enter     (front_in[stream])
            );
        end
    endgenerate

    // Count the beats of each context held in each front
    reg  [4:0]            front_count_reg [0:1][0:`BW_NCTX-1];
    wire [1:0]            front_out;
    wire [`BW_CTX_W-1:0]  front_in_ctx [0:1];
    integer               ctx_index;

    // Only the context field of the info is read here
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_WUI_W-1:0]  front_in_info0 = s_tile_info[`BW_WUI_W-1:0];
    wire [`BW_WUI_W-1:0]  front_in_info1 = s_tile_info[2*`BW_WUI_W-1:`BW_WUI_W];
    /* verilator lint_on UNUSEDSIGNAL */

    assign front_in_ctx[0] = front_in_info0[`BW_WUI_CTX];
    assign front_in_ctx[1] = front_in_info1[`BW_WUI_CTX];
    assign front_out[0]    = front_take[0] && front_sub_done[0];
    assign front_out[1]    = front_take[1] && front_sub_done[1];

    // Count the dead beats of each context in each front, those queued before its kill. They are
    // its oldest beats there, and they are dropped when they leave, even after a reopen, so a killed
    // context need not wait for beats stuck behind a beat of another context.
    reg  [4:0]            dead_count_reg [0:1][0:`BW_NCTX-1];
    reg  [4:0]            front_count_next [0:1][0:`BW_NCTX-1];
    reg  [4:0]            dead_count_next [0:1][0:`BW_NCTX-1];
    reg  [4:0]            live_count [0:1][0:`BW_NCTX-1];
    integer               stream_index;

    always @* begin
        for (stream_index = 0; stream_index < 2; stream_index = stream_index + 1) begin
            for (ctx_index = 0; ctx_index < `BW_NCTX; ctx_index = ctx_index + 1) begin
                front_count_next[stream_index][ctx_index] =
                    front_count_reg[stream_index][ctx_index] +
                    {4'd0, front_in[stream_index] && (front_in_ctx[stream_index] == ctx_index[2:0])} -
                    {4'd0, front_out[stream_index] && (front_ctx[stream_index] == ctx_index[2:0])};
                if (ctx_kill[ctx_index]) begin
                    dead_count_next[stream_index][ctx_index] = front_count_next[stream_index][ctx_index];
                end else begin
                    dead_count_next[stream_index][ctx_index] =
                        dead_count_reg[stream_index][ctx_index] -
                        {4'd0, front_out[stream_index] && (front_ctx[stream_index] == ctx_index[2:0]) &&
                               (dead_count_reg[stream_index][ctx_index] != 5'd0)};
                end
                live_count[stream_index][ctx_index] =
                    front_count_reg[stream_index][ctx_index] - dead_count_reg[stream_index][ctx_index];
            end
        end
    end

    always @(posedge clk) begin
        for (ctx_index = 0; ctx_index < `BW_NCTX; ctx_index = ctx_index + 1) begin
            if (!rst_n) begin
                front_count_reg[0][ctx_index] <= 5'd0;
                front_count_reg[1][ctx_index] <= 5'd0;
                dead_count_reg[0][ctx_index]  <= 5'd0;
                dead_count_reg[1][ctx_index]  <= 5'd0;
            end else begin
                front_count_reg[0][ctx_index] <= front_count_next[0][ctx_index];
                front_count_reg[1][ctx_index] <= front_count_next[1][ctx_index];
                dead_count_reg[0][ctx_index]  <= dead_count_next[0][ctx_index];
                dead_count_reg[1][ctx_index]  <= dead_count_next[1][ctx_index];
            end
        end
    end

    // Flag contexts with a live beat in either front
    always @* begin
        for (ctx_index = 0; ctx_index < `BW_NCTX; ctx_index = ctx_index + 1) begin
            held[ctx_index] = (live_count[0][ctx_index] != 5'd0) || (live_count[1][ctx_index] != 5'd0);
        end
    end

    // Number the live beats of each context as they are queued, and let them leave in that order.
    // At most 2 * FRONT_DEPTH beats are queued in the two fronts, so a number one bit wider than
    // their count is never shared by two of them. A kill restarts both counts, because every beat
    // then queued is dead.
    localparam SEQ_W = $clog2(2 * FRONT_DEPTH) + 1;

    reg  [SEQ_W-1:0]      enter_seq_reg [0:`BW_NCTX-1];
    reg  [SEQ_W-1:0]      leave_seq_reg [0:`BW_NCTX-1];
    wire [SEQ_W-1:0]      front_in_seq  [0:1];
    wire [SEQ_W-1:0]      front_seq     [0:1];
    wire [1:0]            front_dead;
    wire [1:0]            front_live_out;

    assign front_in_seq[0] = enter_seq_reg[front_in_ctx[0]];
    assign front_in_seq[1] = enter_seq_reg[front_in_ctx[1]] +
                             {{(SEQ_W-1){1'b0}}, front_in[0] && (front_in_ctx[0] == front_in_ctx[1])};

    generate
        for (stream = 0; stream < 2; stream = stream + 1) begin : g_seq
            // The head of each front is its oldest beat, so its number is the head of this queue
            /* verilator lint_off PINCONNECTEMPTY */
            bw_fifo #(
                .WIDTH (SEQ_W),
                .DEPTH (FRONT_DEPTH)
            ) u_seq (
                .clk     (clk),
                .rst_n   (rst_n),
                .s_valid (front_in[stream]),
                .s_ready (),
                .s_data  (front_in_seq[stream]),
                .m_valid (),
                .m_ready (front_out[stream]),
                .m_data  (front_seq[stream]),
                .level   ()
            );
            /* verilator lint_on PINCONNECTEMPTY */

            assign front_dead[stream]     = front_killed[stream] ||
                                            (dead_count_reg[stream][front_ctx[stream]] != 5'd0);
            assign front_live_out[stream] = front_out[stream] && !front_dead[stream];
        end
    endgenerate

    always @(posedge clk) begin
        for (ctx_index = 0; ctx_index < `BW_NCTX; ctx_index = ctx_index + 1) begin
            if (!rst_n || ctx_kill[ctx_index]) begin
                enter_seq_reg[ctx_index] <= {SEQ_W{1'b0}};
                leave_seq_reg[ctx_index] <= {SEQ_W{1'b0}};
            end else begin
                enter_seq_reg[ctx_index] <= enter_seq_reg[ctx_index] +
                    {{(SEQ_W-1){1'b0}}, front_in[0] && (front_in_ctx[0] == ctx_index[2:0])} +
                    {{(SEQ_W-1){1'b0}}, front_in[1] && (front_in_ctx[1] == ctx_index[2:0])};
                leave_seq_reg[ctx_index] <= leave_seq_reg[ctx_index] +
                    {{(SEQ_W-1){1'b0}}, front_live_out[0] && (front_ctx[0] == ctx_index[2:0])} +
                    {{(SEQ_W-1){1'b0}}, front_live_out[1] && (front_ctx[1] == ctx_index[2:0])};
            end
        end
    end

    // Drop a dead beat without regard to order
    wire [1:0] front_ok;

    assign front_ok[0] = front_valid[0] && (front_dead[0] || (front_seq[0] == leave_seq_reg[front_ctx[0]]));
    assign front_ok[1] = front_valid[1] && (front_dead[1] || (front_seq[1] == leave_seq_reg[front_ctx[1]]));

    // Serve one front at a time, and turn to the other after a whole beat or while this one waits
    reg  pick_reg;
    wire pick_turn = front_ok[!pick_reg] && (!beat_take || front_sub_done[pick_reg]);

    always @(posedge clk) begin
        if (!rst_n) begin
            pick_reg <= 1'b0;
        end else if (pick_turn) begin
            pick_reg <= !pick_reg;
        end
    end

    assign front_take[0] = beat_take && !pick_reg;
    assign front_take[1] = beat_take && pick_reg;
    assign beat_valid    = front_ok[pick_reg];
    assign beat_killed    = front_dead[pick_reg];
    assign beat_ctx       = front_ctx[pick_reg];
    assign beat_first     = front_first[pick_reg];
    assign beat_last      = front_last[pick_reg];
    assign beat_span      = front_span[pick_reg];
    assign beat_off       = front_off[pick_reg];
    assign beat_final     = front_final[pick_reg];
    assign beat_rel_byte  = front_rel_byte[pick_reg];
    assign beat_bytes     = front_bytes[pick_reg];
    assign beat_fold      = front_fold[pick_reg];
    assign beat_init      = front_init[pick_reg];
    assign beat_max       = front_max[pick_reg];
    assign beat_tile      = front_tile[pick_reg];
    assign beat_layer_end = front_layer_end[pick_reg];
    assign beat_ro_mode   = front_ro_mode[pick_reg];
    assign beat_ro_ptr    = front_ro_ptr[pick_reg];
    assign beat_ro_count  = front_ro_count[pick_reg];
    assign beat_flen      = front_flen[pick_reg];
    assign beat_x_out     = front_x_out[pick_reg];
    assign beat_product   = front_product[pick_reg];
    assign beat_ring      = front_ring[pick_reg];
    assign beat_mult      = front_mult[pick_reg];
    assign beat_shift     = front_shift[pick_reg];
    assign beat_relu      = front_relu[pick_reg];
    assign beat_data      = front_data[pick_reg];
    assign beat_bias      = front_bias[pick_reg];
    assign beat_float     = front_float[pick_reg];
    assign beat_sub       = front_sub[pick_reg];
    assign beat_hidden    = front_hidden[pick_reg];
    assign beat_half      = front_half[pick_reg];
    assign beat_voff      = front_voff[pick_reg];
    assign beat_col       = front_col[pick_reg];
    assign beat_mask      = front_mask[pick_reg];
    assign beat_iv_last   = front_iv_last[pick_reg];

endmodule
