// Combination side: one bw_pipe half and one pair of the array
`include "bw_defs.vh"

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
    input  wire [2:0]                             iv_fill_seq,

    // Row reads from bw_pipe
    output wire                                   m_cr_valid,
    input  wire                                   m_cr_ready,
    output wire                                   m_cr_half,
    output wire                                   m_cr_hidden,
    output wire [`BW_VOFF_W-1:0]                  m_cr_vertex,
    output wire [4:0]                             m_cr_group,
    input  wire                                   s_cr_valid,
    input  wire [`BW_PIPE_ELEMS*`BW_ACC_W-1:0]    s_cr_data,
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
    output wire [3:0]                             bias_tile,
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
    output wire [2:0]                             cur_seq,
    output wire [1:0]                             ent_open,
    output wire [2*`BW_CTX_W-1:0]                 ent_ctx,
    output wire [2*3-1:0]                         ent_seq,
    input  wire                                   grant_joined,
    input  wire                                   grant_split,
    input  wire                                   gap_ok,
    input  wire                                   behind,
    output wire                                   issue,
    output wire                                   tile_end,

    // Operands lined up for the arrays
    output wire                                   feed_valid,
    output wire                                   feed_split,
    output wire [32*8-1:0]                        feed_act,
    output wire                                   feed_first,
    output wire                                   feed_last,
    output wire [`BW_DATA_W-1:0]                  feed_weight,
    output wire                                   ffeed_valid,
    output wire                                   ffeed_first,
    output wire                                   ffeed_last,
    output wire [32*16-1:0]                       ffeed_act,
    output wire [`BW_DATA_W-1:0]                  ffeed_low,
    output wire                                   float_use,

    // Row readout
    output wire                                   drain_valid,
    output wire [4:0]                             drain_row,
    output wire                                   drain_bf16,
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

    output wire [`BW_NCTX-1:0]                    tiles_held,
    output wire [`BW_NCTX-1:0]                    busy
);

    // Job fields
    localparam JOB_LAST_JOB    = 0;
    localparam JOB_LAST_PASS   = 1;
    localparam JOB_HOLDS       = 2;
    localparam JOB_HALF        = 3;
    localparam JOB_TILES       = 4;
    localparam JOB_TILE_FIRST  = 9;
    localparam JOB_GROUP_LAST  = 14;
    localparam JOB_GROUP_FIRST = 19;
    localparam JOB_ENTRY       = 24;
    localparam JOB_W           = 25;

    integer index;
    genvar  lane;

    // Interval table, two entries used in arrival order
    reg  [`BW_WUI_W-1:0] iv_info_reg [0:1];
    reg  [1:0]           iv_pipe_half_reg;
    reg  [1:0]           iv_drop_reg;
    reg  [1:0]           iv_empty_reg;
    reg  [1:0]           iv_pass_reg;
    reg  [2:0]           iv_seq_reg [0:1];
    reg  [1:0]           in_ptr_reg;
    reg  [1:0]           plan_ptr_reg;
    reg  [1:0]           comp_ptr_reg;
    wire [1:0]           iv_released;
    reg  [1:0]           iv_resident_reg;

    // Halves kept between the two passes of a chained layer
    reg  [1:0]           chain_hold_reg;
    reg  [1:0]           chain_hdone_reg;
    reg  [`BW_WUI_W-1:0] chain_info_reg [0:1];
    wire                 keep_valid;
    wire                 keep_half;

    wire [1:0] iv_held = in_ptr_reg - comp_ptr_reg;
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
            iv_seq_reg[in_ptr_reg[0]]       <= iv_fill_seq;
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
    reg  [1:0]      slot_use_ptr_reg;
    wire [1:0]      slot_ready;
    wire            act_re;
    wire [9:0]      act_k;
    wire [32*16-1:0] act_data;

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
        .s_cr_count      (s_cr_count),
        .m_release_valid (input_release_valid),
        .m_release_half  (input_release_half),
        .keep_valid      (keep_valid),
        .keep_half       (keep_half),
        .slot_ready      (slot_ready),
        .slot_use_ptr    (slot_use_ptr_reg),
        .act_re          (act_re),
        .act_slot        (slot_use_ptr_reg[0]),
        .act_k           (act_k),
        .act_data        (act_data)
    );


    // Plan jobs: a whole interval when the matrix fits a half, else one group and one pass
    localparam PLAN_IDLE  = 3'd0;
    localparam PLAN_JOB   = 3'd1;
    localparam PLAN_WAIT  = 3'd2;
    localparam PLAN_LOAD  = 3'd3;
    localparam PLAN_PUSH  = 3'd4;

    reg  [2:0]  plan_state_reg;
    reg  [4:0]  plan_group_reg;
    reg  [3:0]  plan_pass_reg;
    reg         plan_half_reg;
    reg         plan_holds_reg;

    /* verilator lint_off UNUSEDSIGNAL */
    wire                  plan_entry    = plan_ptr_reg[0];
    wire [`BW_WUI_W-1:0]  plan_info     = iv_info_reg[plan_entry];
    wire [511:0]          plan_desc     = iv_desc[plan_entry];
    wire                  plan_bf16     = plan_desc[`BW_D_FMT];

    assign plan_ctx      = plan_info[`BW_WUI_CTX];
    assign plan_seq      = plan_info[`BW_WUI_LAYER_SEQ];
    assign plan_pass2    = iv_pass_reg[plan_entry];
    assign plan_flen_in  = plan_desc[`BW_D_FLEN_IN];
    assign plan_flen_out = plan_desc[`BW_D_FLEN_OUT];
    assign plan_w        = plan_desc[`BW_D_W];
    assign plan_bias     = plan_desc[`BW_D_BIAS];

    // Plan in words of 64 bytes, so a BF16 tile of 64 columns is two words per k
    assign plan_row_bytes = plan_bf16 ? {plan_flen_out, 1'b0} : {1'b0, plan_flen_out};
    wire [11:0]           plan_bytes_less = plan_row_bytes - 1'b1;
    wire [5:0]            plan_tiles_all = plan_bytes_less[11:6] + 6'd1;
    wire [5:0]            plan_per_pass = (plan_flen_in <= 11'd256) ? 6'd16 :
                                          (plan_flen_in <= 11'd512) ? 6'd8 : 6'd4;
    wire                  plan_fits     = (plan_tiles_all <= plan_per_pass);
    wire [3:0]            plan_last_pass = (plan_per_pass == 6'd16) ? {2'd0, plan_bytes_less[11:10]} :
                                           (plan_per_pass == 6'd8)  ? {1'd0, plan_bytes_less[11:9]} :
                                                                      {1'd0, plan_bytes_less[10:8]};
    wire [`BW_FLEN_W-1:0] plan_vert_less = iv_vertices[plan_entry] - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [4:0]            plan_last_group = plan_vert_less[9:5];
    // Passes of a streamed matrix hold four, eight or sixteen words per k
    assign                plan_tile_first = plan_fits ? 5'd0 :
                                            (plan_per_pass == 6'd16) ? {plan_pass_reg[0], 4'd0} :
                                            (plan_per_pass == 6'd8)  ? {plan_pass_reg[1:0], 3'd0} :
                                                                       {plan_pass_reg[2:0], 2'd0};
    wire [5:0]            plan_tiles_left = plan_tiles_all - {1'b0, plan_tile_first};
    assign                plan_tiles    = plan_fits ? plan_tiles_all[4:0] :
                                          (plan_tiles_left < plan_per_pass) ? plan_tiles_left[4:0] : plan_per_pass[4:0];
    assign                plan_pass     = plan_fits ? 4'd0 : plan_pass_reg;
    assign                plan_killed   = iv_drop_reg[plan_entry];
    wire                  plan_last_job = plan_fits || ((plan_group_reg == plan_last_group) && (plan_pass_reg == plan_last_pass));
    wire                  plan_last_pass_now = plan_fits || (plan_pass_reg == plan_last_pass);

    wire             job_ready;
    wire             job_push  = (plan_state_reg == PLAN_PUSH) && job_ready;
    wire [JOB_W-1:0] job_in    = {plan_entry,
                                  plan_fits ? 5'd0 : plan_group_reg,
                                  plan_fits ? plan_last_group : plan_group_reg,
                                  plan_tile_first,
                                  plan_tiles,
                                  plan_half_reg,
                                  plan_holds_reg,
                                  plan_last_pass_now,
                                  plan_last_job};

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

    assign plan_state  = plan_state_reg;
    assign plan_half   = plan_half_reg;
    assign plan_holds  = plan_holds_reg;
    assign claim_valid = job_push && plan_holds_reg;
    assign claim_half  = plan_half_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            plan_state_reg <= PLAN_IDLE;
            plan_ptr_reg   <= 2'd0;
        end else begin
            case (plan_state_reg)
                PLAN_IDLE: begin
                    if (plan_ptr_reg != in_ptr_reg) begin
                        plan_state_reg <= PLAN_JOB;
                    end
                end
                PLAN_JOB: begin
                    if (plan_killed) begin
                        plan_state_reg <= PLAN_PUSH;
                    end else if (plan_go && !tag_follow) begin
                        plan_state_reg <= (|tag_hit) ? PLAN_PUSH : PLAN_WAIT;
                    end
                end
                PLAN_WAIT: begin
                    if (plan_killed) begin
                        plan_state_reg <= PLAN_PUSH;
                    end else if (fetch_start) begin
                        plan_state_reg <= PLAN_LOAD;
                    end
                end
                PLAN_LOAD: begin
                    if (fetch_done || fetch_cancel) begin
                        plan_state_reg <= PLAN_PUSH;
                    end
                end
                PLAN_PUSH: begin
                    if (job_push) begin
                        plan_state_reg <= PLAN_IDLE;
                        if (plan_last_job) begin
                            plan_ptr_reg <= plan_ptr_reg + 1'b1;
                        end
                    end
                end
                default: begin
                    plan_state_reg <= PLAN_IDLE;
                end
            endcase
        end
    end

    // Step through groups and passes of a streamed matrix
    always @(posedge clk) begin
        if (!rst_n) begin
            plan_group_reg <= 5'd0;
            plan_pass_reg  <= 4'd0;
        end else if (job_push) begin
            if (plan_last_job) begin
                plan_group_reg <= 5'd0;
                plan_pass_reg  <= 4'd0;
            end else if (plan_pass_reg == plan_last_pass) begin
                plan_group_reg <= plan_group_reg + 1'b1;
                plan_pass_reg  <= 4'd0;
            end else begin
                plan_pass_reg <= plan_pass_reg + 1'b1;
            end
        end
    end

    // Choose the half and whether the job holds it
    always @(posedge clk) begin
        if (plan_state_reg == PLAN_JOB) begin
            plan_half_reg  <= (|tag_hit) ? tag_hit[1] : miss_half;
            plan_holds_reg <= !plan_killed;
        end else if ((plan_state_reg == PLAN_WAIT) && rechoose) begin
            plan_half_reg <= !plan_half_reg;
        end else if ((plan_state_reg == PLAN_WAIT) && plan_killed) begin
            plan_holds_reg <= 1'b0;
        end else if ((plan_state_reg == PLAN_LOAD) && fetch_cancel) begin
            plan_holds_reg <= 1'b0;
        end
    end

    // Jobs for the array
    wire             job_valid;
    wire [JOB_W-1:0] job_head;
    wire             job_pop;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (JOB_W),
        .DEPTH (4)
    ) u_jobs (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (job_push),
        .s_ready (job_ready),
        .s_data  (job_in),
        .m_valid (job_valid),
        .m_ready (job_pop),
        .m_data  (job_head),
        .level   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */


    // Array sequencer
    localparam COMP_IDLE  = 3'd0;
    localparam COMP_GROUP = 3'd1;
    localparam COMP_RUN   = 3'd2;
    localparam COMP_NEXT  = 3'd3;
    localparam COMP_END   = 3'd4;

    reg  [2:0]            comp_state_reg;
    // The first group of a job is taken from the queue head when the job starts
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [JOB_W-1:0]      comp_job_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [4:0]            comp_group_reg;
    reg  [4:0]            comp_tile_reg;
    reg  [9:0]            comp_k_reg;
    reg                   comp_sub_reg;
    reg                   comp_split_reg;
    reg  [1:0]            comp_phase_reg;

    wire                  comp_entry      = comp_job_reg[JOB_ENTRY];
    wire [4:0]            comp_group_last = comp_job_reg[JOB_GROUP_LAST +: 5];
    wire [4:0]            comp_word_first = comp_job_reg[JOB_TILE_FIRST +: 5];
    wire [4:0]            comp_words      = comp_job_reg[JOB_TILES +: 5];
    wire                  comp_half       = comp_job_reg[JOB_HALF];
    wire                  comp_holds      = comp_job_reg[JOB_HOLDS];
    wire                  comp_last_pass  = comp_job_reg[JOB_LAST_PASS];
    wire                  comp_last_job   = comp_job_reg[JOB_LAST_JOB];
    wire [`BW_WUI_W-1:0]  comp_info       = iv_info_reg[comp_entry];
    wire                  comp_pass2      = iv_pass_reg[comp_entry];
    // Only the format and the output length are taken from the descriptor here
    /* verilator lint_off UNUSEDSIGNAL */
    wire [511:0]          comp_desc       = iv_desc[comp_entry];
    /* verilator lint_on UNUSEDSIGNAL */
    wire                  comp_bf16       = comp_desc[`BW_D_FMT];
    wire [`BW_FLEN_W-1:0] comp_flen_in    = iv_flen_in[comp_entry];
    wire [`BW_FLEN_W-1:0] comp_rows_left  = iv_vertices[comp_entry] - {1'b0, comp_group_reg, 5'd0};
    reg  [5:0]            comp_rows_reg;
    wire                  comp_killed     = iv_drop_reg[comp_entry];
    // A BF16 tile uses words 2t and 2t + 1 of the pass, and a pass of BF16 always starts on an even word
    wire [4:0]            comp_tiles      = comp_bf16 ? ({1'b0, comp_words[4:1]} + {4'd0, comp_words[0]}) : comp_words;
    wire [3:0]            comp_tile_first = comp_bf16 ? comp_word_first[4:1] : comp_word_first[3:0];
    wire [3:0]            comp_tile_abs   = comp_tile_first + comp_tile_reg[3:0];
    wire                  comp_k_last     = ({1'b0, comp_k_reg} == comp_flen_in - 1'b1);
    wire                  comp_tile_last  = (comp_tile_reg == comp_tiles - 1'b1);

    // A split tile runs rows 0 to 15 of the group, then rows 16 to 31, each on the side's own pair
    wire                  comp_at_start   = (comp_k_reg == 10'd0) && !comp_sub_reg;
    wire                  comp_split      = comp_at_start ? grant_split : comp_split_reg;
    wire                  comp_two_subs   = (comp_rows_reg > 6'd16);
    wire                  comp_sub_last   = !comp_split || comp_sub_reg || !comp_two_subs;
    wire [5:0]            comp_tile_rows  = !comp_split ? comp_rows_reg :
                                            comp_sub_reg ? (comp_rows_reg - 6'd16) :
                                            comp_two_subs ? 6'd16 : comp_rows_reg;

    wire                  out_tile_room;
    wire                  out_start_room;
    wire                  out_start_room_split;

    assign tile_want   = (comp_state_reg == COMP_RUN) && !comp_killed && comp_at_start && (comp_phase_reg == 2'd0);
    assign tile_bf16   = comp_bf16;
    assign room_joined = out_start_room;
    assign room_split  = out_start_room_split;
    assign in_tile     = ((comp_state_reg == COMP_RUN) && !comp_at_start) || (comp_phase_reg != 2'd0);
    assign engaged     = (comp_state_reg == COMP_RUN) && !comp_killed;
    assign cur_split   = comp_split;
    assign cur_ctx     = comp_info[`BW_WUI_CTX];
    assign cur_seq     = iv_seq_reg[comp_entry];

    // BF16 operands enter every fourth cycle, and the second weight word is read in the cycle after the issue
    wire comp_room  = gap_ok && out_tile_room && !behind;
    wire comp_go    = !comp_at_start || grant_joined || grant_split;
    wire comp_issue = (comp_state_reg == COMP_RUN) && !comp_killed && (comp_phase_reg == 2'd0) && comp_go &&
                      (!comp_k_last || comp_room);
    wire comp_end_tile  = comp_issue && comp_k_last;
    wire comp_end_whole = comp_end_tile && comp_sub_last;
    wire comp_high_read = (comp_phase_reg == 2'd1);

    assign issue    = comp_issue;
    assign tile_end = comp_end_tile;
    assign job_pop  = (comp_state_reg == COMP_IDLE) && job_valid;

    always @(posedge clk) begin
        if (!rst_n) begin
            comp_state_reg   <= COMP_IDLE;
            comp_ptr_reg     <= 2'd0;
            slot_use_ptr_reg <= 2'd0;
        end else begin
            case (comp_state_reg)
                COMP_IDLE: begin
                    if (job_valid) begin
                        comp_state_reg <= COMP_GROUP;
                    end
                end
                COMP_GROUP: begin
                    if (slot_ready[slot_use_ptr_reg[0]]) begin
                        comp_state_reg <= comp_killed ? COMP_NEXT : COMP_RUN;
                    end
                end
                COMP_RUN: begin
                    if (comp_killed || (comp_end_whole && comp_tile_last)) begin
                        comp_state_reg <= COMP_NEXT;
                    end
                end
                COMP_NEXT: begin
                    if (comp_last_pass) begin
                        slot_use_ptr_reg <= slot_use_ptr_reg + 1'b1;
                    end
                    comp_state_reg <= (comp_group_reg == comp_group_last) ? COMP_END : COMP_GROUP;
                end
                COMP_END: begin
                    if (comp_last_job) begin
                        comp_ptr_reg <= comp_ptr_reg + 1'b1;
                    end
                    comp_state_reg <= COMP_IDLE;
                end
                default: begin
                    comp_state_reg <= COMP_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (job_pop) begin
            comp_job_reg   <= job_head;
            comp_group_reg <= job_head[JOB_GROUP_FIRST +: 5];
        end else if ((comp_state_reg == COMP_NEXT) && (comp_group_reg != comp_group_last)) begin
            comp_group_reg <= comp_group_reg + 1'b1;
        end
        if (comp_state_reg == COMP_GROUP) begin
            comp_tile_reg <= 5'd0;
            comp_k_reg    <= 10'd0;
            comp_sub_reg  <= 1'b0;
            comp_rows_reg <= (comp_rows_left > 11'd32) ? 6'd32 : comp_rows_left[5:0];
        end else if (comp_issue) begin
            if (comp_at_start) begin
                comp_split_reg <= grant_split;
            end
            if (comp_k_last) begin
                comp_k_reg <= 10'd0;
                if (comp_sub_last) begin
                    comp_sub_reg  <= 1'b0;
                    comp_tile_reg <= comp_tile_reg + 1'b1;
                end else begin
                    comp_sub_reg <= 1'b1;
                end
            end else begin
                comp_k_reg <= comp_k_reg + 1'b1;
            end
        end
    end

    // Count the four cycles of a BF16 k
    always @(posedge clk) begin
        if (!rst_n) begin
            comp_phase_reg <= 2'd0;
        end else if (comp_issue && comp_bf16) begin
            comp_phase_reg <= 2'd1;
        end else if (comp_phase_reg != 2'd0) begin
            comp_phase_reg <= comp_phase_reg + 1'b1;
        end
    end

    // Report the weight half this job held once the job is done
    assign free_valid = (comp_state_reg == COMP_END) && comp_holds;
    assign free_half  = comp_half;

    // Weight reads of the job's half
    reg  [11:0]           comp_word_base_reg;
    reg  [11:0]           comp_high_addr_reg;
    wire [11:0]           comp_waddr = comp_word_base_reg + {2'd0, comp_k_reg};

    always @(posedge clk) begin
        if (comp_state_reg == COMP_GROUP) begin
            comp_word_base_reg <= 12'd0;
        end else if (comp_end_whole) begin
            comp_word_base_reg <= comp_word_base_reg + (comp_bf16 ? {comp_flen_in, 1'b0} : {1'b0, comp_flen_in});
        end
        comp_high_addr_reg <= comp_waddr + {1'b0, comp_flen_in};
    end

    // Skip the second BF16 word of a k issued in the cycle of a kill, because the kill also drops the half's tag
    assign wread      = comp_issue || (comp_high_read && !comp_killed);
    assign wread_half = comp_half;
    assign wread_addr = comp_high_read ? comp_high_addr_reg : comp_waddr;

    assign bias_re   = comp_end_tile;
    assign bias_half = comp_half;
    assign bias_tile = comp_tile_abs;

    assign act_re = comp_issue;
    assign act_k  = comp_k_reg;

    // Line up operands for the arrays
    reg                   feed_valid_reg [0:1];
    reg                   feed_bf16_reg  [0:1];
    reg                   feed_first_reg [0:1];
    reg                   feed_last_reg  [0:1];
    reg                   feed_split_reg [0:1];
    reg                   feed_sub_reg   [0:1];
    reg                   feed_half_reg;
    reg  [`BW_DATA_W-1:0] feed_weight_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            feed_valid_reg[0] <= 1'b0;
            feed_valid_reg[1] <= 1'b0;
        end else begin
            feed_valid_reg[0] <= comp_issue;
            feed_valid_reg[1] <= feed_valid_reg[0];
        end
        feed_bf16_reg[0]  <= comp_bf16;
        feed_bf16_reg[1]  <= feed_bf16_reg[0];
        feed_first_reg[0] <= (comp_k_reg == 10'd0);
        feed_first_reg[1] <= feed_first_reg[0];
        feed_last_reg[0]  <= comp_k_last;
        feed_last_reg[1]  <= feed_last_reg[0];
        feed_split_reg[0] <= comp_split;
        feed_split_reg[1] <= feed_split_reg[0];
        feed_sub_reg[0]   <= comp_sub_reg;
        feed_sub_reg[1]   <= feed_sub_reg[0];
        feed_half_reg     <= comp_half;
        feed_weight_reg   <= wbuf_rdata[`BW_DATA_W*feed_half_reg +: `BW_DATA_W];
    end

    // Pick the INT8 activations from the low byte of each lane, rows 16 to 31 first in the second half of a split tile
    wire [32*8-1:0] act_int;

    generate
        for (lane = 0; lane < 32; lane = lane + 1) begin : g_act_int
            if (lane < 16) begin : g_low
                assign act_int[8*lane +: 8] = feed_sub_reg[1] ? act_data[16*(lane+16) +: 8] : act_data[16*lane +: 8];
            end else begin : g_high
                assign act_int[8*lane +: 8] = act_data[16*lane +: 8];
            end
        end
    endgenerate

    assign feed_valid  = feed_valid_reg[1] && !feed_bf16_reg[1];
    assign feed_split  = feed_split_reg[1];
    assign feed_act    = act_int;
    assign feed_first  = feed_first_reg[1];
    assign feed_last   = feed_last_reg[1];
    assign feed_weight = feed_weight_reg;

    // Hold the first weight word and the activations one more cycle for the BF16 array
    reg                   ffeed_valid_reg;
    reg                   ffeed_first_reg;
    reg                   ffeed_last_reg;
    reg  [32*16-1:0]      ffeed_act_reg;
    reg  [`BW_DATA_W-1:0] ffeed_low_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            ffeed_valid_reg <= 1'b0;
        end else begin
            ffeed_valid_reg <= feed_valid_reg[1] && feed_bf16_reg[1];
        end
        ffeed_first_reg <= feed_first_reg[1];
        ffeed_last_reg  <= feed_last_reg[1];
        ffeed_act_reg   <= act_data;
        ffeed_low_reg   <= feed_weight_reg;
    end

    assign ffeed_valid = ffeed_valid_reg;
    assign ffeed_first = ffeed_first_reg;
    assign ffeed_last  = ffeed_last_reg;
    assign ffeed_act   = ffeed_act_reg;
    assign ffeed_low   = ffeed_low_reg;
    assign float_use   = feed_valid_reg[0] || ffeed_valid_reg || (drain_valid && drain_bf16);

    // Tile output
    wire                 retire_valid;
    wire [`BW_CTX_W-1:0] retire_ctx;

    bw_comb_out u_out (
        .clk              (clk),
        .rst_n            (rst_n),
        .ctx_kill         (ctx_kill),
        .tile_end         (comp_end_tile),
        .tile_bf16        (comp_bf16),
        .tile_split       (comp_split),
        .tile_second      (comp_pass2),
        .tile_flen_out    (comp_desc[`BW_D_FLEN_OUT]),
        .tile_info        (comp_info),
        .tile_vertex      (comp_info[`BW_WUI_IV_BASE] + {14'd0, comp_group_reg, comp_split && comp_sub_reg, 4'd0}),
        .tile_rows        (comp_tile_rows),
        .tile_col         ({1'b0, comp_tile_abs, 6'd0}),
        .tile_iv_last     (comp_last_job && (comp_group_reg == comp_group_last) && comp_last_pass && comp_tile_last &&
                           comp_sub_last),
        .tile_bias        (bias_rdata),
        .tile_room        (out_tile_room),
        .start_room       (out_start_room),
        .start_room_split (out_start_room_split),
        .drain_valid      (drain_valid),
        .drain_row        (drain_row),
        .drain_bf16       (drain_bf16),
        .drain_split      (drain_split),
        .row_valid        (row_valid),
        .row_data         (row_data),
        .m_tile_valid     (m_tile_valid),
        .m_tile_ready     (m_tile_ready),
        .m_tile_info      (m_tile_info),
        .m_tile_vertex    (m_tile_vertex),
        .m_tile_col       (m_tile_col),
        .m_tile_data      (m_tile_data),
        .m_tile_bias      (m_tile_bias),
        .m_tile_iv_last   (m_tile_iv_last),
        .m_tile_pass      (m_tile_pass),
        .retire_valid     (retire_valid),
        .retire_ctx       (retire_ctx)
    );

    // Count tiles in flight per context
    reg [2:0]            tiles_reg [0:`BW_NCTX-1];
    reg [`BW_NCTX-1:0]   busy_now;
    reg [`BW_NCTX-1:0]   held_now;
    wire [`BW_CTX_W-1:0] comp_ctx = comp_info[`BW_WUI_CTX];

    always @(posedge clk) begin
        if (!rst_n) begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                tiles_reg[index] <= 3'd0;
            end
        end else begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                if ((comp_end_tile && (comp_ctx == index[2:0])) && !(retire_valid && (retire_ctx == index[2:0]))) begin
                    tiles_reg[index] <= tiles_reg[index] + 1'b1;
                end else if (!(comp_end_tile && (comp_ctx == index[2:0])) && (retire_valid && (retire_ctx == index[2:0]))) begin
                    tiles_reg[index] <= tiles_reg[index] - 1'b1;
                end
            end
        end
    end

    // Drop a killed entry from the busy report once its half is released, so a kill does not wait for the interval ahead of it
    wire [1:0] iv_gone = iv_drop_reg & iv_released;

    // Report every context with work in this side
    always @* begin
        for (index = 0; index < `BW_NCTX; index = index + 1) begin
            held_now[index] = (tiles_reg[index] != 3'd0);
            busy_now[index] = (tiles_reg[index] != 3'd0) ||
                              ((iv_held != 2'd0) && (iv_ctx[comp_ptr_reg[0]] == index[2:0])) ||
                              ((iv_held == 2'd2) && !iv_gone[!comp_ptr_reg[0]] && (iv_ctx[!comp_ptr_reg[0]] == index[2:0])) ||
                              (chain_hold_reg[0] && (chain_info_reg[0][`BW_WUI_CTX] == index[2:0])) ||
                              (chain_hold_reg[1] && (chain_info_reg[1][`BW_WUI_CTX] == index[2:0])) ||
                              (chain_release_reg && (chain_info_reg[chain_release_half_reg][`BW_WUI_CTX] == index[2:0])) ||
                              (iv_take && (s_iv_info[`BW_WUI_CTX] == index[2:0]));
        end
    end

    assign tiles_held = held_now;
    assign busy       = busy_now;

    // Entries not yet finished by the array, for ordering against the other side
    assign ent_open[0] = (((iv_held != 2'd0) && (comp_ptr_reg[0] == 1'b0)) || (iv_held == 2'd2)) && !iv_gone[0];
    assign ent_open[1] = (((iv_held != 2'd0) && (comp_ptr_reg[0] == 1'b1)) || (iv_held == 2'd2)) && !iv_gone[1];
    assign ent_ctx     = {iv_ctx[1], iv_ctx[0]};
    assign ent_seq     = {iv_seq_reg[1], iv_seq_reg[0]};

endmodule
