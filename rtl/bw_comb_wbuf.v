// Combination weight buffer, tags and loaders
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_wbuf (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Planners of both sides, side 1 in the upper bits
    input  wire [2*3-1:0]                         plan_state_pair,
    input  wire [2*`BW_CTX_W-1:0]                 plan_ctx_pair,
    input  wire [2*8-1:0]                         plan_seq_pair,
    input  wire [2*4-1:0]                         plan_pass_pair,
    input  wire [1:0]                             plan_pass2,
    input  wire [1:0]                             plan_half,
    input  wire [1:0]                             plan_holds,
    input  wire [1:0]                             plan_killed,
    input  wire [2*`BW_OFF_W-1:0]                 plan_w_pair,
    input  wire [2*`BW_OFF_W-1:0]                 plan_bias_pair,
    input  wire [2*`BW_FLEN_W-1:0]                plan_flen_in_pair,
    input  wire [2*`BW_FLEN_W-1:0]                plan_flen_out_pair,
    input  wire [2*12-1:0]                        plan_row_bytes_pair,
    input  wire [2*5-1:0]                         plan_tile_first_pair,
    input  wire [2*5-1:0]                         plan_tiles_pair,
    input  wire [1:0]                             plan_first,
    output wire [1:0]                             plan_go,
    output wire [2*2-1:0]                         tag_hit_pair,
    output wire [1:0]                             miss_half,
    output wire [1:0]                             rechoose,
    output wire [1:0]                             tag_follow,
    output wire [1:0]                             side_fetch_start,
    output wire [1:0]                             side_fetch_done,
    output wire [1:0]                             side_fetch_cancel,
    input  wire [1:0]                             claim_valid,
    input  wire [1:0]                             claim_half,
    input  wire [1:0]                             free_valid,
    input  wire [1:0]                             free_half,
    input  wire [1:0]                             group_open,

    // Intervals opened in a bw_pipe half, whose weights may load before they arrive
    input  wire                                   open_valid,
    input  wire                                   open_side,
    input  wire [`BW_CTX_W-1:0]                   open_ctx,
    input  wire [7:0]                             open_seq,
    input  wire [`BW_OFF_W-1:0]                   open_w,
    input  wire [`BW_OFF_W-1:0]                   open_bias,
    input  wire [`BW_FLEN_W-1:0]                  open_flen_in,
    input  wire [`BW_FLEN_W-1:0]                  open_flen_out,
    input  wire                                   open_bf16,
    input  wire                                   open_beside,

    // Weight and bias reads of the sequencers
    input  wire [1:0]                             wread,
    input  wire [1:0]                             wread_half,
    input  wire [2*12-1:0]                        wread_addr_pair,
    output wire [2*`BW_DATA_W-1:0]                wbuf_rdata,
    input  wire [1:0]                             bias_re,
    input  wire [1:0]                             bias_half,
    input  wire [2*`BW_COMB_TILE_W-1:0]           bias_tile_pair,
    output wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    bias_rdata_pair,

    // Weight and bias reads, and the free read beats of each context from bw_marb
    input  wire [`BW_NCTX*`BW_CHARGE_W-1:0]       rd_avail,
    output wire                                   m_rd_valid,
    input  wire                                   m_rd_ready,
    output wire [`BW_CTX_W-1:0]                   m_rd_ctx,
    output wire [1:0]                             m_rd_win,
    output wire [`BW_OFF_W-1:0]                   m_rd_offset,
    output wire                                   m_rd_two,
    output wire [`BW_TAG_W-1:0]                   m_rd_tag,
    input  wire                                   s_rsp0_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp0_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp0_tag,
    input  wire                                   s_rsp0_beat,
    input  wire [`BW_DATA_W-1:0]                  s_rsp0_data,
    input  wire                                   s_rsp1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp1_tag,
    input  wire                                   s_rsp1_beat,
    input  wire [`BW_DATA_W-1:0]                  s_rsp1_data,

    // Owners of the halves and the loads, for the idle report
    output wire [1:0]                             tag_valid,
    output wire [2*`BW_CTX_W-1:0]                 tag_ctx_pair,
    output wire [1:0]                             fetch_busy,
    output wire [2*`BW_CTX_W-1:0]                 fetch_ctx_pair
);

    localparam TILE_BITS  = `BW_TILE_OUT * `BW_ACC_W;
    localparam TILE_W     = `BW_COMB_TILE_W;
    localparam BIAS_PARTS = `BW_TILE_OUT / 16;
    localparam PART_W     = $clog2(BIAS_PARTS);
    localparam BIAS_DEPTH = 64 / BIAS_PARTS;
    // Offer weight reads from these free beats up. bw_marb reports eight below its own count, so
    // its hold at twelve shows here at four. Below RD_PLENTY a loader waits RD_GAP cycles after
    // each read, about the lag from an offer to the free beats that count it.
    localparam [`BW_CHARGE_W-1:0] RD_OPEN   = 6;
    localparam [`BW_CHARGE_W-1:0] RD_PLENTY = 64;
    localparam [2:0]              RD_GAP    = 3'd7;

    integer index;
    genvar  side;

    // Size an opened matrix as the planner does, in 64-byte words per k
    wire [11:0] open_row_bytes  = open_bf16 ? {open_flen_out, 1'b0} : {1'b0, open_flen_out};
    /* verilator lint_off UNUSEDSIGNAL */
    wire [11:0] open_bytes_less = open_row_bytes - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [5:0]  open_tiles_all  = open_bytes_less[11:6] + 6'd1;
    wire [5:0]  open_per_pass   = (open_flen_in <= 11'd256) ? 6'd16 :
                                  (open_flen_in <= 11'd512) ? 6'd8 : 6'd4;
    wire        open_fits       = (open_tiles_all <= open_per_pass);

    // Unpack the fields of both sides
    wire [2:0]           plan_state [0:1];
    wire [`BW_CTX_W-1:0] plan_ctx [0:1];
    wire [7:0]           plan_seq [0:1];
    wire [3:0]           plan_pass [0:1];
    wire [`BW_OFF_W-1:0] plan_w [0:1];
    wire [`BW_OFF_W-1:0] plan_bias [0:1];
    wire [`BW_FLEN_W-1:0] plan_flen_in [0:1];
    wire [`BW_FLEN_W-1:0] plan_flen_out [0:1];
    wire [11:0]          plan_row_bytes [0:1];
    wire [4:0]           plan_tile_first [0:1];
    wire [4:0]           plan_tiles [0:1];
    wire [1:0]           tag_hit [0:1];
    wire [11:0]          wread_addr [0:1];

    // Loader outputs, one loader per side
    wire [1:0]              wbuf_we;
    wire [1:0]              wbuf_half;
    wire [11:0]             wbuf_addr [0:1];
    wire [`BW_DATA_W-1:0]   wbuf_data [0:1];
    wire [1:0]              bias_we;
    wire [6:0]              bias_addr [0:1];
    wire [`BW_DATA_W-1:0]   bias_data [0:1];
    wire [TILE_W-1:0]       bias_tile [0:1];
    wire [TILE_BITS-1:0]    bias_rdata [0:1];
    wire [TILE_BITS-1:0]    bias_rdata_half [0:1];

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_unpack
            assign plan_state[side]      = plan_state_pair[3*side +: 3];
            assign plan_ctx[side]        = plan_ctx_pair[`BW_CTX_W*side +: `BW_CTX_W];
            assign plan_seq[side]        = plan_seq_pair[8*side +: 8];
            assign plan_pass[side]       = plan_pass_pair[4*side +: 4];
            assign plan_w[side]          = plan_w_pair[`BW_OFF_W*side +: `BW_OFF_W];
            assign plan_bias[side]       = plan_bias_pair[`BW_OFF_W*side +: `BW_OFF_W];
            assign plan_flen_in[side]    = plan_flen_in_pair[`BW_FLEN_W*side +: `BW_FLEN_W];
            assign plan_flen_out[side]   = plan_flen_out_pair[`BW_FLEN_W*side +: `BW_FLEN_W];
            assign plan_row_bytes[side]  = plan_row_bytes_pair[12*side +: 12];
            assign plan_tile_first[side] = plan_tile_first_pair[5*side +: 5];
            assign plan_tiles[side]      = plan_tiles_pair[5*side +: 5];
            assign wread_addr[side]      = wread_addr_pair[12*side +: 12];
            assign bias_tile[side]       = bias_tile_pair[TILE_W*side +: TILE_W];
            assign tag_hit_pair[2*side +: 2]                    = tag_hit[side];
            assign bias_rdata_pair[TILE_BITS*side +: TILE_BITS] = bias_rdata[side];
        end
    endgenerate

    // Early loads: one pending open per side, the loader running one, and the half it filled
    reg  [1:0]            early_pend_reg;
    reg  [`BW_CTX_W-1:0]  early_ctx_reg [0:1];
    reg  [7:0]            early_seq_reg [0:1];
    reg  [`BW_OFF_W-1:0]  early_w_reg [0:1];
    reg  [`BW_OFF_W-1:0]  early_bias_reg [0:1];
    reg  [`BW_FLEN_W-1:0] early_flen_in_reg [0:1];
    reg  [`BW_FLEN_W-1:0] early_flen_out_reg [0:1];
    reg  [11:0]           early_row_bytes_reg [0:1];
    reg  [4:0]            early_tiles_reg [0:1];
    reg  [1:0]            early_load_reg;
    reg  [1:0]            pinned_reg;
    reg  [`BW_CTX_W-1:0]  pinned_ctx_reg [0:1];
    reg  [1:0]            pinned_side_reg;
    wire [1:0]            early_busy;
    wire [1:0]            early_go;
    wire [1:0]            early_half;
    wire [1:0]            early_cancel;

    // Weight halves with owner tags
    reg  [1:0]           tag_valid_reg;
    reg  [`BW_CTX_W-1:0] tag_ctx_reg [0:1];
    reg  [7:0]           tag_seq_reg [0:1];
    reg  [3:0]           tag_pass_reg [0:1];
    reg  [1:0]           tag_second_reg;
    reg  [3:0]           half_users_reg [0:1];
    reg                  last_half_reg;
    reg  [1:0]           fetch_half_reg;
    wire [1:0]           fetch_done;

    genvar half;

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_tag
            for (half = 0; half < 2; half = half + 1) begin : g_half
                assign tag_hit[side][half] = tag_valid_reg[half] && (tag_ctx_reg[half] == plan_ctx[side]) &&
                                             (tag_seq_reg[half] == plan_seq[side]) &&
                                             (tag_pass_reg[half] == plan_pass[side]) &&
                                             (tag_second_reg[half] == plan_pass2[side]);
            end
        end
    endgenerate

    // Count the jobs of each side that use each half
    reg  [2:0] side_users_reg [0:3];
    wire [1:0] side_uses [0:1];

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_side_users
            for (half = 0; half < 2; half = half + 1) begin : g_half
                always @(posedge clk) begin
                    if (!rst_n) begin
                        side_users_reg[2*side+half] <= 3'd0;
                    end else begin
                        side_users_reg[2*side+half] <= side_users_reg[2*side+half] +
                                                       {2'd0, claim_valid[side] && (claim_half[side] == half)} -
                                                       {2'd0, free_valid[side] && (free_half[side] == half)};
                    end
                end

                assign side_uses[side][half] = (side_users_reg[2*side+half] != 3'd0);
            end
        end
    endgenerate

    // Hold back a planner that would take a second half while the other side has a streamed group under way
    // or about to start. That group's beats may hold the whole output buffer of bw_post, and its next pass
    // needs a half, so a preload beside a stalled job would keep it from both. The group counts from the
    // cycle its planner takes up pass 0, because a follower that hits on the loaded half would otherwise
    // claim it before the group's first issue.
    wire [1:0] group_near;
    wire [1:0] hold_job;
    wire [1:0] hold_wait;

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_hold
            assign group_near[side] = group_open[side] ||
                                      (plan_first[side] && !plan_killed[side] && (plan_state[side] != `BW_CPLAN_IDLE));
            assign hold_job[side]   = group_near[1-side] &&
                                      ((|tag_hit[side]) ? side_uses[side][!tag_hit[side][1]] : (|side_uses[side]));
            assign hold_wait[side]  = group_near[1-side] && side_uses[side][!plan_half[side]];
        end
    endgenerate

    // Wait also for an early load of the same matrix by either loader
    wire [1:0] early_follow;

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_early_follow
            wire [1:0] match;

            for (half = 0; half < 2; half = half + 1) begin : g_loader
                assign match[half] = early_load_reg[half] && fetch_busy[half] &&
                                     (tag_ctx_reg[fetch_half_reg[half]] == plan_ctx[side]) &&
                                     (tag_seq_reg[fetch_half_reg[half]] == plan_seq[side]) &&
                                     (tag_pass_reg[fetch_half_reg[half]] == plan_pass[side]) &&
                                     (tag_second_reg[fetch_half_reg[half]] == plan_pass2[side]);
            end

            assign early_follow[side] = |match;
        end
    endgenerate

    // Wait for the other side's load of the same matrix instead of loading a second copy
    generate
        for (side = 0; side < 2; side = side + 1) begin : g_follow
            assign tag_follow[side] = plan_holds[1-side] && !plan_killed[1-side] &&
                                      (((plan_state[1-side] == `BW_CPLAN_WAIT) && !hold_wait[1-side]) ||
                                       (plan_state[1-side] == `BW_CPLAN_LOAD)) &&
                                      (plan_ctx[1-side] == plan_ctx[side]) && (plan_seq[1-side] == plan_seq[side]) &&
                                      (plan_pass[1-side] == plan_pass[side]) && (plan_pass2[1-side] == plan_pass2[side]) ||
                                      early_follow[side];
        end
    endgenerate

    // A half is reserved while a job uses it or a planner holds it for a job or a load
    wire [1:0] reserved;
    wire [1:0] side_holds_half [0:1];

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_reserve
            for (half = 0; half < 2; half = half + 1) begin : g_half
                assign side_holds_half[side][half] = plan_holds[side] && (plan_half[side] == half) &&
                                                     (((plan_state[side] == `BW_CPLAN_WAIT) && !hold_wait[side]) ||
                                                      (plan_state[side] == `BW_CPLAN_LOAD) ||
                                                      (plan_state[side] == `BW_CPLAN_PUSH));
            end
        end
        for (half = 0; half < 2; half = half + 1) begin : g_reserved
            assign reserved[half] = (half_users_reg[half] != 4'd0) || side_holds_half[0][half] || side_holds_half[1][half] ||
                                    early_busy[half];
        end
    endgenerate

    // Decide one planner at a time, side 0 first, and load into a half no one else holds
    wire [1:0] deciding;

    assign deciding[0] = (plan_state[0] == `BW_CPLAN_JOB) && !tag_follow[0] && !hold_job[0];
    assign deciding[1] = (plan_state[1] == `BW_CPLAN_JOB) && !tag_follow[1] && !hold_job[1];
    assign plan_go[0]  = !hold_job[0];
    assign plan_go[1]  = !hold_job[1] && !deciding[0];

    wire [1:0] fetch_cancel;
    wire [1:0] turn_want;
    wire [1:0] avoid = reserved | pinned_reg;

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_miss
            // Prefer a half that holds no early load still waiting for its interval
            assign miss_half[side] = (!avoid[0] && avoid[1]) ? 1'b0 :
                                     (!avoid[1] && avoid[0]) ? 1'b1 :
                                     (!reserved[0] && reserved[1]) ? 1'b0 :
                                     (!reserved[1] && reserved[0]) ? 1'b1 : !last_half_reg;

            wire other_holds = side_holds_half[1-side][plan_half[side]] || (half_users_reg[plan_half[side]] != 4'd0);
            wire other_free  = !reserved[!plan_half[side]];

            assign turn_want[side] = (plan_state[side] == `BW_CPLAN_WAIT) && other_holds && other_free && !plan_killed[side] &&
                                     !hold_wait[side];
        end
    endgenerate

    // Let side 0 turn first. Two planners that wait on one half would otherwise both turn to the
    // free half in the same cycle, and back again in the next, without end.
    assign rechoose[0] = turn_want[0];
    assign rechoose[1] = turn_want[1] && !turn_want[0];

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_start

            // Each side loads through its own loader into a half that no job uses and the other side does not hold
            assign side_fetch_start[side] = (plan_state[side] == `BW_CPLAN_WAIT) && !plan_killed[side] && !rechoose[side] &&
                                            !hold_wait[side] && (half_users_reg[plan_half[side]] == 4'd0) &&
                                            !side_holds_half[1-side][plan_half[side]] && !early_busy[plan_half[side]] &&
                                            !deciding[1-side] && !fetch_busy[side];
            assign side_fetch_done[side]   = fetch_done[side] && !early_load_reg[side];
            assign fetch_cancel[side]      = fetch_busy[side] && (ctx_kill[tag_ctx_reg[fetch_half_reg[side]]] || early_cancel[side]);
            assign side_fetch_cancel[side] = fetch_cancel[side] && !early_load_reg[side];
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            last_half_reg  <= 1'b1;
            fetch_half_reg <= 2'b00;
        end else begin
            for (index = 0; index < 2; index = index + 1) begin
                if (side_fetch_start[index]) begin
                    fetch_half_reg[index] <= plan_half[index];
                end else if (early_go[index]) begin
                    fetch_half_reg[index] <= early_half[index];
                end
            end
            if (deciding[0] && !plan_killed[0]) begin
                last_half_reg <= (|tag_hit[0]) ? tag_hit[0][1] : miss_half[0];
            end else if (deciding[1] && plan_go[1] && !plan_killed[1]) begin
                last_half_reg <= (|tag_hit[1]) ? tag_hit[1][1] : miss_half[1];
            end
        end
    end

    // Track users of each weight half and invalidate the tags of killed contexts
    wire [1:0] start_half;
    wire [1:0] done_half;
    wire [1:0] busy_half;

    generate
        for (half = 0; half < 2; half = half + 1) begin : g_load_half
            assign start_half[half] = (side_fetch_start[0] && (plan_half[0] == half)) ||
                                      (side_fetch_start[1] && (plan_half[1] == half)) ||
                                      (early_go[0] && (early_half[0] == half)) ||
                                      (early_go[1] && (early_half[1] == half));
            assign early_busy[half] = (fetch_busy[0] && early_load_reg[0] && (fetch_half_reg[0] == half)) ||
                                      (fetch_busy[1] && early_load_reg[1] && (fetch_half_reg[1] == half));
            assign done_half[half]  = (fetch_done[0] && (fetch_half_reg[0] == half)) ||
                                      (fetch_done[1] && (fetch_half_reg[1] == half));
            assign busy_half[half]  = (fetch_busy[0] && (fetch_half_reg[0] == half)) ||
                                      (fetch_busy[1] && (fetch_half_reg[1] == half));
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            tag_valid_reg     <= 2'b00;
            half_users_reg[0] <= 4'd0;
            half_users_reg[1] <= 4'd0;
        end else begin
            for (index = 0; index < 2; index = index + 1) begin
                half_users_reg[index] <= half_users_reg[index] +
                                         {3'd0, claim_valid[0] && (claim_half[0] == index[0])} +
                                         {3'd0, claim_valid[1] && (claim_half[1] == index[0])} -
                                         {3'd0, free_valid[0] && (free_half[0] == index[0])} -
                                         {3'd0, free_valid[1] && (free_half[1] == index[0])};
                if (start_half[index]) begin
                    tag_valid_reg[index] <= 1'b0;
                end else if (done_half[index]) begin
                    tag_valid_reg[index] <= 1'b1;
                end else if (ctx_kill[tag_ctx_reg[index]] && !busy_half[index]) begin
                    tag_valid_reg[index] <= 1'b0;
                end
            end
        end
        for (index = 0; index < 2; index = index + 1) begin
            if (side_fetch_start[index]) begin
                tag_ctx_reg[plan_half[index]]    <= plan_ctx[index];
                tag_seq_reg[plan_half[index]]    <= plan_seq[index];
                tag_pass_reg[plan_half[index]]   <= plan_pass[index];
                tag_second_reg[plan_half[index]] <= plan_pass2[index];
            end else if (early_go[index]) begin
                tag_ctx_reg[early_half[index]]    <= early_ctx_reg[index];
                tag_seq_reg[early_half[index]]    <= early_seq_reg[index];
                tag_pass_reg[early_half[index]]   <= 4'd0;
                tag_second_reg[early_half[index]] <= 1'b0;
            end
        end
    end

    // Load the weights of an opened interval into a free half before the interval arrives. The side of the
    // pipe half runs the load on its own loader, and only for a matrix that fits one pass. Its planner takes
    // the loader back by cancelling the load, so that a read-limited context never holds up an older job.
    wire [1:0] early_known;
    wire [1:0] early_open;
    wire [1:0] early_room = ~avoid & ~early_busy;

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_early
            wire [1:0] tag_same;
            wire [1:0] plan_same;

            for (half = 0; half < 2; half = half + 1) begin : g_half
                assign tag_same[half]  = (tag_valid_reg[half] || busy_half[half]) &&
                                         (tag_ctx_reg[half] == early_ctx_reg[side]) &&
                                         (tag_seq_reg[half] == early_seq_reg[side]) &&
                                         (tag_pass_reg[half] == 4'd0) && !tag_second_reg[half];
                assign plan_same[half] = plan_holds[half] && !plan_killed[half] &&
                                         ((plan_state[half] == `BW_CPLAN_WAIT) || (plan_state[half] == `BW_CPLAN_LOAD)) &&
                                         (plan_ctx[half] == early_ctx_reg[side]) && (plan_seq[half] == early_seq_reg[side]) &&
                                         (plan_pass[half] == 4'd0) && !plan_pass2[half];
            end

            assign early_known[side] = (|tag_same) || (|plan_same);
            assign early_open[side]  = early_pend_reg[side] && !early_known[side] && !fetch_busy[side] &&
                                       (plan_state[side] != `BW_CPLAN_WAIT) && !deciding[0] && !deciding[1] &&
                                       !group_near[0] && !group_near[1] && (early_room != 2'b00);
            assign early_half[side]  = (early_room == 2'b11) ? !last_half_reg : early_room[1];
            assign early_cancel[side] = early_load_reg[side] &&
                                        ((plan_state[side] == `BW_CPLAN_WAIT) ||
                                         ((plan_state[1-side] == `BW_CPLAN_WAIT) && (plan_half[1-side] == fetch_half_reg[side])));
        end
    endgenerate

    // Side 0 starts first when both could take the same half
    assign early_go[0] = early_open[0];
    assign early_go[1] = early_open[1] && !early_go[0];

    always @(posedge clk) begin
        if (!rst_n) begin
            early_pend_reg  <= 2'b00;
            early_load_reg  <= 2'b00;
            pinned_reg      <= 2'b00;
        end else begin
            for (index = 0; index < 2; index = index + 1) begin
                if (open_valid && (open_side == index[0]) && !ctx_kill[open_ctx]) begin
                    early_pend_reg[index] <= open_fits && open_beside;
                end else if (early_go[index] || early_known[index] || ctx_kill[early_ctx_reg[index]]) begin
                    early_pend_reg[index] <= 1'b0;
                end

                if (early_go[index]) begin
                    early_load_reg[index] <= 1'b1;
                end else if (fetch_done[index] || fetch_cancel[index]) begin
                    early_load_reg[index] <= 1'b0;
                end

                // Keep the half for its interval until a planner of that side decides on that context
                if (early_go[0] && (early_half[0] == index[0])) begin
                    pinned_reg[index] <= 1'b1;
                end else if (early_go[1] && (early_half[1] == index[0])) begin
                    pinned_reg[index] <= 1'b1;
                end else if (start_half[index] || ctx_kill[pinned_ctx_reg[index]] ||
                             (early_busy[index] && fetch_cancel[pinned_side_reg[index]]) ||
                             ((plan_state[pinned_side_reg[index]] == `BW_CPLAN_JOB) &&
                              (plan_ctx[pinned_side_reg[index]] == pinned_ctx_reg[index]) &&
                              (plan_killed[pinned_side_reg[index]] || deciding[pinned_side_reg[index]]))) begin
                    pinned_reg[index] <= 1'b0;
                end
            end
        end
        for (index = 0; index < 2; index = index + 1) begin
            if (open_valid && (open_side == index[0])) begin
                early_ctx_reg[index]       <= open_ctx;
                early_seq_reg[index]       <= open_seq;
                early_w_reg[index]         <= open_w;
                early_bias_reg[index]      <= open_bias;
                early_flen_in_reg[index]   <= open_flen_in;
                early_flen_out_reg[index]  <= open_flen_out;
                early_row_bytes_reg[index] <= open_row_bytes;
                early_tiles_reg[index]     <= open_tiles_all[4:0];
            end
            if (early_go[index]) begin
                pinned_ctx_reg[early_half[index]]  <= early_ctx_reg[index];
                pinned_side_reg[early_half[index]] <= index[0];
            end
        end
    end

    // Loaders, sharing the read port in turn and holding a request until it is taken
    wire [1:0]           rd_valid;
    wire [`BW_CTX_W-1:0] rd_ctx [0:1];
    wire [1:0]           rd_win [0:1];
    wire [`BW_OFF_W-1:0] rd_offset [0:1];
    wire [1:0]           rd_two;
    wire [`BW_TAG_W-1:0] rd_tag [0:1];
    reg                  rd_pick_reg;
    reg                  rd_hold_reg;

    // Flag contexts with free read beats, and those with many
    reg [`BW_NCTX-1:0] rd_open_reg;
    reg [`BW_NCTX-1:0] rd_plenty_reg;

    always @(posedge clk) begin
        for (index = 0; index < `BW_NCTX; index = index + 1) begin
            rd_open_reg[index]   <= !rd_avail[`BW_CHARGE_W*index+`BW_CHARGE_W-1] &&
                                    (rd_avail[`BW_CHARGE_W*index +: `BW_CHARGE_W] >= RD_OPEN);
            rd_plenty_reg[index] <= !rd_avail[`BW_CHARGE_W*index+`BW_CHARGE_W-1] &&
                                    (rd_avail[`BW_CHARGE_W*index +: `BW_CHARGE_W] >= RD_PLENTY);
        end
    end

    // Offer a loader's read only while its context has free beats, and space the reads of a
    // context that has few, so a read-limited load never waits inside bw_mpu or bw_marb where
    // it would block the other loader's reads behind it
    reg  [2:0] rd_gap_reg [0:1];
    wire [1:0] rd_want;

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_rd_want
            assign rd_want[side] = rd_valid[side] && rd_open_reg[rd_ctx[side]] && (rd_gap_reg[side] == 3'd0);
        end
    endgenerate

    wire rd_pick  = rd_hold_reg ? rd_pick_reg :
                    (rd_want == 2'b11) ? !rd_pick_reg : rd_want[1];
    wire rd_offer = rd_hold_reg ? rd_valid[rd_pick] : rd_want[rd_pick];

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_pick_reg   <= 1'b0;
            rd_hold_reg   <= 1'b0;
            rd_gap_reg[0] <= 3'd0;
            rd_gap_reg[1] <= 3'd0;
        end else begin
            rd_pick_reg <= rd_pick;
            rd_hold_reg <= rd_offer && !m_rd_ready && !ctx_kill[rd_ctx[rd_pick]];
            for (index = 0; index < 2; index = index + 1) begin
                if (rd_offer && m_rd_ready && (rd_pick == index[0]) && !rd_plenty_reg[rd_ctx[index]]) begin
                    rd_gap_reg[index] <= RD_GAP;
                end else if (rd_gap_reg[index] != 3'd0) begin
                    rd_gap_reg[index] <= rd_gap_reg[index] - 1'b1;
                end
            end
        end
    end

    assign m_rd_valid  = rst_n && rd_offer;
    assign m_rd_ctx    = rd_ctx[rd_pick];
    assign m_rd_win    = rd_win[rd_pick];
    assign m_rd_offset = rd_offset[rd_pick];
    assign m_rd_two    = rd_two[rd_pick];
    assign m_rd_tag    = rd_tag[rd_pick];

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_fetch
            bw_comb_fetch #(
                .LOADER (side)
            ) u_fetch (
                .clk            (clk),
                .rst_n          (rst_n),
                .start          (side_fetch_start[side] || early_go[side]),
                .cancel         (fetch_cancel[side]),
                .job_ctx        (early_go[side] ? early_ctx_reg[side] : plan_ctx[side]),
                .job_half       (early_go[side] ? early_half[side] : plan_half[side]),
                .job_w          (early_go[side] ? early_w_reg[side] : plan_w[side]),
                .job_bias       (early_go[side] ? early_bias_reg[side] : plan_bias[side]),
                .job_flen_in    (early_go[side] ? early_flen_in_reg[side] : plan_flen_in[side]),
                .job_flen_out   (early_go[side] ? early_flen_out_reg[side] : plan_flen_out[side]),
                .job_row_bytes  (early_go[side] ? early_row_bytes_reg[side] : plan_row_bytes[side]),
                .job_tile_first (early_go[side] ? 5'd0 : plan_tile_first[side]),
                .job_tiles      (early_go[side] ? early_tiles_reg[side] : plan_tiles[side]),
                .busy           (fetch_busy[side]),
                .done           (fetch_done[side]),
                .wbuf_we        (wbuf_we[side]),
                .wbuf_half      (wbuf_half[side]),
                .wbuf_addr      (wbuf_addr[side]),
                .wbuf_data      (wbuf_data[side]),
                .bias_we        (bias_we[side]),
                .bias_addr      (bias_addr[side]),
                .bias_data      (bias_data[side]),
                .m_rd_valid     (rd_valid[side]),
                .m_rd_ready     (m_rd_ready && rd_offer && (rd_pick == side)),
                .m_rd_ctx       (rd_ctx[side]),
                .m_rd_win       (rd_win[side]),
                .m_rd_offset    (rd_offset[side]),
                .m_rd_two       (rd_two[side]),
                .m_rd_tag       (rd_tag[side]),
                .s_rsp0_valid   (s_rsp0_valid),
                .s_rsp0_ctx     (s_rsp0_ctx),
                .s_rsp0_tag     (s_rsp0_tag),
                .s_rsp0_beat    (s_rsp0_beat),
                .s_rsp0_data    (s_rsp0_data),
                .s_rsp1_valid   (s_rsp1_valid),
                .s_rsp1_ctx     (s_rsp1_ctx),
                .s_rsp1_tag     (s_rsp1_tag),
                .s_rsp1_beat    (s_rsp1_beat),
                .s_rsp1_data    (s_rsp1_data)
            );
        end
    endgenerate

    // Bias of each weight half, one 16-value beat of a tile per RAM, beat b in RAM b mod BIAS_PARTS
    reg [1:0] bias_pick_reg;

    generate
        for (half = 0; half < 2; half = half + 1) begin : g_bias
            wire              write_by_1 = bias_we[1] && (bias_addr[1][6] == half);
            wire              write      = (bias_we[0] && (bias_addr[0][6] == half)) || write_by_1;
            wire              read_by_1  = bias_re[1] && (bias_half[1] == half);
            wire              read       = (bias_re[0] && (bias_half[0] == half)) || read_by_1;
            wire [TILE_W-1:0] read_tile  = read_by_1 ? bias_tile[1] : bias_tile[0];
            wire [5:0]        write_beat = write_by_1 ? bias_addr[1][5:0] : bias_addr[0][5:0];
            wire [TILE_BITS-1:0] rdata;
            genvar part;

            for (part = 0; part < BIAS_PARTS; part = part + 1) begin : g_part
                bw_ram_1r1w #(
                    .WIDTH (`BW_DATA_W),
                    .DEPTH (BIAS_DEPTH)
                ) u_bias (
                    .clk   (clk),
                    .re    (read),
                    .raddr (read_tile),
                    .rdata (rdata[`BW_DATA_W*part +: `BW_DATA_W]),
                    .we    (write && (write_beat[PART_W-1:0] == part)),
                    .waddr (write_beat[5:PART_W]),
                    .wdata (write_by_1 ? bias_data[1] : bias_data[0])
                );
            end

            assign bias_rdata_half[half] = rdata;
        end
    endgenerate

    always @(posedge clk) begin
        bias_pick_reg <= bias_half;
    end

    assign bias_rdata[0] = bias_rdata_half[bias_pick_reg[0]];
    assign bias_rdata[1] = bias_rdata_half[bias_pick_reg[1]];

    // Weight buffer halves, each written by the loader that holds it and read by the side whose job holds it
    generate
        for (half = 0; half < 2; half = half + 1) begin : g_wbuf
            wire        write_by_1 = wbuf_we[1] && (wbuf_half[1] == half);
            wire        write     = (wbuf_we[0] && (wbuf_half[0] == half)) || write_by_1;
            wire        read_by_0 = wread[0] && (wread_half[0] == half);
            wire        read_by_1 = wread[1] && (wread_half[1] == half);
            wire [11:0] read_addr = read_by_0 ? wread_addr[0] : wread_addr[1];

            bw_ram_sp #(
                .WIDTH (`BW_DATA_W),
                .DEPTH (4096)
            ) u_wbuf (
                .clk   (clk),
                .en    (write || read_by_0 || read_by_1),
                .we    (write),
                .addr  (write ? (write_by_1 ? wbuf_addr[1] : wbuf_addr[0]) : read_addr),
                .wdata (write_by_1 ? wbuf_data[1] : wbuf_data[0]),
                .rdata (wbuf_rdata[`BW_DATA_W*half +: `BW_DATA_W])
            );
        end
    endgenerate

    // Report the owners of both halves
    assign tag_valid    = tag_valid_reg;
    assign tag_ctx_pair = {tag_ctx_reg[1], tag_ctx_reg[0]};

    // Report each loader's context from the tag of the half it fills, which an early load sets too
    assign fetch_ctx_pair = {tag_ctx_reg[fetch_half_reg[1]], tag_ctx_reg[fetch_half_reg[0]]};

endmodule
