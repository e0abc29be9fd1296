// Post-processing and output unit
`include "bw_defs.vh"
`include "bw_post_tile.vh"

module bw_post (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX-1:0]                    wr_debt,

    // Accumulator tiles from bw_comb
    input  wire [1:0]                             s_tile_valid,
    output wire [1:0]                             s_tile_ready,
    input  wire [2*`BW_WUI_W-1:0]                 s_tile_info,
    input  wire [2*`BW_VTX_W-1:0]                 s_tile_vertex,
    input  wire [2*`BW_FLEN_W-1:0]                s_tile_col,
    input  wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    s_tile_data,
    input  wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    s_tile_bias,
    input  wire [1:0]                             s_tile_iv_last,
    input  wire [1:0]                             s_tile_pass,

    // Output writes
    output wire                                   m_wr_valid,
    input  wire                                   m_wr_ready,
    output wire [`BW_CTX_W-1:0]                   m_wr_ctx,
    output wire [`BW_OFF_W-1:0]                   m_wr_offset,
    output wire [`BW_WRLEN_W-1:0]                 m_wr_len,
    output wire [`BW_TAG_W-1:0]                   m_wr_tag,
    output wire                                   m_wd_valid,
    input  wire                                   m_wd_ready,
    output wire [`BW_DATA_W-1:0]                  m_wd_data,
    output wire [`BW_STRB_W-1:0]                  m_wd_strb,
    output wire                                   m_wd_last,
    input  wire                                   s_wb0_valid,
    input  wire [`BW_CTX_W-1:0]                   s_wb0_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_wb0_tag,
    input  wire                                   s_wb0_err,
    input  wire                                   s_wb1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_wb1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_wb1_tag,
    input  wire                                   s_wb1_err,

    // Hidden rows of a chained layer to bw_pipe
    output wire                                   m_hw_valid,
    input  wire                                   m_hw_ready,
    output wire                                   m_hw_half,
    output wire [`BW_CTX_W-1:0]                   m_hw_ctx,
    output wire [`BW_VOFF_W-1:0]                  m_hw_vertex,
    output wire [`BW_VOFF_W-1:0]                  m_hw_first,
    output wire [`BW_POST_MASK_W-1:0]             m_hw_mask,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      m_hw_data,
    output wire                                   m_hdone_valid,
    output wire                                   m_hdone_half,

    // Layer completions to bw_host and bw_cmd
    output wire                                   m_done_valid,
    output wire [`BW_CTX_W-1:0]                   m_done_ctx,
    output wire [`BW_RING_W-1:0]                  m_done_ring_idx,

    output wire [`BW_NCTX-1:0]                    idle
);

    // Size rules
    generate
        if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
            bw_size_rule_ctx_width_matches_contexts u_rule ();
        end
        if ((`BW_TILE_OUT & (`BW_TILE_OUT - 1)) != 0 || `BW_TILE_OUT < 16) begin : g_rule_tile_out_power_of_two
            bw_size_rule_tile_out_power_of_two u_rule ();
        end
        if (`BW_TILE_OUT > 64) begin : g_rule_tile_out_within_tile_bytes
            bw_size_rule_tile_out_within_tile_bytes u_rule ();
        end
    endgenerate

    localparam LANES     = `BW_TILE_OUT;
    localparam FLANES    = `BW_TILE_OUT / 2;
    localparam RING_W    = 10;
    localparam REGION_W  = 9;
    localparam GROUP_W   = 4;
    localparam LANE_LAT  = 5;
    localparam STAGES    = LANE_LAT + 1;
    localparam HW_DEPTH  = 8;
    localparam TILE_W    = `BW_POST_TILE_W;
    localparam MASK_W    = `BW_POST_MASK_W;
    localparam COL_W     = $clog2(`BW_TILE_OUT);
    localparam [6:0] TILE_BYTES = `BW_TILE_OUT;

    integer index;
    genvar  lane;

    // Tags and error responses are not needed here; bw_rob faults the context on an error
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_ack = ^{s_wb0_tag, s_wb1_tag};
    /* verilator lint_on UNUSEDSIGNAL */

    // Input and group placement
    wire                  beat_valid;
    wire                  beat_take;
    wire                  beat_killed;
    wire [`BW_CTX_W-1:0]  beat_ctx;
    wire                  beat_first;
    wire                  beat_last;
    wire [RING_W:0]       beat_span;
    wire [5:0]            beat_off;
    wire [5:0]            beat_final;
    wire [15:0]           beat_rel_byte;
    wire [6:0]            beat_bytes;
    wire                  beat_fold;
    wire                  beat_init;
    wire                  beat_max;
    wire [TILE_W-1:0]     beat_tile;
    wire                  beat_layer_end;
    wire [1:0]            beat_ro_mode;
    wire [`BW_OFF_W-1:0]  beat_ro_ptr;
    wire [`BW_VTX_W-1:0]  beat_ro_count;
    wire [`BW_FLEN_W-1:0] beat_flen;
    wire [`BW_OFF_W-1:0]  beat_x_out;
    wire [`BW_OFF_W-1:0]  beat_product;
    wire [`BW_RING_W-1:0] beat_ring;
    wire [15:0]           beat_mult;
    wire [4:0]            beat_shift;
    wire                  beat_relu;
    wire [LANES*`BW_ACC_W-1:0] beat_data;
    wire [LANES*`BW_ACC_W-1:0] beat_bias;
    wire                  beat_float;
    wire                  beat_sub;
    wire                  beat_hidden;
    wire                  beat_half;
    wire [`BW_VOFF_W-1:0] beat_voff;
    wire [`BW_VOFF_W-1:0] beat_col;
    wire [MASK_W-1:0]     beat_mask;
    wire                  beat_iv_last;
    wire [`BW_NCTX-1:0]   intake_held;

    // Tile intake from both halves
    bw_post_intake u_intake (
        .clk            (clk),
        .rst_n          (rst_n),
        .ctx_kill       (ctx_kill),
        .s_tile_valid   (s_tile_valid),
        .s_tile_ready   (s_tile_ready),
        .s_tile_info    (s_tile_info),
        .s_tile_vertex  (s_tile_vertex),
        .s_tile_col     (s_tile_col),
        .s_tile_data    (s_tile_data),
        .s_tile_bias    (s_tile_bias),
        .s_tile_iv_last (s_tile_iv_last),
        .s_tile_pass    (s_tile_pass),
        .beat_valid     (beat_valid),
        .beat_take      (beat_take),
        .beat_killed    (beat_killed),
        .beat_ctx       (beat_ctx),
        .beat_first     (beat_first),
        .beat_last      (beat_last),
        .beat_span      (beat_span),
        .beat_off       (beat_off),
        .beat_final     (beat_final),
        .beat_rel_byte  (beat_rel_byte),
        .beat_bytes     (beat_bytes),
        .beat_fold      (beat_fold),
        .beat_init      (beat_init),
        .beat_max       (beat_max),
        .beat_tile      (beat_tile),
        .beat_layer_end (beat_layer_end),
        .beat_ro_mode   (beat_ro_mode),
        .beat_ro_ptr    (beat_ro_ptr),
        .beat_ro_count  (beat_ro_count),
        .beat_flen      (beat_flen),
        .beat_x_out     (beat_x_out),
        .beat_product   (beat_product),
        .beat_ring      (beat_ring),
        .beat_mult      (beat_mult),
        .beat_shift     (beat_shift),
        .beat_relu      (beat_relu),
        .beat_data      (beat_data),
        .beat_bias      (beat_bias),
        .beat_float     (beat_float),
        .beat_sub       (beat_sub),
        .beat_hidden    (beat_hidden),
        .beat_half      (beat_half),
        .beat_voff      (beat_voff),
        .beat_col       (beat_col),
        .beat_mask      (beat_mask),
        .beat_iv_last   (beat_iv_last),
        .held           (intake_held)
    );

    // Readout job of the layer that has just ended
    wire                  ro_armed;
    wire                  em_alloc;
    wire [RING_W:0]       em_span;
    reg                   ro_armed_reg;
    reg  [`BW_CTX_W-1:0]  ro_ctx_reg;
    reg                   ro_mean_reg;
    reg                   ro_float_reg;
    reg  [`BW_OFF_W-1:0]  ro_ptr_reg;
    reg  [`BW_FLEN_W-1:0] ro_flen_reg;
    reg  [`BW_VTX_W-1:0]  ro_count_reg;
    reg  [`BW_RING_W-1:0] ro_ring_reg;

    // The readout row has 4 * flen_out bytes; only beat counts and the last byte offset are needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire [13:0]           ro_reach    = {8'd0, ro_ptr_reg[5:0]} + {1'b0, ro_flen_reg, 2'b00} + 14'd63;
    wire [13:0]           ro_final    = {8'd0, ro_ptr_reg[5:0]} + {1'b0, ro_flen_reg, 2'b00} - 14'd1;
    /* verilator lint_on UNUSEDSIGNAL */

    assign em_span  = {3'd0, ro_reach[13:6]};
    assign ro_armed = ro_armed_reg;

    // Hidden rows wait for room in their queue, and BF16 readout folds run one at a time.
    // A beat of a killed context is dropped even while a readout row waits for space, because that
    // row may wait for another context's writes.
    wire       hw_room;
    wire       fold_stall;
    wire       beat_fits;
    wire       em_fits;
    wire       alloc_block = beat_first && !beat_hidden && !beat_killed && !beat_fits;
    wire       ro_block    = ro_armed && !beat_killed;

    assign beat_take = beat_valid && !alloc_block && !ro_block && !(beat_hidden && !hw_room) && !fold_stall;

    wire                  in_keep      = beat_take && !beat_killed;
    wire                  alloc        = in_keep && beat_first && !beat_hidden;
    wire [RING_W-1:0]     alloc_start;
    wire [GROUP_W-1:0]    alloc_slot;
    wire                  alloc_big;

    // Position of the beat within its group, kept per half because two intervals may interleave
    reg  [RING_W-1:0]     cur_start_reg [0:1];
    reg  [GROUP_W-1:0]    cur_slot_reg  [0:1];
    reg  [1:0]            cur_big_reg;

    wire [RING_W-1:0]     beat_start   = alloc ? alloc_start : cur_start_reg[beat_half];
    wire [GROUP_W-1:0]    beat_slot    = alloc ? alloc_slot : cur_slot_reg[beat_half];
    wire                  beat_in_big  = alloc ? alloc_big : cur_big_reg[beat_half];
    wire [RING_W-1:0]     beat_pos     = beat_in_big ? (beat_start + beat_rel_byte[15:6]) :
                                         {beat_start[RING_W-1], beat_start[REGION_W-1:0] + beat_rel_byte[14:6]};

    always @(posedge clk) begin
        if (alloc) begin
            cur_start_reg[beat_half] <= alloc_start;
            cur_slot_reg[beat_half]  <= alloc_slot;
            cur_big_reg[beat_half]   <= alloc_big;
        end
    end

    // Requantize all lanes, or apply the BF16 post processing to half a beat
    wire [LANES*8-1:0]  int_out;
    wire [FLANES*16-1:0] float_out;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            bw_post_lane u_lane (
                .clk   (clk),
                .sum   (beat_data[`BW_ACC_W*lane +: `BW_ACC_W]),
                .bias  (beat_bias[`BW_ACC_W*lane +: `BW_ACC_W]),
                .mult  (beat_mult),
                .shift (beat_shift),
                .relu  (beat_relu),
                .out   (int_out[8*lane +: 8])
            );
        end

        for (lane = 0; lane < FLANES; lane = lane + 1) begin : g_flane
            bw_post_flane u_flane (
                .clk  (clk),
                .sum  (beat_data[`BW_ACC_W*(lane + FLANES*beat_sub) +: `BW_ACC_W]),
                .bias (beat_bias[`BW_ACC_W*(lane + FLANES*beat_sub) +: `BW_ACC_W]),
                .relu (beat_relu),
                .out  (float_out[16*lane +: 16])
            );
        end
    endgenerate

    // Carry the placement of each beat beside the lanes
    reg                   pipe_valid_reg  [0:STAGES-1];
    reg [`BW_CTX_W-1:0]   pipe_ctx_reg    [0:STAGES-1];
    reg [RING_W-1:0]      pipe_pos_reg    [0:STAGES-1];
    reg                   pipe_big_reg    [0:STAGES-1];
    reg [5:0]             pipe_rot_reg    [0:STAGES-1];
    reg [6:0]             pipe_bytes_reg  [0:STAGES-1];
    reg [GROUP_W-1:0]     pipe_slot_reg   [0:STAGES-1];
    reg                   pipe_last_reg   [0:STAGES-1];
    reg                   pipe_done_reg   [0:STAGES-1];
    reg                   pipe_fold_reg   [0:STAGES-1];
    reg                   pipe_init_reg   [0:STAGES-1];
    reg                   pipe_max_reg    [0:STAGES-1];
    reg [TILE_W-1:0]      pipe_tile_reg   [0:STAGES-1];
    reg                   pipe_float_reg  [0:STAGES-1];
    reg                   pipe_sub_reg    [0:STAGES-1];
    reg                   pipe_hidden_reg [0:STAGES-1];
    reg                   pipe_half_reg   [0:STAGES-1];
    reg [`BW_VOFF_W-1:0]  pipe_voff_reg   [0:STAGES-1];
    reg [`BW_VOFF_W-1:0]  pipe_col_reg    [0:STAGES-1];
    reg [MASK_W-1:0]      pipe_mask_reg   [0:STAGES-1];
    reg                   pipe_ivl_reg    [0:STAGES-1];

    // Readout beats join the placement pipeline at the rotate stage
    wire                  em_inject;
    wire [`BW_CTX_W-1:0]  em_ctx;
    wire [RING_W-1:0]     em_pos;
    wire [5:0]            em_rot;
    wire [6:0]            em_bytes;
    wire [GROUP_W-1:0]    em_slot;
    wire                  em_last;
    wire [LANES*8-1:0]    em_data;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (index = 0; index < STAGES; index = index + 1) begin
                pipe_valid_reg[index] <= 1'b0;
            end
        end else begin
            pipe_valid_reg[0] <= in_keep;
            for (index = 1; index < STAGES; index = index + 1) begin
                pipe_valid_reg[index] <= pipe_valid_reg[index-1];
            end
            pipe_valid_reg[LANE_LAT] <= (pipe_valid_reg[LANE_LAT-1] && !pipe_hidden_reg[LANE_LAT-1]) || em_inject;
        end
        pipe_ctx_reg[0]    <= beat_ctx;
        pipe_pos_reg[0]    <= beat_pos;
        pipe_big_reg[0]    <= beat_in_big;
        pipe_rot_reg[0]    <= beat_rel_byte[5:0];
        pipe_bytes_reg[0]  <= beat_bytes;
        pipe_slot_reg[0]   <= beat_slot;
        pipe_last_reg[0]   <= beat_last;
        pipe_done_reg[0]   <= beat_layer_end && (beat_ro_mode == `BW_RO_NONE);
        pipe_fold_reg[0]   <= beat_fold;
        pipe_init_reg[0]   <= beat_init;
        pipe_max_reg[0]    <= beat_max;
        pipe_tile_reg[0]   <= beat_tile;
        pipe_float_reg[0]  <= beat_float;
        pipe_sub_reg[0]    <= beat_sub;
        pipe_hidden_reg[0] <= beat_hidden;
        pipe_half_reg[0]   <= beat_half;
        pipe_voff_reg[0]   <= beat_voff;
        pipe_col_reg[0]    <= beat_col;
        pipe_mask_reg[0]   <= beat_mask;
        pipe_ivl_reg[0]    <= beat_iv_last;
        for (index = 1; index < STAGES; index = index + 1) begin
            pipe_ctx_reg[index]    <= pipe_ctx_reg[index-1];
            pipe_pos_reg[index]    <= pipe_pos_reg[index-1];
            pipe_big_reg[index]    <= pipe_big_reg[index-1];
            pipe_rot_reg[index]    <= pipe_rot_reg[index-1];
            pipe_bytes_reg[index]  <= pipe_bytes_reg[index-1];
            pipe_slot_reg[index]   <= pipe_slot_reg[index-1];
            pipe_last_reg[index]   <= pipe_last_reg[index-1];
            pipe_done_reg[index]   <= pipe_done_reg[index-1];
            pipe_fold_reg[index]   <= pipe_fold_reg[index-1];
            pipe_init_reg[index]   <= pipe_init_reg[index-1];
            pipe_max_reg[index]    <= pipe_max_reg[index-1];
            pipe_tile_reg[index]   <= pipe_tile_reg[index-1];
            pipe_float_reg[index]  <= pipe_float_reg[index-1];
            pipe_sub_reg[index]    <= pipe_sub_reg[index-1];
            pipe_hidden_reg[index] <= pipe_hidden_reg[index-1];
            pipe_half_reg[index]   <= pipe_half_reg[index-1];
            pipe_voff_reg[index]   <= pipe_voff_reg[index-1];
            pipe_col_reg[index]    <= pipe_col_reg[index-1];
            pipe_mask_reg[index]   <= pipe_mask_reg[index-1];
            pipe_ivl_reg[index]    <= pipe_ivl_reg[index-1];
        end
        if (em_inject) begin
            pipe_ctx_reg[LANE_LAT]    <= em_ctx;
            pipe_slot_reg[LANE_LAT]   <= em_slot;
            pipe_last_reg[LANE_LAT]   <= em_last;
            pipe_done_reg[LANE_LAT]   <= em_last;
            pipe_hidden_reg[LANE_LAT] <= 1'b0;
        end
    end

    // Pick the finished bytes of each beat
    wire                 out_float = pipe_float_reg[LANE_LAT-1];
    wire [LANES*8-1:0]   lane_out  = out_float ? float_out : int_out;

    // Rotate finished bytes onto their byte lanes; the stage before the RAM
    wire                 out_hidden = pipe_valid_reg[LANE_LAT-1] && pipe_hidden_reg[LANE_LAT-1];
    wire [`BW_CTX_W-1:0] rot_ctx   = em_inject ? em_ctx : pipe_ctx_reg[LANE_LAT-1];
    wire                 rot_valid = ((pipe_valid_reg[LANE_LAT-1] && !pipe_hidden_reg[LANE_LAT-1]) || em_inject) &&
                                     !ctx_kill[rot_ctx];
    wire [5:0]           rot       = em_inject ? em_rot : pipe_rot_reg[LANE_LAT-1];
    wire [RING_W-1:0]    rot_pos   = em_inject ? em_pos : pipe_pos_reg[LANE_LAT-1];
    wire                 rot_big   = !em_inject && pipe_big_reg[LANE_LAT-1];
    wire [6:0]           rot_bytes = em_inject ? em_bytes : pipe_bytes_reg[LANE_LAT-1];
    wire [LANES*8-1:0]   rot_data  = em_inject ? em_data : lane_out;
    // Write the readout row once every beat of its layer has been folded
    localparam EM_IDLE  = 3'd0;
    localparam EM_WAIT  = 3'd1;
    localparam EM_ALLOC = 3'd2;
    localparam EM_EMIT  = 3'd3;
    localparam EM_DRAIN = 3'd4;
    localparam EM_LAT   = 6;

    reg  [2:0]          em_state_reg;
    reg  [5:0]          em_wait_reg;
    reg  [RING_W-1:0]   em_start_reg;
    reg  [GROUP_W-1:0]  em_slot_reg;
    reg  [TILE_W-1:0]   em_tile_reg;
    reg  [1:0]          em_quarter_reg;
    reg  [12:0]         em_left_reg;
    reg  [EM_LAT-1:0]   em_valid_reg;
    reg  [RING_W-1:0]   em_pos_reg   [0:EM_LAT-1];
    reg  [5:0]          em_rot_reg   [0:EM_LAT-1];
    reg  [6:0]          em_bytes_reg [0:EM_LAT-1];
    reg  [EM_LAT-1:0]   em_last_reg;
    wire [32:0]         ro_recip;
    wire [31:0]         ro_frecip;
    reg                 lanes_busy;
    wire                fold_busy;
    wire                emit_out_valid;

    wire em_killed = ctx_kill[ro_ctx_reg];
    wire em_issue  = (em_state_reg == EM_EMIT) && !em_killed;
    wire em_final  = em_left_reg <= `BW_TILE_OUT;

    assign em_alloc  = (em_state_reg == EM_ALLOC) && !em_killed && em_fits;
    assign em_inject = emit_out_valid;
    assign em_ctx    = ro_ctx_reg;
    assign em_pos    = em_pos_reg[EM_LAT-1];
    assign em_rot    = em_rot_reg[EM_LAT-1];
    assign em_bytes  = em_bytes_reg[EM_LAT-1];
    assign em_slot   = em_slot_reg;
    assign em_last   = em_last_reg[EM_LAT-1];

    // Hold back readout beats that would overlap a BF16 fold
    reg fold_in_pipe;
    reg float_in_pipe;

    always @* begin
        fold_in_pipe  = 1'b0;
        float_in_pipe = 1'b0;
        for (index = 0; index < LANE_LAT; index = index + 1) begin
            if (pipe_valid_reg[index] && pipe_fold_reg[index]) begin
                fold_in_pipe = 1'b1;
                if (pipe_float_reg[index]) begin
                    float_in_pipe = 1'b1;
                end
            end
        end
    end

    assign fold_stall = beat_fold && !beat_killed &&
                        (float_in_pipe || (fold_busy && beat_float) || (fold_in_pipe && beat_float));

    // Fold outputs into the readout rows
    bw_post_readout u_readout (
        .clk            (clk),
        .rst_n          (rst_n),
        .fold_valid     (pipe_valid_reg[LANE_LAT-1] && pipe_fold_reg[LANE_LAT-1] &&
                         !ctx_kill[pipe_ctx_reg[LANE_LAT-1]]),
        .fold_ctx       (pipe_ctx_reg[LANE_LAT-1]),
        .fold_tile      (pipe_tile_reg[LANE_LAT-1]),
        .fold_init      (pipe_init_reg[LANE_LAT-1]),
        .fold_max       (pipe_max_reg[LANE_LAT-1]),
        .fold_float     (out_float),
        .fold_sub       (pipe_sub_reg[LANE_LAT-1]),
        .fold_data      (lane_out),
        .fold_busy      (fold_busy),
        .emit_valid     (em_issue),
        .emit_ctx       (ro_ctx_reg),
        .emit_tile      (em_tile_reg),
        .emit_quarter   (em_quarter_reg),
        .emit_mean      (ro_mean_reg),
        .emit_float     (ro_float_reg),
        .emit_recip     (ro_recip),
        .emit_frecip    (ro_frecip),
        .emit_out_valid (emit_out_valid),
        .emit_out_data  (em_data)
    );

    bw_comb_recip u_recip (
        .clk   (clk),
        .count (ro_count_reg),
        .recip (ro_recip)
    );

    bw_comb_frecip u_frecip (
        .clk   (clk),
        .count (ro_count_reg),
        .recip (ro_frecip)
    );

    always @* begin
        lanes_busy = fold_busy;
        for (index = 0; index < STAGES; index = index + 1) begin
            lanes_busy = lanes_busy || pipe_valid_reg[index];
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            em_state_reg <= EM_IDLE;
            ro_armed_reg <= 1'b0;
        end else begin
            case (em_state_reg)
                EM_IDLE: begin
                    if (in_keep && beat_layer_end && (beat_ro_mode != `BW_RO_NONE)) begin
                        ro_armed_reg <= 1'b1;
                        em_state_reg <= EM_WAIT;
                    end
                end
                EM_WAIT: begin
                    if (em_killed) begin
                        ro_armed_reg <= 1'b0;
                        em_state_reg <= EM_IDLE;
                    end else if ((em_wait_reg == 6'd40) && !lanes_busy) begin
                        em_state_reg <= EM_ALLOC;
                    end
                end
                EM_ALLOC: begin
                    if (em_killed) begin
                        ro_armed_reg <= 1'b0;
                        em_state_reg <= EM_IDLE;
                    end else if (em_alloc) begin
                        em_state_reg <= EM_EMIT;
                    end
                end
                EM_EMIT: begin
                    if (em_killed || em_final) begin
                        em_state_reg <= EM_DRAIN;
                    end
                end
                EM_DRAIN: begin
                    if ((em_valid_reg == {EM_LAT{1'b0}}) && !emit_out_valid) begin
                        ro_armed_reg <= 1'b0;
                        em_state_reg <= EM_IDLE;
                    end
                end
                default: begin
                    em_state_reg <= EM_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if ((em_state_reg == EM_IDLE) && in_keep && beat_layer_end) begin
            ro_ctx_reg   <= beat_ctx;
            ro_mean_reg  <= (beat_ro_mode == `BW_RO_MEAN);
            ro_float_reg <= beat_float;
            ro_ptr_reg   <= beat_ro_ptr;
            ro_flen_reg  <= beat_flen;
            ro_count_reg <= beat_ro_count;
            ro_ring_reg  <= beat_ring;
        end
        if (em_state_reg == EM_WAIT) begin
            em_wait_reg <= (em_wait_reg == 6'd40) ? em_wait_reg : em_wait_reg + 1'b1;
        end else begin
            em_wait_reg <= 6'd0;
        end
        if (em_alloc) begin
            em_start_reg   <= alloc_start;
            em_slot_reg    <= alloc_slot;
            em_tile_reg    <= {TILE_W{1'b0}};
            em_quarter_reg <= 2'd0;
            em_left_reg    <= {ro_flen_reg, 2'b00};
        end else if (em_issue) begin
            em_quarter_reg <= em_quarter_reg + 1'b1;
            if (em_quarter_reg == 2'd3) begin
                em_tile_reg <= em_tile_reg + 1'b1;
            end
            em_left_reg <= em_left_reg - {6'd0, TILE_BYTES};
        end
    end

    // Place each readout beat like a row beat of the same group, at byte ptr + BW_TILE_OUT * beat of the row
    // Only the beat and byte within the region are needed
    /* verilator lint_off UNUSEDSIGNAL */
    wire [15:0] em_rel = {{(14-TILE_W-COL_W){1'b0}}, em_tile_reg, em_quarter_reg, {COL_W{1'b0}}} + {10'd0, ro_ptr_reg[5:0]};
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (!rst_n) begin
            em_valid_reg <= {EM_LAT{1'b0}};
        end else begin
            em_valid_reg <= {em_valid_reg[EM_LAT-2:0], em_issue};
        end
        em_pos_reg[0]   <= {em_start_reg[RING_W-1], em_start_reg[REGION_W-1:0] + em_rel[REGION_W+5:6]};
        em_rot_reg[0]   <= em_rel[5:0];
        em_bytes_reg[0] <= em_final ? em_left_reg[6:0] : TILE_BYTES;
        em_last_reg     <= {em_last_reg[EM_LAT-2:0], em_final};
        for (index = 1; index < EM_LAT; index = index + 1) begin
            em_pos_reg[index]   <= em_pos_reg[index-1];
            em_rot_reg[index]   <= em_rot_reg[index-1];
            em_bytes_reg[index] <= em_bytes_reg[index-1];
        end
    end

    // Mark a group complete when its last beat is stored
    wire               store_valid = pipe_valid_reg[STAGES-1] && !ctx_kill[pipe_ctx_reg[STAGES-1]];
    wire               store_last  = store_valid && pipe_last_reg[STAGES-1];
    wire [GROUP_W-1:0] store_slot  = pipe_slot_reg[STAGES-1];

    // Collect groups in the output buffer and write them out
    wire [`BW_NCTX-1:0] buffer_held;
    wire [`BW_NCTX-1:0] quiet;

    bw_post_buffer u_buffer (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctx_kill        (ctx_kill),
        .wr_debt         (wr_debt),
        .beat_half       (beat_half),
        .beat_ctx        (beat_ctx),
        .beat_span       (beat_span),
        .beat_fits       (beat_fits),
        .beat_alloc      (alloc),
        .beat_group_end  (in_keep && !beat_hidden && beat_last),
        .beat_product    (beat_product),
        .beat_x_out      (beat_x_out),
        .beat_off        (beat_off),
        .beat_final      (beat_final),
        .beat_ring       (beat_ring),
        .em_ctx          (ro_ctx_reg),
        .em_span         (em_span),
        .em_fits         (em_fits),
        .em_alloc        (em_alloc),
        .em_ptr          (ro_ptr_reg),
        .em_end          (ro_final[5:0]),
        .em_ring         (ro_ring_reg),
        .alloc_start     (alloc_start),
        .alloc_slot      (alloc_slot),
        .alloc_big       (alloc_big),
        .rot_valid       (rot_valid),
        .rot             (rot),
        .rot_pos         (rot_pos),
        .rot_big         (rot_big),
        .rot_bytes       (rot_bytes),
        .rot_data        (rot_data),
        .store_last      (store_last),
        .store_slot      (store_slot),
        .store_done      (pipe_done_reg[STAGES-1]),
        .m_wr_valid      (m_wr_valid),
        .m_wr_ready      (m_wr_ready),
        .m_wr_ctx        (m_wr_ctx),
        .m_wr_offset     (m_wr_offset),
        .m_wr_len        (m_wr_len),
        .m_wr_tag        (m_wr_tag),
        .m_wd_valid      (m_wd_valid),
        .m_wd_ready      (m_wd_ready),
        .m_wd_data       (m_wd_data),
        .m_wd_strb       (m_wd_strb),
        .m_wd_last       (m_wd_last),
        .s_wb0_valid     (s_wb0_valid),
        .s_wb0_ctx       (s_wb0_ctx),
        .s_wb0_err       (s_wb0_err),
        .s_wb1_valid     (s_wb1_valid),
        .s_wb1_ctx       (s_wb1_ctx),
        .s_wb1_err       (s_wb1_err),
        .m_done_valid    (m_done_valid),
        .m_done_ctx      (m_done_ctx),
        .m_done_ring_idx (m_done_ring_idx),
        .held            (buffer_held),
        .quiet           (quiet)
    );

    // Queue hidden rows for bw_pipe
    reg  [2:0]          hidden_in_pipe;
    wire [`BW_NCTX-1:0] hidden_held;

    always @* begin
        hidden_in_pipe = 3'd0;
        for (index = 0; index < LANE_LAT; index = index + 1) begin
            hidden_in_pipe = hidden_in_pipe + {2'd0, pipe_valid_reg[index] && pipe_hidden_reg[index]};
        end
    end

    bw_post_hidden #(
        .DEPTH (HW_DEPTH)
    ) u_hidden (
        .clk           (clk),
        .rst_n         (rst_n),
        .ctx_kill      (ctx_kill),
        .in_lanes      (hidden_in_pipe),
        .room          (hw_room),
        .push          (out_hidden && !ctx_kill[pipe_ctx_reg[LANE_LAT-1]]),
        .push_half     (pipe_half_reg[LANE_LAT-1]),
        .push_ctx      (pipe_ctx_reg[LANE_LAT-1]),
        .push_vertex   (pipe_voff_reg[LANE_LAT-1]),
        .push_first    (pipe_col_reg[LANE_LAT-1]),
        .push_mask     (pipe_mask_reg[LANE_LAT-1]),
        .push_last     (pipe_ivl_reg[LANE_LAT-1]),
        .push_float    (out_float),
        .push_bytes    (lane_out),
        .m_hw_valid    (m_hw_valid),
        .m_hw_ready    (m_hw_ready),
        .m_hw_half     (m_hw_half),
        .m_hw_ctx      (m_hw_ctx),
        .m_hw_vertex   (m_hw_vertex),
        .m_hw_first    (m_hw_first),
        .m_hw_mask     (m_hw_mask),
        .m_hw_data     (m_hw_data),
        .m_hdone_valid (m_hdone_valid),
        .m_hdone_half  (m_hdone_half),
        .held          (hidden_held)
    );

    // Idle when nothing of a context is queued, stored, in flight or waiting
    reg [`BW_NCTX-1:0] idle_reg;
    reg [`BW_NCTX-1:0] held;

    always @* begin
        held = {`BW_NCTX{1'b0}};
        for (index = 0; index < STAGES; index = index + 1) begin
            if (pipe_valid_reg[index]) begin
                held[pipe_ctx_reg[index]] = 1'b1;
            end
        end
        held = held | intake_held | hidden_held | buffer_held;
        if (ro_armed) begin
            held[ro_ctx_reg] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            idle_reg <= {`BW_NCTX{1'b1}};
        end else begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                idle_reg[index] <= !held[index] && quiet[index];
            end
        end
    end

    assign idle = idle_reg;

endmodule
