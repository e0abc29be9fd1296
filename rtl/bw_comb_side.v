// Combination side: one bw_pipe half and one pair of the array
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_side (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Ready intervals of this side's half
    input  wire                                   s_iv_valid,
    output wire                                   s_iv_ready,
    input  wire                                   s_iv_half,
    input  wire [`BW_WUI_W-1:0]                   s_iv_info,
    output wire                                   iv_fill,
    output wire                                   fill_entry,

    // Row reads from bw_pipe
    output wire                                   m_cr_valid,
    input  wire                                   m_cr_ready,
    output wire                                   m_cr_half,
    output wire                                   m_cr_hidden,
    output wire [`BW_VOFF_W-1:0]                  m_cr_vertex,
    output wire [`BW_COMB_GROUP_W-1:0]            m_cr_group,
    input  wire                                   s_cr_valid,
    input  wire [`BW_PIPE_ELEMS*`BW_ACC_W-1:0]    s_cr_data,
    input  wire [`BW_PIPE_ELEMS*`BW_ACC_W-1:0]    s_cr_data_upper,
    input  wire [`BW_VTX_W-1:0]                   s_cr_count,

    output wire                                   m_release_valid,
    output wire                                   m_release_half,

    input  wire                                   s_hdone_valid,
    input  wire                                   s_hdone_half,

    // Planner and the shared loader
    output wire [2:0]                             plan_state,
    output wire [`BW_CTX_W-1:0]                   plan_ctx,
    output wire [7:0]                             plan_seq,
    output wire [3:0]                             plan_pass,
    output wire                                   plan_pass2,
    output wire                                   plan_half,
    output wire                                   plan_holds,
    output wire                                   plan_killed,
    output wire [`BW_OFF_W-1:0]                   plan_w,
    output wire [`BW_OFF_W-1:0]                   plan_bias,
    output wire [`BW_FLEN_W-1:0]                  plan_flen_in,
    output wire [`BW_FLEN_W-1:0]                  plan_flen_out,
    output wire [11:0]                            plan_row_bytes,
    output wire [4:0]                             plan_tile_first,
    output wire [4:0]                             plan_tiles,
    output wire                                   plan_first,
    input  wire                                   plan_go,
    input  wire [1:0]                             tag_hit,
    input  wire                                   miss_half,
    input  wire                                   rechoose,
    input  wire                                   tag_follow,
    input  wire                                   fetch_start,
    input  wire                                   fetch_done,
    input  wire                                   fetch_cancel,
    output wire                                   claim_valid,
    output wire                                   claim_half,
    output wire                                   free_valid,
    output wire                                   free_half,

    // Bias reads at each tile end
    output wire                                   bias_re,
    output wire                                   bias_half,
    output wire [`BW_COMB_TILE_W-1:0]             bias_tile,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      bias_rdata,

    // Weight reads
    output wire                                   wread,
    output wire                                   wread_half,
    output wire [11:0]                            wread_addr,
    input  wire [2*`BW_DATA_W-1:0]                wbuf_rdata,

    // Array arbitration
    output wire                                   tile_want,
    output wire                                   tile_bf16,
    output wire                                   room_joined,
    output wire                                   room_split,
    output wire                                   in_tile,
    output wire                                   engaged,
    output wire                                   cur_split,
    output wire [`BW_CTX_W-1:0]                   cur_ctx,
    output wire                                   cur_entry,
    output wire [1:0]                             ent_open,
    output wire [2*`BW_CTX_W-1:0]                 ent_ctx,
    input  wire                                   grant_joined,
    input  wire                                   grant_split,
    input  wire                                   gap_ok,
    input  wire [`BW_COMB_ORDER_W-1:0]            order_target,
    input  wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0]   other_retired,
    output wire                                   issue,
    output wire                                   tile_end,
    output wire                                   group_open,

    // Operands lined up for the array
    output wire                                   feed_valid,
    output wire                                   feed_active,
    output wire                                   feed_split,
    output wire [`BW_COMB_ROWS*8-1:0]             feed_act,
    output wire                                   feed_first,
    output wire                                   feed_last,
    output wire [`BW_TILE_OUT*8-1:0]              feed_weight,

    // Row readout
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

    output wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0]   order_mark,
    output wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0]   retired,
    output wire [`BW_NCTX-1:0]                    busy
);

    integer index;
    genvar  lane;

    // Interval table, two entries used in arrival order
    reg  [`BW_WUI_W-1:0] iv_info_reg [0:1];
    reg  [1:0]           iv_pipe_half_reg;
    reg  [1:0]           iv_drop_reg;
    reg  [1:0]           iv_empty_reg;
    reg  [1:0]           iv_pass_reg;
    reg  [1:0]           in_ptr_reg;
    wire [1:0]           comp_ptr;
    wire [1:0]           iv_released;
    reg  [1:0]           iv_resident_reg;

    // Halves kept between the two passes of a chained layer
    reg  [1:0]           chain_hold_reg;
    reg  [1:0]           chain_hdone_reg;
    reg  [`BW_WUI_W-1:0] chain_info_reg [0:1];
    wire                 keep_valid;
    wire                 keep_half;

    wire [1:0] iv_held = in_ptr_reg - comp_ptr;
    wire       iv_room = (iv_held != 2'd2) && iv_released[in_ptr_reg[0]];

    // Enter the second pass of a chained interval ahead of any new interval
    wire [1:0] chain_killed;
    wire [1:0] chain_ready = chain_hold_reg & chain_hdone_reg & ~chain_killed;
    wire       chain_half  = !chain_ready[0];
    wire       chain_enter = rst_n && (|chain_ready) && iv_room;
    wire       iv_take     = s_iv_valid && s_iv_ready;
    assign     iv_fill     = iv_take || chain_enter;
    wire [`BW_WUI_W-1:0] fill_info = chain_enter ? chain_info_reg[chain_half] : s_iv_info;

    // An interval closed by a hub piece other than the last holds no rows (END_VERTEX equals IV_BASE).
    // It is dropped like a killed one, so its half is released without a job, a tile or a weight read.
    wire fill_empty = (fill_info[`BW_WUI_END_VERTEX] == fill_info[`BW_WUI_IV_BASE]);

    assign s_iv_ready = rst_n && iv_room && !(|chain_ready);

    wire [`BW_CTX_W-1:0]  iv_ctx [0:1];
    wire [`BW_FLEN_W-1:0] iv_flen_in [0:1];
    wire [`BW_FLEN_W-1:0] iv_vertices [0:1];
    wire [511:0]          iv_desc [0:1];
    wire [1:0]            iv_keep;

    generate
        for (lane = 0; lane < 2; lane = lane + 1) begin : g_iv
            // An interval spans at most 1,024 vertices, and only some info fields are used here
            /* verilator lint_off UNUSEDSIGNAL */
            wire [`BW_WUI_W-1:0] info = iv_info_reg[lane];
            wire [`BW_VTX_W-1:0] span = info[`BW_WUI_END_VERTEX] - info[`BW_WUI_IV_BASE];
            /* verilator lint_on UNUSEDSIGNAL */

            // The second pass takes its fields from the chained descriptor
            assign iv_desc[lane]     = iv_pass_reg[lane] ? info[`BW_WUI_DESC2] : info[`BW_WUI_DESC];
            assign iv_ctx[lane]      = info[`BW_WUI_CTX];
            assign iv_flen_in[lane]  = iv_desc[lane][`BW_D_FLEN_IN];
            // Count an empty interval as one vertex, so the planner, input stage and sequencer skip one group
            assign iv_vertices[lane] = {span[`BW_FLEN_W-1:1], span[0] | iv_empty_reg[lane]};
            assign iv_keep[lane]     = info[`BW_D_MLP_NEXT] && !iv_pass_reg[lane] && !iv_drop_reg[lane];
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            in_ptr_reg    <= 2'd0;
            iv_drop_reg   <= 2'b00;
        end else begin
            if (iv_fill) begin
                in_ptr_reg <= in_ptr_reg + 1'b1;
            end
            for (index = 0; index < 2; index = index + 1) begin
                if (iv_fill && (in_ptr_reg[0] == index[0])) begin
                    iv_drop_reg[index] <= ctx_kill[fill_info[`BW_WUI_CTX]] || fill_empty;
                end else if (ctx_kill[iv_ctx[index]]) begin
                    iv_drop_reg[index] <= 1'b1;
                end
            end
        end
        if (iv_fill) begin
            iv_info_reg[in_ptr_reg[0]]      <= fill_info;
            iv_pipe_half_reg[in_ptr_reg[0]] <= chain_enter ? chain_half : s_iv_half;
            iv_pass_reg[in_ptr_reg[0]]      <= chain_enter;
            iv_empty_reg[in_ptr_reg[0]]     <= fill_empty;
        end
    end

    wire release_valid;
    wire release_half;

    // Keep the half of a finished first pass until bw_post has written its hidden rows
    reg        chain_release_reg;
    reg        chain_release_half_reg;
    wire       input_release_valid;
    wire       input_release_half;

    assign chain_killed[0] = chain_hold_reg[0] && ctx_kill[chain_info_reg[0][`BW_WUI_CTX]];
    assign chain_killed[1] = chain_hold_reg[1] && ctx_kill[chain_info_reg[1][`BW_WUI_CTX]];

    wire chain_drop      = (|chain_killed) && !chain_release_reg;
    wire chain_drop_half = !chain_killed[0];

    always @(posedge clk) begin
        if (!rst_n) begin
            chain_hold_reg    <= 2'b00;
            chain_hdone_reg   <= 2'b00;
            chain_release_reg <= 1'b0;
        end else begin
            for (index = 0; index < 2; index = index + 1) begin
                if (keep_valid && (keep_half == index[0])) begin
                    chain_hold_reg[index] <= 1'b1;
                end else if ((chain_enter && (chain_half == index[0])) ||
                             (chain_drop && (chain_drop_half == index[0]))) begin
                    chain_hold_reg[index] <= 1'b0;
                end
                if (s_hdone_valid && (s_hdone_half == index[0]) && chain_hold_reg[index]) begin
                    chain_hdone_reg[index] <= 1'b1;
                end else if (!chain_hold_reg[index]) begin
                    chain_hdone_reg[index] <= 1'b0;
                end
            end
            // A release of a killed held half waits for a cycle without a release from the input stage
            if (chain_drop) begin
                chain_release_reg <= 1'b1;
            end else if (!input_release_valid) begin
                chain_release_reg <= 1'b0;
            end
        end
        if (chain_drop) begin
            chain_release_half_reg <= chain_drop_half;
        end
        if (iv_take) begin
            chain_info_reg[s_iv_half] <= s_iv_info;
        end
    end

    assign release_valid = input_release_valid || chain_release_reg;
    assign release_half  = input_release_valid ? input_release_half : chain_release_half_reg;

    // Hold every request low in reset
    wire cr_valid;

    assign m_cr_valid      = rst_n && cr_valid;
    assign m_release_valid = rst_n && release_valid;
    assign m_release_half  = release_half;

    // Hidden rows of the second pass enter the array as they are
    wire [1:0]  iv_mean;
    wire [15:0] iv_mult [0:1];
    wire [5:0]  iv_shift [0:1];

    generate
        for (lane = 0; lane < 2; lane = lane + 1) begin : g_iv_reduce
            assign iv_mean[lane]  = !iv_pass_reg[lane] && (iv_desc[lane][`BW_D_AGG] == `BW_AGG_MEAN);
            assign iv_mult[lane]  = iv_pass_reg[lane] ? 16'd1 : iv_desc[lane][`BW_D_AGG_MULT];
            assign iv_shift[lane] = iv_pass_reg[lane] ? 6'd0 : iv_desc[lane][`BW_D_AGG_SHIFT];
        end
    endgenerate


    // Input stage
    wire [1:0]      slot_use_ptr;
    wire [1:0]      slot_ready;
    wire [`BW_FLEN_W-1:0] slot_drained;
    wire            act_re;
    wire [9:0]      act_k;
    wire [`BW_COMB_ROWS*16-1:0] act_data;

    bw_comb_input u_input (
        .clk             (clk),
        .rst_n           (rst_n),
        .iv_in_ptr       (in_ptr_reg),
        .iv_fill         (iv_fill),
        .iv_killed       (iv_drop_reg),
        .iv_pipe_half    (iv_pipe_half_reg),
        .iv_vertices     ({iv_vertices[1], iv_vertices[0]}),
        .iv_flen_in      ({iv_flen_in[1], iv_flen_in[0]}),
        .iv_mean         (iv_mean),
        .iv_bf16         ({iv_desc[1][`BW_D_FMT], iv_desc[0][`BW_D_FMT]}),
        .iv_mult         ({iv_mult[1], iv_mult[0]}),
        .iv_shift        ({iv_shift[1], iv_shift[0]}),
        .iv_hidden       (iv_pass_reg),
        .iv_keep         (iv_keep),
        .iv_resident     (iv_resident_reg),
        .iv_released     (iv_released),
        .m_cr_valid      (cr_valid),
        .m_cr_ready      (m_cr_ready),
        .m_cr_half       (m_cr_half),
        .m_cr_hidden     (m_cr_hidden),
        .m_cr_vertex     (m_cr_vertex),
        .m_cr_group      (m_cr_group),
        .s_cr_valid      (s_cr_valid),
        .s_cr_data       (s_cr_data),
        .s_cr_data_upper (s_cr_data_upper),
        .s_cr_count      (s_cr_count),
        .m_release_valid (input_release_valid),
        .m_release_half  (input_release_half),
        .keep_valid      (keep_valid),
        .keep_half       (keep_half),
        .slot_ready      (slot_ready),
        .slot_use_ptr    (slot_use_ptr),
        .slot_drained    (slot_drained),
        .act_re          (act_re),
        .act_slot        (slot_use_ptr[0]),
        .act_k           (act_k),
        .act_data        (act_data)
    );

    // Plan jobs: a whole interval when the matrix fits a half, else one group and one pass
    wire                  plan_entry;
    wire                  job_push;
    wire                  job_valid;
    wire                  job_pop;
    wire [`BW_CJOB_W-1:0] job_head;

    bw_comb_plan u_plan (
        .clk             (clk),
        .rst_n           (rst_n),
        .iv_in_ptr       (in_ptr_reg),
        .plan_entry      (plan_entry),
        .entry_info      (iv_info_reg[plan_entry]),
        .entry_desc      (iv_desc[plan_entry]),
        .entry_pass2     (iv_pass_reg[plan_entry]),
        .entry_vertices  (iv_vertices[plan_entry]),
        .entry_killed    (iv_drop_reg[plan_entry]),
        .plan_state      (plan_state),
        .plan_ctx        (plan_ctx),
        .plan_seq        (plan_seq),
        .plan_pass       (plan_pass),
        .plan_pass2      (plan_pass2),
        .plan_half       (plan_half),
        .plan_holds      (plan_holds),
        .plan_killed     (plan_killed),
        .plan_w          (plan_w),
        .plan_bias       (plan_bias),
        .plan_flen_in    (plan_flen_in),
        .plan_flen_out   (plan_flen_out),
        .plan_row_bytes  (plan_row_bytes),
        .plan_tile_first (plan_tile_first),
        .plan_tiles      (plan_tiles),
        .plan_first      (plan_first),
        .plan_go         (plan_go),
        .tag_hit         (tag_hit),
        .miss_half       (miss_half),
        .rechoose        (rechoose),
        .tag_follow      (tag_follow),
        .fetch_start     (fetch_start),
        .fetch_done      (fetch_done),
        .fetch_cancel    (fetch_cancel),
        .claim_valid     (claim_valid),
        .claim_half      (claim_half),
        .job_push        (job_push),
        .job_valid       (job_valid),
        .job_pop         (job_pop),
        .job_head        (job_head)
    );

    // Mark an entry resident once its first job is queued, with its weights in a half
    always @(posedge clk) begin
        if (!rst_n) begin
            iv_resident_reg <= 2'b00;
        end else begin
            for (index = 0; index < 2; index = index + 1) begin
                if (iv_fill && (in_ptr_reg[0] == index[0])) begin
                    iv_resident_reg[index] <= 1'b0;
                end else if (job_push && (plan_entry == index[0])) begin
                    iv_resident_reg[index] <= 1'b1;
                end
            end
        end
    end

    // Array sequencer and tile output
    wire                comp_entry;
    wire [`BW_NCTX-1:0] tiles_held;

    bw_comb_seq u_seq (
        .clk            (clk),
        .rst_n          (rst_n),
        .ctx_kill       (ctx_kill),
        .job_valid      (job_valid),
        .job_pop        (job_pop),
        .job_push       (job_push),
        .job_first      (plan_first),
        .job_head       (job_head),
        .comp_entry_out (comp_entry),
        .comp_ptr       (comp_ptr),
        .entry_info     (iv_info_reg[comp_entry]),
        .entry_desc     (iv_desc[comp_entry]),
        .entry_pass2    (iv_pass_reg[comp_entry]),
        .entry_flen_in  (iv_flen_in[comp_entry]),
        .entry_vertices (iv_vertices[comp_entry]),
        .entry_killed   (iv_drop_reg[comp_entry]),
        .slot_ready     (slot_ready),
        .slot_use_ptr   (slot_use_ptr),
        .slot_drained   (slot_drained),
        .act_re         (act_re),
        .act_k          (act_k),
        .act_data       (act_data),
        .free_valid     (free_valid),
        .free_half      (free_half),
        .bias_re        (bias_re),
        .bias_half      (bias_half),
        .bias_tile      (bias_tile),
        .bias_rdata     (bias_rdata),
        .wread          (wread),
        .wread_half     (wread_half),
        .wread_addr     (wread_addr),
        .wbuf_rdata     (wbuf_rdata),
        .tile_want      (tile_want),
        .tile_bf16      (tile_bf16),
        .room_joined    (room_joined),
        .room_split     (room_split),
        .in_tile        (in_tile),
        .engaged        (engaged),
        .cur_split      (cur_split),
        .cur_ctx        (cur_ctx),
        .grant_joined   (grant_joined),
        .grant_split    (grant_split),
        .gap_ok         (gap_ok),
        .order_target   (order_target),
        .other_retired  (other_retired),
        .issue          (issue),
        .tile_end       (tile_end),
        .group_open     (group_open),
        .feed_valid     (feed_valid),
        .feed_active    (feed_active),
        .feed_split     (feed_split),
        .feed_act       (feed_act),
        .feed_first     (feed_first),
        .feed_last      (feed_last),
        .feed_weight    (feed_weight),
        .drain_valid    (drain_valid),
        .drain_row      (drain_row),
        .drain_split    (drain_split),
        .row_valid      (row_valid),
        .row_data       (row_data),
        .m_tile_valid   (m_tile_valid),
        .m_tile_ready   (m_tile_ready),
        .m_tile_info    (m_tile_info),
        .m_tile_vertex  (m_tile_vertex),
        .m_tile_col     (m_tile_col),
        .m_tile_data    (m_tile_data),
        .m_tile_bias    (m_tile_bias),
        .m_tile_iv_last (m_tile_iv_last),
        .m_tile_pass    (m_tile_pass),
        .tiles_held     (tiles_held),
        .order_mark     (order_mark),
        .retired        (retired)
    );

    // Drop a killed entry from the busy report once its half is released, so a kill does not wait for the interval ahead of it
    wire [1:0] iv_gone = iv_drop_reg & iv_released;

    // Report every context with work in this side
    reg [`BW_NCTX-1:0] busy_now;

    always @* begin
        for (index = 0; index < `BW_NCTX; index = index + 1) begin
            busy_now[index] = tiles_held[index] ||
                              ((iv_held != 2'd0) && (iv_ctx[comp_ptr[0]] == index[2:0])) ||
                              ((iv_held == 2'd2) && !iv_gone[!comp_ptr[0]] && (iv_ctx[!comp_ptr[0]] == index[2:0])) ||
                              (chain_hold_reg[0] && (chain_info_reg[0][`BW_WUI_CTX] == index[2:0])) ||
                              (chain_hold_reg[1] && (chain_info_reg[1][`BW_WUI_CTX] == index[2:0])) ||
                              (chain_release_reg && (chain_info_reg[chain_release_half_reg][`BW_WUI_CTX] == index[2:0])) ||
                              (iv_take && (s_iv_info[`BW_WUI_CTX] == index[2:0]));
        end
    end

    assign busy = busy_now;

    // Entries not yet finished by the array, for ordering against the other side
    assign ent_open[0] = (((iv_held != 2'd0) && (comp_ptr[0] == 1'b0)) || (iv_held == 2'd2)) && !iv_gone[0];
    assign ent_open[1] = (((iv_held != 2'd0) && (comp_ptr[0] == 1'b1)) || (iv_held == 2'd2)) && !iv_gone[1];
    assign ent_ctx     = {iv_ctx[1], iv_ctx[0]};
    assign fill_entry  = in_ptr_reg[0];
    assign cur_entry   = comp_entry;

endmodule
