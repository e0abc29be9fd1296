// Combination array sequencer
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_seq (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Jobs from the planner
    input  wire                                   job_valid,
    output wire                                   job_pop,
    input  wire                                   job_push,
    input  wire                                   job_first,
    input  wire [`BW_CJOB_W-1:0]                  job_head,

    // Interval table entry of the current job
    output wire                                   comp_entry_out,
    output wire [1:0]                             comp_ptr,
    input  wire [`BW_WUI_W-1:0]                   entry_info,
    input  wire [511:0]                           entry_desc,
    input  wire                                   entry_pass2,
    input  wire [`BW_FLEN_W-1:0]                  entry_flen_in,
    input  wire [`BW_FLEN_W-1:0]                  entry_vertices,
    input  wire                                   entry_killed,

    // Activation slots of the input stage
    input  wire [1:0]                             slot_ready,
    output wire [1:0]                             slot_use_ptr,
    output wire [`BW_FLEN_W-1:0]                  slot_drained,
    output wire                                   act_re,
    output wire [9:0]                             act_k,
    input  wire [`BW_COMB_ROWS*16-1:0]            act_data,

    // Weight half of the job
    output wire                                   free_valid,
    output wire                                   free_half,
    output wire                                   bias_re,
    output wire                                   bias_half,
    output wire [`BW_COMB_TILE_W-1:0]             bias_tile,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      bias_rdata,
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
    input  wire                                   grant_joined,
    input  wire                                   grant_split,
    input  wire                                   gap_ok,
    input  wire [`BW_COMB_ORDER_W-1:0]            order_target,
    input  wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0]   other_retired,
    output wire                                   issue,
    output wire                                   tile_end,
    output wire                                   group_open,

    // Operands lined up for the array, a BF16 k as its low bytes with valid and its high bytes in the next cycle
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

    output wire [`BW_NCTX-1:0]                    tiles_held,
    output wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0]   order_mark,
    output wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0]   retired
);

    localparam ROWS      = `BW_COMB_ROWS;
    localparam ROW_W     = `BW_COMB_ROW_W;
    localparam HALF_ROWS = ROWS / 2;
    localparam GROUP_W   = `BW_COMB_GROUP_W;
    localparam TILE_W    = `BW_COMB_TILE_W;
    localparam COL_W     = $clog2(`BW_TILE_OUT);
    localparam TILE_BITS = `BW_TILE_OUT * 8;
    // At 64 columns a weight word is one INT8 tile row and half a BF16 one, at 32 two INT8 tile rows or one BF16
    localparam WIDE      = (`BW_TILE_OUT == 64);
    localparam ORDER_W   = `BW_COMB_ORDER_W;
    // Tiles of one context queued on this side
    localparam QUEUED_W  = 3;

    integer index;
    genvar  lane;

    // Sequencer states
    localparam COMP_IDLE  = 3'd0;
    localparam COMP_GROUP = 3'd1;
    localparam COMP_RUN   = 3'd2;
    localparam COMP_NEXT  = 3'd3;
    localparam COMP_END   = 3'd4;

    reg  [2:0]            comp_state_reg;
    reg  [1:0]            comp_ptr_reg;
    reg  [1:0]            slot_use_ptr_reg;
    // The first group of a job is taken from the queue head when the job starts
    /* verilator lint_off UNUSEDSIGNAL */
    reg  [`BW_CJOB_W-1:0]      comp_job_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    reg  [GROUP_W-1:0]    comp_group_reg;
    reg  [TILE_W:0]       comp_tile_reg;
    reg  [TILE_W:0]       comp_tiles_reg;
    reg  [TILE_W-1:0]     comp_tile_first_reg;
    reg  [9:0]            comp_k_reg;
    reg                   comp_sub_reg;
    reg                   comp_split_reg;
    reg  [1:0]            comp_phase_reg;

    wire                  comp_entry      = comp_job_reg[`BW_CJOB_ENTRY];
    wire [GROUP_W-1:0]    comp_group_last = comp_job_reg[`BW_CJOB_GROUP_LAST];
    wire [4:0]            comp_word_first = comp_job_reg[`BW_CJOB_TILE_FIRST];
    wire [4:0]            comp_words      = comp_job_reg[`BW_CJOB_TILES];
    wire                  comp_half       = comp_job_reg[`BW_CJOB_HALF];
    wire                  comp_holds      = comp_job_reg[`BW_CJOB_HOLDS];
    wire                  comp_last_pass  = comp_job_reg[`BW_CJOB_LAST_PASS];
    wire                  comp_last_job   = comp_job_reg[`BW_CJOB_LAST_JOB];
    wire [`BW_WUI_W-1:0]  comp_info       = entry_info;
    wire                  comp_pass2      = entry_pass2;
    // Only the format and the output length are taken from the descriptor here
    /* verilator lint_off UNUSEDSIGNAL */
    wire [511:0]          comp_desc       = entry_desc;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                  comp_bf16       = comp_desc[`BW_D_FMT];
    wire [`BW_FLEN_W-1:0] comp_flen_in    = entry_flen_in;
    wire [`BW_FLEN_W-1:0] comp_rows_left  = entry_vertices - {1'b0, comp_group_reg, {ROW_W{1'b0}}};
    wire [`BW_FLEN_W-1:0] comp_rows_next  = comp_rows_left - ROWS[`BW_FLEN_W-1:0];
    reg  [ROW_W:0]        comp_rows_reg;
    wire                  comp_killed     = entry_killed;

    // Cut the job's weight words into tiles by column: a word holds 64 INT8 or 32 BF16 columns
    wire [`BW_FLEN_W-1:0] comp_flen_out   = comp_desc[`BW_D_FLEN_OUT];
    wire [`BW_FLEN_W-1:0] comp_col_first  = comp_bf16 ? {1'b0, comp_word_first, 5'd0} : {comp_word_first, 6'd0};
    wire [`BW_FLEN_W:0]   comp_col_span   = comp_bf16 ? {2'b0, comp_words, 5'd0} : {1'b0, comp_words, 6'd0};
    wire [`BW_FLEN_W-1:0] comp_col_left   = comp_flen_out - comp_col_first;
    wire [`BW_FLEN_W:0]   comp_cols       = ({1'b0, comp_col_left} < comp_col_span) ? {1'b0, comp_col_left} : comp_col_span;
    // Only the tile number of the last column is used
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_FLEN_W:0]   comp_cols_less  = comp_cols - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [TILE_W-1:0]     comp_tile_abs   = comp_tile_first_reg + comp_tile_reg[TILE_W-1:0];
    wire                  comp_k_last     = ({1'b0, comp_k_reg} == comp_flen_in - 1'b1);
    wire                  comp_tile_last  = (comp_tile_reg == comp_tiles_reg - 1'b1);

    // A split tile runs the upper half of the group's rows, then the lower half, each on the side's own pair
    wire                  comp_at_start   = (comp_k_reg == 10'd0) && !comp_sub_reg;
    wire                  comp_split      = comp_at_start ? grant_split : comp_split_reg;
    wire                  comp_two_subs   = (comp_rows_reg > HALF_ROWS[ROW_W:0]);
    wire                  comp_sub_last   = !comp_split || comp_sub_reg || !comp_two_subs;
    wire [ROW_W:0]        comp_tile_rows  = !comp_split ? comp_rows_reg :
                                            comp_sub_reg ? (comp_rows_reg - HALF_ROWS[ROW_W:0]) :
                                            comp_two_subs ? HALF_ROWS[ROW_W:0] : comp_rows_reg;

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

    // BF16 operands enter every fourth cycle, and the second weight word is read in the cycle after the issue
    wire comp_room  = gap_ok && out_tile_room;
    wire comp_go    = !comp_at_start || grant_joined || grant_split;
    wire comp_issue = (comp_state_reg == COMP_RUN) && !comp_killed && (comp_phase_reg == 2'd0) && comp_go &&
                      (!comp_k_last || comp_room);
    wire comp_end_tile  = comp_issue && comp_k_last;
    wire comp_end_whole = comp_end_tile && comp_sub_last;
    wire comp_high_read = (comp_phase_reg == 2'd1);

    // Go on to the next group of the job in the cycle after the last k when its slot is ready
    wire comp_group_end   = comp_end_whole && comp_tile_last;
    wire comp_group_final = (comp_group_reg == comp_group_last);
    wire comp_next_ready  = slot_ready[slot_use_ptr_reg[0] ^ comp_last_pass];
    wire comp_go_on       = comp_group_end && !comp_group_final && comp_next_ready;
    wire comp_slot_step   = comp_last_pass && (comp_group_end || (comp_state_reg == COMP_NEXT));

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
                    if (comp_killed) begin
                        comp_state_reg <= COMP_NEXT;
                    end else if (comp_group_end) begin
                        comp_state_reg <= comp_group_final ? COMP_END : (comp_next_ready ? COMP_RUN : COMP_GROUP);
                    end
                end
                COMP_NEXT: begin
                    comp_state_reg <= comp_group_final ? COMP_END : COMP_GROUP;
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
            if (comp_slot_step) begin
                slot_use_ptr_reg <= slot_use_ptr_reg + 1'b1;
            end
        end
    end

    // Count the columns of the slot in use that its last sweep has read, so the input stage can refill them
    reg [`BW_FLEN_W-1:0] drained_reg;
    wire       comp_last_sweep = comp_last_pass && comp_tile_last && comp_sub_last;

    always @(posedge clk) begin
        if (!rst_n) begin
            drained_reg <= {`BW_FLEN_W{1'b0}};
        end else if (comp_slot_step) begin
            drained_reg <= {`BW_FLEN_W{1'b0}};
        end else if (comp_issue && comp_last_sweep) begin
            drained_reg <= {1'b0, comp_k_reg} + 1'b1;
        end
    end

    always @(posedge clk) begin
        if (job_pop) begin
            comp_job_reg   <= job_head;
            comp_group_reg <= job_head[`BW_CJOB_GROUP_FIRST];
        end else if (((comp_state_reg == COMP_NEXT) || comp_group_end) && !comp_group_final) begin
            comp_group_reg <= comp_group_reg + 1'b1;
        end
        if (comp_state_reg == COMP_GROUP) begin
            comp_tile_reg       <= {(TILE_W+1){1'b0}};
            comp_tiles_reg      <= comp_cols_less[`BW_FLEN_W-1:COL_W] + 1'b1;
            comp_tile_first_reg <= comp_col_first[`BW_FLEN_W-2:COL_W];
            comp_k_reg          <= 10'd0;
            comp_sub_reg        <= 1'b0;
            comp_rows_reg       <= (comp_rows_left > ROWS) ? ROWS[ROW_W:0] : comp_rows_left[ROW_W:0];
        end else if (comp_go_on) begin
            // The job's tile count and first tile stay, only the rows follow the group
            comp_tile_reg <= {(TILE_W+1){1'b0}};
            comp_k_reg    <= 10'd0;
            comp_sub_reg  <= 1'b0;
            comp_rows_reg <= (comp_rows_next > ROWS) ? ROWS[ROW_W:0] : comp_rows_next[ROW_W:0];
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

    // Count the streamed groups from the queuing of their pass-0 job to the end of their last pass, killed
    // ones included, so that every group the planner queues is closed by its own last pass
    localparam OPEN_W = 3;

    reg  [OPEN_W-1:0] open_groups_reg;
    wire              group_begin = job_push && job_first;
    wire              group_close = (comp_state_reg == COMP_END) && comp_last_pass && (comp_word_first != 5'd0);

    always @(posedge clk) begin
        if (!rst_n) begin
            open_groups_reg <= {OPEN_W{1'b0}};
        end else begin
            open_groups_reg <= open_groups_reg + {{(OPEN_W-1){1'b0}}, group_begin} - {{(OPEN_W-1){1'b0}}, group_close};
        end
    end

    assign group_open = (open_groups_reg != {OPEN_W{1'b0}});

    // Report the weight half this job held once the job is done
    assign free_valid = (comp_state_reg == COMP_END) && comp_holds;
    assign free_half  = comp_half;

    // Weight reads of the job's half
    reg  [11:0]           comp_word_base_reg;
    reg  [11:0]           comp_high_addr_reg;
    wire [11:0]           comp_waddr = comp_word_base_reg + {2'd0, comp_k_reg};
    wire                  comp_word_end = WIDE || comp_bf16 || comp_tile_abs[0];
    wire [11:0]           comp_word_step = (comp_bf16 && WIDE) ? {comp_flen_in, 1'b0} : {1'b0, comp_flen_in};

    always @(posedge clk) begin
        if ((comp_state_reg == COMP_GROUP) || comp_group_end) begin
            comp_word_base_reg <= 12'd0;
        end else if (comp_end_whole && comp_word_end) begin
            comp_word_base_reg <= comp_word_base_reg + comp_word_step;
        end
        comp_high_addr_reg <= comp_waddr + {1'b0, comp_flen_in};
    end

    // Skip the second BF16 word of a k issued in the cycle of a kill, because the kill also drops the half's tag
    assign wread      = comp_issue || (WIDE && comp_high_read && !comp_killed);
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

    // Take the upper rows into the lower lanes in the second half of a split tile, and INT8 from the low byte
    wire [ROWS*16-1:0] act_float;
    wire [ROWS*8-1:0]  act_int;

    generate
        for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_act_int
            if (lane < HALF_ROWS) begin : g_low
                assign act_float[16*lane +: 16] = feed_sub_reg[1] ? act_data[16*(lane+HALF_ROWS) +: 16] :
                                                                    act_data[16*lane +: 16];
            end else begin : g_high
                assign act_float[16*lane +: 16] = act_data[16*lane +: 16];
            end
            assign act_int[8*lane +: 8] = act_float[16*lane +: 8];
        end
    endgenerate

    // Pick the tile's columns of an INT8 weight word
    wire [TILE_BITS-1:0] weight_int;

    generate
        if (WIDE) begin : g_weight_word
            assign weight_int = feed_weight_reg;
        end else begin : g_weight_part
            reg [1:0] feed_pick_reg;

            always @(posedge clk) begin
                feed_pick_reg <= {feed_pick_reg[0], comp_tile_abs[0]};
            end

            assign weight_int = feed_weight_reg[TILE_BITS*feed_pick_reg[1] +: TILE_BITS];
        end
    endgenerate

    // Hold a BF16 k for its two link cycles: the activations, flags and first weight word from the cycle the
    // k is taken, two cycles after its first word is read, and the second word from the cycle after
    reg                   float_low_reg;
    reg                   float_high_reg;
    reg                   float_first_reg;
    reg                   float_last_reg;
    reg                   float_split_reg;
    reg  [ROWS*16-1:0]    float_act_reg;
    reg  [`BW_DATA_W-1:0] float_word_reg;
    wire                  float_take = feed_valid_reg[1] && feed_bf16_reg[1];

    always @(posedge clk) begin
        if (!rst_n) begin
            float_low_reg  <= 1'b0;
            float_high_reg <= 1'b0;
        end else begin
            float_low_reg  <= float_take;
            float_high_reg <= float_low_reg;
        end
        if (float_take) begin
            float_first_reg <= feed_first_reg[1];
            float_last_reg  <= feed_last_reg[1];
            float_split_reg <= feed_split_reg[1];
            float_act_reg   <= act_float;
            float_word_reg  <= feed_weight_reg;
        end
    end

    // Pick the low or high byte of every BF16 operand
    wire [ROWS*8-1:0]    act_byte;
    wire [TILE_BITS-1:0] weight_byte;
    wire [`BW_TILE_OUT*16-1:0] float_weight;

    generate
        if (WIDE) begin : g_fweight_two
            reg [`BW_DATA_W-1:0] float_word_high_reg;

            always @(posedge clk) begin
                if (float_low_reg) begin
                    float_word_high_reg <= feed_weight_reg;
                end
            end

            assign float_weight = {float_low_reg ? feed_weight_reg : float_word_high_reg, float_word_reg};
        end else begin : g_fweight_one
            assign float_weight = float_word_reg;
        end

        for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_act_byte
            assign act_byte[8*lane +: 8] = float_high_reg ? float_act_reg[16*lane+8 +: 8] : float_act_reg[16*lane +: 8];
        end

        for (lane = 0; lane < `BW_TILE_OUT; lane = lane + 1) begin : g_weight_byte
            assign weight_byte[8*lane +: 8] = float_high_reg ? float_weight[16*lane+8 +: 8] : float_weight[16*lane +: 8];
        end
    endgenerate

    wire float_on = float_low_reg || float_high_reg;

    assign feed_valid  = (feed_valid_reg[1] && !feed_bf16_reg[1]) || float_low_reg;
    assign feed_active = (feed_valid_reg[1] && !feed_bf16_reg[1]) || float_on;
    // Keep the mode of the k, because the next tile start shows its own mode from the cycle after the last k
    assign feed_split  = float_on ? float_split_reg : feed_split_reg[1];
    assign feed_act    = float_on ? act_byte : act_int;
    assign feed_first  = float_low_reg ? float_first_reg : feed_first_reg[1];
    assign feed_last   = float_low_reg ? float_last_reg : feed_last_reg[1];
    assign feed_weight = float_on ? weight_byte : weight_int;

    // Tile output
    wire                 retire_valid;
    wire [`BW_CTX_W-1:0] retire_ctx;
    reg  [`BW_NCTX-1:0]  doomed_now;

    bw_comb_out u_out (
        .clk              (clk),
        .rst_n            (rst_n),
        .ctx_kill         (ctx_kill | doomed_now),
        .tile_end         (comp_end_tile),
        .tile_bf16        (comp_bf16),
        .tile_split       (comp_split),
        .tile_second      (comp_pass2),
        .tile_flen_out    (comp_flen_out),
        .tile_info        (comp_info),
        .tile_vertex      (comp_info[`BW_WUI_IV_BASE] +
                           {14'd0, comp_group_reg, comp_split && comp_sub_reg, {(ROW_W-1){1'b0}}}),
        .tile_rows        (comp_tile_rows),
        .tile_col         ({1'b0, comp_tile_abs, {COL_W{1'b0}}}),
        .tile_iv_last     (comp_last_job && (comp_group_reg == comp_group_last) && comp_last_pass && comp_tile_last &&
                           comp_sub_last),
        .tile_bias        (bias_rdata),
        .tile_order       (order_target),
        .other_retired    (other_retired),
        .tile_room        (out_tile_room),
        .start_room       (out_start_room),
        .start_room_split (out_start_room_split),
        .drain_valid      (drain_valid),
        .drain_row        (drain_row),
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
    reg [QUEUED_W-1:0]   tiles_reg [0:`BW_NCTX-1];
    reg [QUEUED_W-1:0]   tiles_next [0:`BW_NCTX-1];
    reg [`BW_NCTX-1:0]   ends_now;
    reg [`BW_NCTX-1:0]   leaves_now;
    reg [`BW_NCTX-1:0]   held_now;
    wire [`BW_CTX_W-1:0] comp_ctx = comp_info[`BW_WUI_CTX];

    always @* begin
        for (index = 0; index < `BW_NCTX; index = index + 1) begin
            ends_now[index]   = comp_end_tile && (comp_ctx == index[`BW_CTX_W-1:0]);
            leaves_now[index] = retire_valid && (retire_ctx == index[`BW_CTX_W-1:0]);
            tiles_next[index] = tiles_reg[index];
            if (ends_now[index] && !leaves_now[index]) begin
                tiles_next[index] = tiles_reg[index] + 1'b1;
            end else if (!ends_now[index] && leaves_now[index]) begin
                tiles_next[index] = tiles_reg[index] - 1'b1;
            end
        end
    end

    // Count the tiles a kill left queued. They may wait behind another context's tiles that bw_post does
    // not take, so they stop counting as held at once and leave without a beat when they reach the head,
    // also after a reopen, because they are older than any tile of the new work.
    // Those that can no longer offer a beat are also counted as retired at the kill and not again
    // when they leave, so the younger tiles of a reopened context on the other side do not wait for
    // them. A tile whose beat stays offered over the kill keeps counting until it leaves, because
    // the other stream must not offer the context beside it.
    reg  [QUEUED_W-1:0] doomed_reg [0:`BW_NCTX-1];
    reg  [QUEUED_W-1:0] doomed_next [0:`BW_NCTX-1];
    reg  [QUEUED_W-1:0] silent_reg [0:`BW_NCTX-1];
    reg  [QUEUED_W-1:0] silent_kept [0:`BW_NCTX-1];
    reg  [QUEUED_W-1:0] silent_next [0:`BW_NCTX-1];
    reg  [ORDER_W-1:0]  retired_reg [0:`BW_NCTX-1];
    reg  [ORDER_W-1:0]  retired_next [0:`BW_NCTX-1];
    reg  [QUEUED_W-1:0] silent_added;
    reg                 silent_leaves;
    reg                 offer_stays;
    wire [`BW_CTX_W-1:0] offer_ctx = m_tile_info[`BW_WUI_CTX];

    always @* begin
        for (index = 0; index < `BW_NCTX; index = index + 1) begin
            // Doomed tiles are the oldest of the context, and a counted one among them the first
            silent_leaves = leaves_now[index] && (silent_reg[index] != {QUEUED_W{1'b0}}) &&
                            (silent_reg[index] == doomed_reg[index]);
            offer_stays   = m_tile_valid && !m_tile_ready && (offer_ctx == index[`BW_CTX_W-1:0]);

            doomed_next[index] = doomed_reg[index];
            silent_kept[index] = silent_reg[index] - {{(QUEUED_W-1){1'b0}}, silent_leaves};
            silent_next[index] = silent_kept[index];
            if (leaves_now[index] && (doomed_reg[index] != {QUEUED_W{1'b0}})) begin
                doomed_next[index] = doomed_reg[index] - 1'b1;
            end

            // Doom every queued tile at the kill, and silence those that will offer no beat again
            if (ctx_kill[index]) begin
                doomed_next[index] = tiles_next[index];
                silent_next[index] = tiles_next[index] - {{(QUEUED_W-1){1'b0}}, offer_stays};
            end

            // Retire the tiles silenced now, and a counted tile that leaves
            silent_added        = silent_next[index] - silent_kept[index];
            retired_next[index] = retired_reg[index] + {{(ORDER_W-QUEUED_W){1'b0}}, silent_added} +
                                  {{(ORDER_W-1){1'b0}}, leaves_now[index] && !silent_leaves};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                tiles_reg[index]   <= {QUEUED_W{1'b0}};
                doomed_reg[index]  <= {QUEUED_W{1'b0}};
                silent_reg[index]  <= {QUEUED_W{1'b0}};
                retired_reg[index] <= {ORDER_W{1'b0}};
            end
        end else begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                tiles_reg[index]   <= tiles_next[index];
                doomed_reg[index]  <= doomed_next[index];
                silent_reg[index]  <= silent_next[index];
                retired_reg[index] <= retired_next[index];
            end
        end
    end

    // Report a context while it has tiles of live work, or a beat on offer
    always @* begin
        for (index = 0; index < `BW_NCTX; index = index + 1) begin
            doomed_now[index] = (doomed_reg[index] != {QUEUED_W{1'b0}});
            held_now[index]   = (tiles_reg[index] != doomed_reg[index]) ||
                                (m_tile_valid && (offer_ctx == index[`BW_CTX_W-1:0]));
        end
    end

    assign tiles_held = held_now;

    // Give the other side the retired count and the mark its younger tiles of a context wait for
    generate
        for (lane = 0; lane < `BW_NCTX; lane = lane + 1) begin : g_order
            wire [QUEUED_W-1:0] counted = tiles_reg[lane] - silent_reg[lane];

            assign retired[ORDER_W*lane +: ORDER_W]    = retired_reg[lane];
            assign order_mark[ORDER_W*lane +: ORDER_W] = retired_reg[lane] +
                                                         {{(ORDER_W-QUEUED_W){1'b0}}, counted};
        end
    endgenerate

    assign comp_entry_out = comp_entry;
    assign comp_ptr       = comp_ptr_reg;
    assign slot_use_ptr   = slot_use_ptr_reg;
    assign slot_drained   = drained_reg;

endmodule
