// Combination engine
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Ready intervals from bw_pipe
    input  wire                                   s_iv_valid,
    output wire                                   s_iv_ready,
    input  wire                                   s_iv_half,
    input  wire [`BW_WUI_W-1:0]                   s_iv_info,

    // Intervals opened in a bw_pipe half, for an early weight load
    input  wire                                   s_ivopen_valid,
    input  wire                                   s_ivopen_half,
    input  wire [`BW_WUI_W-1:0]                   s_ivopen_info,

    // Row reads from bw_pipe, one lane per half
    output wire [1:0]                             m_cr_valid,
    input  wire [1:0]                             m_cr_ready,
    output wire [1:0]                             m_cr_half,
    output wire [1:0]                             m_cr_hidden,
    output wire [2*`BW_VOFF_W-1:0]                m_cr_vertex,
    output wire [2*`BW_PIPE_GROUP_W-1:0]          m_cr_group,
    input  wire [1:0]                             s_cr_valid,
    input  wire [2*`BW_PIPE_ELEMS*`BW_ACC_W-1:0]  s_cr_data,
    input  wire [2*`BW_PIPE_ELEMS*`BW_ACC_W-1:0]  s_cr_data_upper,
    input  wire [2*`BW_VTX_W-1:0]                 s_cr_count,

    // Half release to bw_pipe
    output wire                                   m_release_valid,
    output wire                                   m_release_half,

    // Hidden rows of a chained layer written back by bw_post
    input  wire                                   s_hdone_valid,
    input  wire                                   s_hdone_half,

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
    input  wire                                   s_rsp0_err,
    input  wire [`BW_DATA_W-1:0]                  s_rsp0_data,
    input  wire                                   s_rsp1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp1_tag,
    input  wire                                   s_rsp1_beat,
    input  wire                                   s_rsp1_err,
    input  wire [`BW_DATA_W-1:0]                  s_rsp1_data,

    // Accumulator tiles to bw_post, one stream per half
    output wire [1:0]                             m_tile_valid,
    input  wire [1:0]                             m_tile_ready,
    output wire [2*`BW_WUI_W-1:0]                 m_tile_info,
    output wire [2*`BW_VTX_W-1:0]                 m_tile_vertex,
    output wire [2*`BW_FLEN_W-1:0]                m_tile_col,
    output wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    m_tile_data,
    output wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    m_tile_bias,
    output wire [1:0]                             m_tile_iv_last,
    output wire [1:0]                             m_tile_pass,

    output wire [`BW_NCTX-1:0]                    idle
);

    // Size rules
    generate
        if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
            bw_size_rule_ctx_width_matches_contexts u_rule ();
        end
        if ((`BW_PIPE_ELEMS & (`BW_PIPE_ELEMS - 1)) != 0 || `BW_PIPE_ELEMS < 16) begin : g_rule_array_rows_power_of_two
            bw_size_rule_array_rows_power_of_two u_rule ();
        end
        if (`BW_TILE_OUT != 2 * `BW_PIPE_ELEMS) begin : g_rule_array_columns_twice_rows
            bw_size_rule_array_columns_twice_rows u_rule ();
        end
        if ((`BW_PIPE_ELEMS << `BW_PIPE_GROUP_W) != (1 << `BW_VOFF_W)) begin : g_rule_group_width_spans_longest_row
            bw_size_rule_group_width_spans_longest_row u_rule ();
        end
        if (`BW_TILE_OUT * 8 != `BW_DATA_W && `BW_TILE_OUT * 16 != `BW_DATA_W) begin : g_rule_tile_row_fills_data_word
            bw_size_rule_tile_row_fills_data_word u_rule ();
        end
    endgenerate

    localparam TILE_BITS = `BW_TILE_OUT * `BW_ACC_W;
    // Keep two tile ends on one pair at least this far apart, so a row is read before the next tile overwrites it
    localparam LAST_GAP      = 66;
    // Change the mode, or the format of a pair, only after this many cycles without an issue, when no operand,
    // adder term or readout is left in the array
    localparam QUIET         = 128;

    integer index;
    genvar  side;
    genvar  entry;

    // Error responses fault the context in bw_rob, and the kill that follows cancels the load
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_err = s_rsp0_err | s_rsp1_err;
    /* verilator lint_on UNUSEDSIGNAL */

    // Side signals
    wire [1:0]                  side_iv_ready;
    wire [1:0]                  side_fill;
    wire [2:0]                  plan_state [0:1];
    wire [`BW_CTX_W-1:0]        plan_ctx [0:1];
    wire [7:0]                  plan_seq [0:1];
    wire [3:0]                  plan_pass [0:1];
    wire [1:0]                  plan_pass2;
    wire [1:0]                  plan_half;
    wire [1:0]                  plan_holds;
    wire [1:0]                  plan_killed;
    wire [`BW_OFF_W-1:0]        plan_w [0:1];
    wire [`BW_OFF_W-1:0]        plan_bias [0:1];
    wire [`BW_FLEN_W-1:0]       plan_flen_in [0:1];
    wire [`BW_FLEN_W-1:0]       plan_flen_out [0:1];
    wire [11:0]                 plan_row_bytes [0:1];
    wire [4:0]                  plan_tile_first [0:1];
    wire [4:0]                  plan_tiles [0:1];
    wire [1:0]                  plan_go;
    wire [1:0]                  tag_hit [0:1];
    wire [1:0]                  miss_half;
    wire [1:0]                  rechoose;
    wire [1:0]                  tag_follow;
    wire [1:0]                  side_fetch_start;
    wire [1:0]                  side_fetch_done;
    wire [1:0]                  side_fetch_cancel;
    wire [1:0]                  claim_valid;
    wire [1:0]                  claim_half;
    wire [1:0]                  free_valid;
    wire [1:0]                  free_half;
    wire [1:0]                  wread;
    wire [1:0]                  wread_half;
    wire [11:0]                 wread_addr [0:1];
    wire [1:0]                  tile_want;
    wire [1:0]                  tile_bf16;
    wire [1:0]                  room_joined;
    wire [1:0]                  room_split;
    wire [1:0]                  in_tile;
    wire [1:0]                  engaged;
    wire [1:0]                  cur_split;
    wire [`BW_CTX_W-1:0]        cur_ctx [0:1];
    wire [1:0]                  cur_entry;
    wire [1:0]                  fill_entry;
    wire [1:0]                  ent_open [0:1];
    wire [2*`BW_CTX_W-1:0]      ent_ctx [0:1];
    wire [1:0]                  grant_joined;
    wire [1:0]                  grant_split;
    wire [1:0]                  gap_ok;
    wire [`BW_COMB_ORDER_W-1:0] order_target [0:1];
    wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0] order_mark [0:1];
    wire [`BW_NCTX*`BW_COMB_ORDER_W-1:0] retired [0:1];
    wire [1:0]                  side_issue;
    wire [1:0]                  side_tile_end;
    wire [1:0]                  group_open;
    wire [1:0]                  plan_first;
    wire [1:0]                  feed_valid;
    // Side 0 always feeds the top input, and its readout always uses the top port
    /* verilator lint_off UNUSEDSIGNAL */
    wire [1:0]                  feed_active;
    wire [1:0]                  feed_split;
    wire [1:0]                  drain_split;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`BW_COMB_ROWS*8-1:0]  feed_act [0:1];
    wire [1:0]                  feed_first;
    wire [1:0]                  feed_last;
    wire [`BW_TILE_OUT*8-1:0]   feed_weight [0:1];
    wire [1:0]                  drain_valid;
    wire [`BW_COMB_ROW_W-1:0]   drain_row [0:1];
    wire [1:0]                  side_row_valid;
    wire [TILE_BITS-1:0]        side_row_data [0:1];
    wire [`BW_NCTX-1:0]         side_busy [0:1];
    wire [1:0]                  side_release_valid;
    wire [1:0]                  side_release_half;

    // Route each interval to the side of its half
    assign s_iv_ready = rst_n && side_iv_ready[s_iv_half];

    // Weight buffer outputs and the bias and weight reads of each side
    wire [1:0]              tag_valid;
    wire [2*`BW_CTX_W-1:0]  tag_ctx;
    wire [1:0]              fetch_busy;
    wire [2*`BW_CTX_W-1:0]  fetch_ctx;
    wire [2*`BW_DATA_W-1:0] wbuf_rdata;
    wire [1:0]              bias_re;
    wire [1:0]              bias_half;
    wire [`BW_COMB_TILE_W-1:0] bias_tile [0:1];
    wire [TILE_BITS-1:0]    bias_rdata [0:1];

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_side
            bw_comb_side u_side (
                .clk              (clk),
                .rst_n            (rst_n),
                .ctx_kill         (ctx_kill),
                .s_iv_valid       (s_iv_valid && (s_iv_half == side)),
                .s_iv_ready       (side_iv_ready[side]),
                .s_iv_half        (s_iv_half),
                .s_iv_info        (s_iv_info),
                .iv_fill          (side_fill[side]),
                .fill_entry       (fill_entry[side]),
                .m_cr_valid       (m_cr_valid[side]),
                .m_cr_ready       (m_cr_ready[side]),
                .m_cr_half        (m_cr_half[side]),
                .m_cr_hidden      (m_cr_hidden[side]),
                .m_cr_vertex      (m_cr_vertex[`BW_VOFF_W*side +: `BW_VOFF_W]),
                .m_cr_group       (m_cr_group[`BW_COMB_GROUP_W*side +: `BW_COMB_GROUP_W]),
                .s_cr_valid       (s_cr_valid[side]),
                .s_cr_data        (s_cr_data[`BW_PIPE_ELEMS*`BW_ACC_W*side +: `BW_PIPE_ELEMS*`BW_ACC_W]),
                .s_cr_data_upper  (s_cr_data_upper[`BW_PIPE_ELEMS*`BW_ACC_W*side +: `BW_PIPE_ELEMS*`BW_ACC_W]),
                .s_cr_count       (s_cr_count[`BW_VTX_W*side +: `BW_VTX_W]),
                .m_release_valid  (side_release_valid[side]),
                .m_release_half   (side_release_half[side]),
                .s_hdone_valid    (s_hdone_valid && (s_hdone_half == side)),
                .s_hdone_half     (s_hdone_half),
                .plan_state       (plan_state[side]),
                .plan_ctx         (plan_ctx[side]),
                .plan_seq         (plan_seq[side]),
                .plan_pass        (plan_pass[side]),
                .plan_pass2       (plan_pass2[side]),
                .plan_half        (plan_half[side]),
                .plan_holds       (plan_holds[side]),
                .plan_killed      (plan_killed[side]),
                .plan_w           (plan_w[side]),
                .plan_bias        (plan_bias[side]),
                .plan_flen_in     (plan_flen_in[side]),
                .plan_flen_out    (plan_flen_out[side]),
                .plan_row_bytes   (plan_row_bytes[side]),
                .plan_tile_first  (plan_tile_first[side]),
                .plan_tiles       (plan_tiles[side]),
                .plan_first       (plan_first[side]),
                .plan_go          (plan_go[side]),
                .tag_hit          (tag_hit[side]),
                .miss_half        (miss_half[side]),
                .rechoose         (rechoose[side]),
                .tag_follow       (tag_follow[side]),
                .fetch_start      (side_fetch_start[side]),
                .fetch_done       (side_fetch_done[side]),
                .fetch_cancel     (side_fetch_cancel[side]),
                .claim_valid      (claim_valid[side]),
                .claim_half       (claim_half[side]),
                .free_valid       (free_valid[side]),
                .free_half        (free_half[side]),
                .bias_re          (bias_re[side]),
                .bias_half        (bias_half[side]),
                .bias_tile        (bias_tile[side]),
                .bias_rdata       (bias_rdata[side]),
                .wread            (wread[side]),
                .wread_half       (wread_half[side]),
                .wread_addr       (wread_addr[side]),
                .wbuf_rdata       (wbuf_rdata),
                .tile_want        (tile_want[side]),
                .tile_bf16        (tile_bf16[side]),
                .room_joined      (room_joined[side]),
                .room_split       (room_split[side]),
                .in_tile          (in_tile[side]),
                .engaged          (engaged[side]),
                .cur_split        (cur_split[side]),
                .cur_ctx          (cur_ctx[side]),
                .cur_entry        (cur_entry[side]),
                .ent_open         (ent_open[side]),
                .ent_ctx          (ent_ctx[side]),
                .grant_joined     (grant_joined[side]),
                .grant_split      (grant_split[side]),
                .gap_ok           (gap_ok[side]),
                .order_target     (order_target[side]),
                .other_retired    (retired[1-side]),
                .issue            (side_issue[side]),
                .tile_end         (side_tile_end[side]),
                .group_open       (group_open[side]),
                .feed_valid       (feed_valid[side]),
                .feed_active      (feed_active[side]),
                .feed_split       (feed_split[side]),
                .feed_act         (feed_act[side]),
                .feed_first       (feed_first[side]),
                .feed_last        (feed_last[side]),
                .feed_weight      (feed_weight[side]),
                .drain_valid      (drain_valid[side]),
                .drain_row        (drain_row[side]),
                .drain_split      (drain_split[side]),
                .row_valid        (side_row_valid[side]),
                .row_data         (side_row_data[side]),
                .m_tile_valid     (m_tile_valid[side]),
                .m_tile_ready     (m_tile_ready[side]),
                .m_tile_info      (m_tile_info[`BW_WUI_W*side +: `BW_WUI_W]),
                .m_tile_vertex    (m_tile_vertex[`BW_VTX_W*side +: `BW_VTX_W]),
                .m_tile_col       (m_tile_col[`BW_FLEN_W*side +: `BW_FLEN_W]),
                .m_tile_data      (m_tile_data[TILE_BITS*side +: TILE_BITS]),
                .m_tile_bias      (m_tile_bias[TILE_BITS*side +: TILE_BITS]),
                .m_tile_iv_last   (m_tile_iv_last[side]),
                .m_tile_pass      (m_tile_pass[side]),
                .order_mark       (order_mark[side]),
                .retired          (retired[side]),
                .busy             (side_busy[side])
            );
        end
    endgenerate

    // Merge the releases of both sides, holding one for a cycle when both come together
    reg  release_wait_reg;
    reg  release_wait_half_reg;
    wire release_both = side_release_valid[0] && side_release_valid[1];

    always @(posedge clk) begin
        if (!rst_n) begin
            release_wait_reg <= 1'b0;
        end else begin
            release_wait_reg <= release_both;
        end
        release_wait_half_reg <= side_release_half[1];
    end

    assign m_release_valid = rst_n && ((|side_release_valid) || release_wait_reg);
    assign m_release_half  = side_release_valid[0] ? side_release_half[0] :
                             side_release_valid[1] ? side_release_half[1] : release_wait_half_reg;

    // Weight buffer, tags and loaders
    // Only the layer fields of an opened interval are used
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_WUI_W-1:0] open_info = s_ivopen_info;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`BW_OFF_W-1:0] open_w    = {{(`BW_OFF_W - `BW_PTR_W) {1'b0}}, open_info[`BW_D_W]};
    wire [`BW_OFF_W-1:0] open_bias = {{(`BW_OFF_W - `BW_PTR_W) {1'b0}}, open_info[`BW_D_BIAS]};

    // Note the context in each bw_pipe half from its open to its release. Load weights at the open
    // only beside another context's interval, whose half changes hands at every interval. A context
    // alone loads at hand-off, so its input stage fills both activation slots during the load.
    reg  [1:0]           pipe_held_reg;
    reg  [`BW_CTX_W-1:0] pipe_ctx_reg [0:1];

    always @(posedge clk) begin
        if (!rst_n) begin
            pipe_held_reg <= 2'b00;
        end else begin
            for (index = 0; index < 2; index = index + 1) begin
                if (s_ivopen_valid && (s_ivopen_half == index[0])) begin
                    pipe_held_reg[index] <= 1'b1;
                end else if (m_release_valid && (m_release_half == index[0])) begin
                    pipe_held_reg[index] <= 1'b0;
                end
            end
        end
        if (s_ivopen_valid) begin
            pipe_ctx_reg[s_ivopen_half] <= open_info[`BW_WUI_CTX];
        end
    end

    wire open_beside = pipe_held_reg[!s_ivopen_half] &&
                       (pipe_ctx_reg[!s_ivopen_half] != open_info[`BW_WUI_CTX]) &&
                       !ctx_kill[pipe_ctx_reg[!s_ivopen_half]];

    bw_comb_wbuf u_wbuf (
        .clk                  (clk),
        .rst_n                (rst_n),
        .ctx_kill             (ctx_kill),
        .plan_state_pair      ({plan_state[1], plan_state[0]}),
        .plan_ctx_pair        ({plan_ctx[1], plan_ctx[0]}),
        .plan_seq_pair        ({plan_seq[1], plan_seq[0]}),
        .plan_pass_pair       ({plan_pass[1], plan_pass[0]}),
        .plan_pass2           (plan_pass2),
        .plan_half            (plan_half),
        .plan_holds           (plan_holds),
        .plan_killed          (plan_killed),
        .plan_w_pair          ({plan_w[1], plan_w[0]}),
        .plan_bias_pair       ({plan_bias[1], plan_bias[0]}),
        .plan_flen_in_pair    ({plan_flen_in[1], plan_flen_in[0]}),
        .plan_flen_out_pair   ({plan_flen_out[1], plan_flen_out[0]}),
        .plan_row_bytes_pair  ({plan_row_bytes[1], plan_row_bytes[0]}),
        .plan_tile_first_pair ({plan_tile_first[1], plan_tile_first[0]}),
        .plan_tiles_pair      ({plan_tiles[1], plan_tiles[0]}),
        .plan_first           (plan_first),
        .plan_go              (plan_go),
        .tag_hit_pair         ({tag_hit[1], tag_hit[0]}),
        .miss_half            (miss_half),
        .rechoose             (rechoose),
        .tag_follow           (tag_follow),
        .side_fetch_start     (side_fetch_start),
        .side_fetch_done      (side_fetch_done),
        .side_fetch_cancel    (side_fetch_cancel),
        .claim_valid          (claim_valid),
        .claim_half           (claim_half),
        .free_valid           (free_valid),
        .free_half            (free_half),
        .group_open           (group_open),
        .open_valid           (s_ivopen_valid),
        .open_side            (s_ivopen_half),
        .open_ctx             (open_info[`BW_WUI_CTX]),
        .open_seq             (open_info[`BW_WUI_LAYER_SEQ]),
        .open_w               (open_w),
        .open_bias            (open_bias),
        .open_flen_in         (open_info[`BW_D_FLEN_IN]),
        .open_flen_out        (open_info[`BW_D_FLEN_OUT]),
        .open_bf16            (open_info[`BW_D_FMT]),
        .open_beside          (open_beside),
        .wread                (wread),
        .wread_half           (wread_half),
        .wread_addr_pair      ({wread_addr[1], wread_addr[0]}),
        .wbuf_rdata           (wbuf_rdata),
        .bias_re              (bias_re),
        .bias_half            (bias_half),
        .bias_tile_pair       ({bias_tile[1], bias_tile[0]}),
        .bias_rdata_pair      ({bias_rdata[1], bias_rdata[0]}),
        .rd_avail             (rd_avail),
        .m_rd_valid           (m_rd_valid),
        .m_rd_ready           (m_rd_ready),
        .m_rd_ctx             (m_rd_ctx),
        .m_rd_win             (m_rd_win),
        .m_rd_offset          (m_rd_offset),
        .m_rd_two             (m_rd_two),
        .m_rd_tag             (m_rd_tag),
        .s_rsp0_valid         (s_rsp0_valid),
        .s_rsp0_ctx           (s_rsp0_ctx),
        .s_rsp0_tag           (s_rsp0_tag),
        .s_rsp0_beat          (s_rsp0_beat),
        .s_rsp0_data          (s_rsp0_data),
        .s_rsp1_valid         (s_rsp1_valid),
        .s_rsp1_ctx           (s_rsp1_ctx),
        .s_rsp1_tag           (s_rsp1_tag),
        .s_rsp1_beat          (s_rsp1_beat),
        .s_rsp1_data          (s_rsp1_data),
        .tag_valid            (tag_valid),
        .tag_ctx_pair         (tag_ctx),
        .fetch_busy           (fetch_busy),
        .fetch_ctx_pair       (fetch_ctx)
    );

    // Array mode: joined under one side, or split with one pair per side
    reg        split_reg;
    reg        owner_reg;
    reg  [7:0] quiet_reg;
    reg  [6:0] since_last_reg [0:1];

    wire       quiet = (quiet_reg >= QUIET);
    wire [1:0] blocked;

    // Keep the arrival order of the four table entries as one bit per entry of the other side, set when an
    // entry arrives while that one is unfinished and cleared when it finishes. A count of arrivals would
    // wrap while an interval waits on one side and others pass on the other.
    wire [1:0] earlier [0:1][0:1];

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_arrival
            for (entry = 0; entry < 2; entry = entry + 1) begin : g_entry
                reg  [1:0] earlier_reg;
                wire [1:0] same_fill = (side == 1 && side_fill[0]) ? (2'b01 << fill_entry[0]) : 2'b00;

                // Take the other side's unfinished entries on arrival, the one filled in the same cycle on
                // side 0 included
                always @(posedge clk) begin
                    if (!rst_n) begin
                        earlier_reg <= 2'b00;
                    end else if (side_fill[side] && (fill_entry[side] == entry)) begin
                        earlier_reg <= ent_open[1-side] | same_fill;
                    end else begin
                        earlier_reg <= earlier_reg & ent_open[1-side];
                    end
                end

                assign earlier[side][entry] = earlier_reg & ent_open[1-side];
            end
        end
    endgenerate

    // An interval waits while the other side holds an earlier unfinished interval of its context
    generate
        for (side = 0; side < 2; side = side + 1) begin : g_order
            wire [1:0] same;
            wire [1:0] first = earlier[side][cur_entry[side]];

            assign same[0] = first[0] && (ent_ctx[1-side][`BW_CTX_W-1:0] == cur_ctx[side]);
            assign same[1] = first[1] && (ent_ctx[1-side][2*`BW_CTX_W-1:`BW_CTX_W] == cur_ctx[side]);
            assign blocked[side] = |same;

            // Beats of an older interval of the context leave the other stream first
            assign order_target[side] = order_mark[1-side][`BW_COMB_ORDER_W*cur_ctx[side] +: `BW_COMB_ORDER_W];
        end
    endgenerate

    // Split while both sides run work of different contexts, else join under the ready side whose interval
    // arrived first
    wire [1:0] runnable  = engaged & ~blocked;
    wire       split_fit = &runnable;
    wire [1:0] ready_joined = tile_want & ~blocked & room_joined;
    wire       side_1_first = earlier[0][cur_entry[0]][cur_entry[1]];
    wire       pick_joined  = (ready_joined == 2'b11) ? side_1_first : ready_joined[1];
    wire       no_tile      = !(|in_tile);

    // A tile starts only on pairs set to its format
    reg  [1:0] pair_bf16_reg;
    wire [1:0] format_split;
    wire [1:0] format_joined;

    assign format_split[0]  = pair_bf16_reg[0] == tile_bf16[0];
    assign format_split[1]  = pair_bf16_reg[1] == tile_bf16[1];
    assign format_joined[0] = format_split[0] && (pair_bf16_reg[1] == tile_bf16[0]);
    assign format_joined[1] = format_split[1] && (pair_bf16_reg[0] == tile_bf16[1]);

    assign grant_split[0]  = split_reg && split_fit && tile_want[0] && room_split[0] && format_split[0];
    assign grant_split[1]  = split_reg && split_fit && tile_want[1] && room_split[1] && format_split[1];
    assign grant_joined[0] = !split_reg && !split_fit && (owner_reg == 1'b0) && ready_joined[0] &&
                             !(ready_joined[1] && pick_joined) && format_joined[0];
    assign grant_joined[1] = !split_reg && !split_fit && (owner_reg == 1'b1) && ready_joined[1] &&
                             !(ready_joined[0] && !pick_joined) && format_joined[1];

    always @(posedge clk) begin
        if (!rst_n) begin
            split_reg <= 1'b0;
            owner_reg <= 1'b0;
        end else if (split_reg) begin
            if (!split_fit && no_tile && quiet) begin
                split_reg <= 1'b0;
                owner_reg <= pick_joined;
            end
        end else if (split_fit) begin
            if (no_tile && quiet) begin
                split_reg <= 1'b1;
            end
        end else if ((|ready_joined) && (pick_joined != owner_reg) && !in_tile[owner_reg]) begin
            owner_reg <= pick_joined;
        end
    end

    // Count cycles since the last issue and since the last tile end of each pair
    wire [1:0] pair_end;

    assign pair_end[0] = side_tile_end[0] || (side_tile_end[1] && !cur_split[1]);
    assign pair_end[1] = (side_tile_end[0] && !cur_split[0]) || side_tile_end[1];

    always @(posedge clk) begin
        if (!rst_n) begin
            quiet_reg         <= QUIET[7:0];
            since_last_reg[0] <= LAST_GAP[6:0];
            since_last_reg[1] <= LAST_GAP[6:0];
        end else begin
            if (|side_issue) begin
                quiet_reg <= 8'd0;
            end else if (!quiet) begin
                quiet_reg <= quiet_reg + 1'b1;
            end
            for (index = 0; index < 2; index = index + 1) begin
                if (pair_end[index]) begin
                    since_last_reg[index] <= 7'd1;
                end else if (since_last_reg[index] < LAST_GAP) begin
                    since_last_reg[index] <= since_last_reg[index] + 1'b1;
                end
            end
        end
    end

    generate
        for (side = 0; side < 2; side = side + 1) begin : g_gap
            assign gap_ok[side] = cur_split[side] ? (since_last_reg[side] >= LAST_GAP) :
                                  ((since_last_reg[0] >= LAST_GAP) && (since_last_reg[1] >= LAST_GAP));
        end
    endgenerate

    // Set each pair to the format of the side that will use it, once the pair has been quiet
    reg  [7:0] pair_quiet_reg [0:1];
    wire [1:0] pair_issue;
    wire [1:0] pair_busy;
    wire [1:0] pair_want;
    wire [1:0] pair_asked;

    assign pair_issue[0] = side_issue[0] || (side_issue[1] && !split_reg);
    assign pair_issue[1] = side_issue[1] || (side_issue[0] && !split_reg);
    assign pair_busy[0]  = in_tile[0] || (in_tile[1] && !cur_split[1]);
    assign pair_busy[1]  = in_tile[1] || (in_tile[0] && !cur_split[0]);
    assign pair_asked[0] = split_reg ? engaged[0] : (|ready_joined);
    assign pair_asked[1] = split_reg ? engaged[1] : (|ready_joined);
    assign pair_want[0]  = split_reg ? tile_bf16[0] : tile_bf16[pick_joined];
    assign pair_want[1]  = split_reg ? tile_bf16[1] : tile_bf16[pick_joined];

    always @(posedge clk) begin
        if (!rst_n) begin
            pair_bf16_reg     <= 2'b00;
            pair_quiet_reg[0] <= QUIET[7:0];
            pair_quiet_reg[1] <= QUIET[7:0];
        end else begin
            for (index = 0; index < 2; index = index + 1) begin
                if (pair_issue[index]) begin
                    pair_quiet_reg[index] <= 8'd0;
                end else if (pair_quiet_reg[index] < QUIET) begin
                    pair_quiet_reg[index] <= pair_quiet_reg[index] + 1'b1;
                end
                if ((pair_quiet_reg[index] >= QUIET) && !pair_busy[index] && !pair_issue[index] &&
                    pair_asked[index]) begin
                    pair_bf16_reg[index] <= pair_want[index];
                end
            end
        end
    end

    // Feed the array: the top input from side 0 or the joined owner, the bottom pair from side 1 when split
    wire       main_from_1 = feed_active[1] && !feed_split[1];
    wire       top_row_valid;
    wire [TILE_BITS-1:0] top_row_data;
    wire       bottom_row_valid;
    wire [TILE_BITS-1:0] bottom_row_data;

    // Route each readout to the top port or, for side 1 in split mode, the bottom port
    wire [1:0] drain_top;

    assign drain_top[0] = drain_valid[0];
    assign drain_top[1] = drain_valid[1] && !drain_split[1];

    wire drain_bottom = drain_valid[1] && drain_split[1];

    bw_comb_array u_array (
        .clk           (clk),
        .rst_n         (rst_n),
        .act           (main_from_1 ? feed_act[1] : feed_act[0]),
        .act_valid     (feed_valid[0] || (feed_valid[1] && !feed_split[1])),
        .act_first     (main_from_1 ? feed_first[1] : feed_first[0]),
        .act_last      (main_from_1 ? feed_last[1] : feed_last[0]),
        .weight        (main_from_1 ? feed_weight[1] : feed_weight[0]),
        .float_top     (pair_bf16_reg[0]),
        .float_bottom  (pair_bf16_reg[1]),
        .split         (split_reg),
        .act_b         (feed_act[1][`BW_COMB_ROWS*4-1:0]),
        .act_b_valid   (feed_valid[1] && feed_split[1]),
        .act_b_first   (feed_first[1]),
        .act_b_last    (feed_last[1]),
        .weight_b      (feed_weight[1]),
        .drain_valid   (|drain_top),
        .drain_row     (drain_top[1] ? drain_row[1] : drain_row[0]),
        .row_valid     (top_row_valid),
        .row_data      (top_row_data),
        .drain_b_valid (drain_bottom),
        .drain_b_row   (drain_row[1][`BW_COMB_ROW_W-2:0]),
        .row_b_valid   (bottom_row_valid),
        .row_b_data    (bottom_row_data)
    );

    // Return each row to the side that read it, two cycles after the read
    reg [1:0] top_side_reg;

    always @(posedge clk) begin
        top_side_reg <= {top_side_reg[0], drain_top[1]};
    end

    assign side_row_valid[0] = top_row_valid && !top_side_reg[1];
    assign side_row_valid[1] = (top_row_valid && top_side_reg[1]) || bottom_row_valid;
    assign side_row_data[0]  = top_row_data;
    assign side_row_data[1]  = bottom_row_valid ? bottom_row_data : top_row_data;

    // Report idle contexts
    reg [`BW_NCTX-1:0] idle_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            idle_reg <= {`BW_NCTX{1'b1}};
        end else begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                idle_reg[index] <= !side_busy[0][index] && !side_busy[1][index] &&
                                   !(tag_valid[0] && (tag_ctx[`BW_CTX_W-1:0] == index[2:0])) &&
                                   !(tag_valid[1] && (tag_ctx[2*`BW_CTX_W-1:`BW_CTX_W] == index[2:0])) &&
                                   !(fetch_busy[0] && (fetch_ctx[`BW_CTX_W-1:0] == index[2:0])) &&
                                   !(fetch_busy[1] && (fetch_ctx[2*`BW_CTX_W-1:`BW_CTX_W] == index[2:0]));
            end
        end
    end

    assign idle = idle_reg;

endmodule
