// Post-processing and output unit
`include "bw_defs.vh"

module bw_post (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX-1:0]                    wr_debt,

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
    output wire [3:0]                             m_hw_mask,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      m_hw_data,
    output wire                                   m_hdone_valid,
    output wire                                   m_hdone_half,

    // Layer completions to bw_host and bw_cmd
    output wire                                   m_done_valid,
    output wire [`BW_CTX_W-1:0]                   m_done_ctx,
    output wire [`BW_RING_W-1:0]                  m_done_ring_idx,

    output wire [`BW_NCTX-1:0]                    idle
);

    localparam LANES     = `BW_TILE_OUT;
    localparam FLANES    = `BW_TILE_OUT / 2;
    localparam RING_W    = 10;
    localparam REGION    = 512;
    localparam REGION_W  = 9;
    localparam GROUPS    = 16;
    localparam GROUP_W   = 4;
    localparam RECORD_W  = 3;
    localparam LANE_LAT  = 5;
    localparam STAGES    = LANE_LAT + 1;
    localparam HW_DEPTH  = 8;

    integer index;
    genvar  lane;
    genvar  region;

    // Tags and error responses are not needed here; bw_rob faults the context on an error
    /* verilator lint_off UNUSEDSIGNAL */
    wire unused_ack = ^{s_wb0_tag, s_wb0_err, s_wb1_tag, s_wb1_err};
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
    wire [3:0]            beat_tile;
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
    wire [3:0]            beat_mask;
    wire                  beat_iv_last;

    bw_post_front u_front (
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
        .beat_iv_last   (beat_iv_last)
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

    // Region rings, group record queues and owners
    reg  [REGION_W-1:0]   alloc_ptr_reg [0:1];
    reg  [RING_W:0]       used_reg      [0:1];
    reg  [RECORD_W:0]     tail_reg      [0:1];
    reg  [RECORD_W:0]     head_reg      [0:1];
    reg  [`BW_CTX_W-1:0]  owner_reg     [0:1];
    reg                   big_reg;

    // Group of each half that still waits for beats
    reg  [1:0]            open_reg;
    reg  [1:0]            open_region_reg;
    reg  [`BW_CTX_W-1:0]  open_ctx_reg  [0:1];

    wire [1:0]            region_empty;
    wire [1:0]            region_full;
    wire [RING_W:0]       region_free   [0:1];
    wire [1:0]            open_other;
    wire [1:0]            open_any;

    generate
        for (region = 0; region < 2; region = region + 1) begin : g_region_state
            wire [RECORD_W:0] held_records = tail_reg[region] - head_reg[region];

            assign region_empty[region] = (held_records == {(RECORD_W+1){1'b0}}) && !(region == 1 && big_reg);
            assign region_full[region]  = held_records[RECORD_W];
            assign region_free[region]  = REGION[RING_W:0] - used_reg[region];
            assign open_other[region]   = open_reg[!beat_half] && (open_region_reg[!beat_half] == region[0]);
            assign open_any[region]     = (open_reg[0] && (open_region_reg[0] == region[0])) ||
                                          (open_reg[1] && (open_region_reg[1] == region[0]));
        end
    endgenerate

    // Choose a region: the one the context already holds, else an empty one
    wire [1:0] beat_own = {!region_empty[1] && (owner_reg[1] == beat_ctx) && !open_other[1],
                           !region_empty[0] && (owner_reg[0] == beat_ctx) && !open_other[0]};
    wire [1:0] em_own   = {!region_empty[1] && (owner_reg[1] == ro_ctx_reg) && !open_any[1],
                           !region_empty[0] && (owner_reg[0] == ro_ctx_reg) && !open_any[0]};

    reg        beat_has_region;
    reg        beat_region;
    reg        em_has_region;
    reg        em_region;

    always @* begin
        beat_has_region = 1'b1;
        beat_region     = beat_half;
        if (beat_own[beat_half]) begin
            beat_region = beat_half;
        end else if (beat_own[!beat_half]) begin
            beat_region = !beat_half;
        end else if (region_empty[beat_half]) begin
            beat_region = beat_half;
        end else if (region_empty[!beat_half]) begin
            beat_region = !beat_half;
        end else begin
            beat_has_region = 1'b0;
        end
        em_has_region = 1'b1;
        em_region     = 1'b0;
        if (em_own[0]) begin
            em_region = 1'b0;
        end else if (em_own[1]) begin
            em_region = 1'b1;
        end else if (region_empty[0]) begin
            em_region = 1'b0;
        end else if (region_empty[1]) begin
            em_region = 1'b1;
        end else begin
            em_has_region = 1'b0;
        end
    end

    // A group over one region takes both, once both are empty
    wire beat_big  = beat_span > REGION[RING_W:0];
    wire beat_fits = !big_reg && (beat_big ? (region_empty == 2'b11) :
                                  (beat_has_region && !region_full[beat_region] &&
                                   (region_free[beat_region] >= beat_span)));
    wire em_fits   = !big_reg && em_has_region && !region_full[em_region] && (region_free[em_region] >= em_span);

    // Hidden rows wait for room in their queue, and BF16 readout folds run one at a time
    wire       hw_room;
    wire       fold_stall;
    wire       alloc_block = beat_first && !beat_hidden && !beat_killed && !beat_fits;

    assign beat_take = beat_valid && !alloc_block && !ro_armed && !(beat_hidden && !hw_room) && !fold_stall;

    wire                  in_keep      = beat_take && !beat_killed;
    wire                  alloc        = in_keep && beat_first && !beat_hidden;
    wire                  alloc_any    = alloc || em_alloc;
    wire                  alloc_region = em_alloc ? em_region : (!beat_big && beat_region);
    wire                  alloc_big    = !em_alloc && beat_big;
    wire [RING_W:0]       alloc_span   = em_alloc ? em_span : beat_span;
    wire [GROUP_W-1:0]    alloc_slot   = {alloc_region, tail_reg[alloc_region][RECORD_W-1:0]};
    wire [RING_W-1:0]     alloc_start  = alloc_big ? {RING_W{1'b0}} : {alloc_region, alloc_ptr_reg[alloc_region]};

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
    reg [3:0]             pipe_tile_reg   [0:STAGES-1];
    reg                   pipe_float_reg  [0:STAGES-1];
    reg                   pipe_sub_reg    [0:STAGES-1];
    reg                   pipe_hidden_reg [0:STAGES-1];
    reg                   pipe_half_reg   [0:STAGES-1];
    reg [`BW_VOFF_W-1:0]  pipe_voff_reg   [0:STAGES-1];
    reg [`BW_VOFF_W-1:0]  pipe_col_reg    [0:STAGES-1];
    reg [3:0]             pipe_mask_reg   [0:STAGES-1];
    reg                   pipe_ivl_reg    [0:STAGES-1];

    // Readout beats join the placement pipeline at the rotate stage
    wire                  em_inject;
    wire [`BW_CTX_W-1:0]  em_ctx;
    wire [RING_W-1:0]     em_pos;
    wire [5:0]            em_rot;
    wire [6:0]            em_bytes;
    wire [GROUP_W-1:0]    em_slot;
    wire                  em_last;
    wire [`BW_DATA_W-1:0] em_data;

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
    wire [RING_W-1:0]    rot_next  = rot_big ? rot_pos + 1'b1 :
                                     {rot_pos[RING_W-1], rot_pos[REGION_W-1:0] + 1'b1};
    wire [6:0]           rot_bytes = em_inject ? em_bytes : pipe_bytes_reg[LANE_LAT-1];
    wire [LANES*8-1:0]   rot_data  = em_inject ? em_data : lane_out;

    reg  [LANES-1:0]     bank_we_reg;
    reg  [RING_W-1:0]    bank_addr_reg [0:LANES-1];
    reg  [7:0]           bank_data_reg [0:LANES-1];

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_rotate
            wire [5:0] element = lane[5:0] - rot;

            always @(posedge clk) begin
                if (!rst_n) begin
                    bank_we_reg[lane] <= 1'b0;
                end else begin
                    bank_we_reg[lane] <= rot_valid && ({1'b0, element} < rot_bytes);
                end
                // The top lane never wraps into the next beat
                /* verilator lint_off CMPCONST */
                bank_addr_reg[lane] <= (lane[5:0] < rot) ? rot_next : rot_pos;
                /* verilator lint_on CMPCONST */
                bank_data_reg[lane] <= rot_data[8*element +: 8];
            end
        end
    endgenerate

    // Write the readout row once every beat of its layer has been folded
    localparam EM_IDLE  = 3'd0;
    localparam EM_WAIT  = 3'd1;
    localparam EM_ALLOC = 3'd2;
    localparam EM_EMIT  = 3'd3;
    localparam EM_DRAIN = 3'd4;
    localparam EM_LAT   = 5;

    reg  [2:0]          em_state_reg;
    reg  [5:0]          em_wait_reg;
    reg  [RING_W-1:0]   em_start_reg;
    reg  [GROUP_W-1:0]  em_slot_reg;
    reg  [3:0]          em_tile_reg;
    reg  [1:0]          em_quarter_reg;
    reg  [12:0]         em_left_reg;
    reg  [EM_LAT-1:0]   em_valid_reg;
    reg  [RING_W-1:0]   em_pos_reg   [0:EM_LAT-1];
    reg  [6:0]          em_bytes_reg [0:EM_LAT-1];
    reg  [EM_LAT-1:0]   em_last_reg;
    wire [32:0]         ro_recip;
    wire [31:0]         ro_frecip;
    reg                 lanes_busy;
    wire                fold_busy;
    wire                emit_out_valid;

    wire em_killed = ctx_kill[ro_ctx_reg];
    wire em_issue  = (em_state_reg == EM_EMIT) && !em_killed;
    wire em_final  = em_left_reg <= 13'd64;

    assign em_alloc  = (em_state_reg == EM_ALLOC) && !em_killed && em_fits;
    assign em_inject = emit_out_valid;
    assign em_ctx    = ro_ctx_reg;
    assign em_pos    = em_pos_reg[EM_LAT-1];
    assign em_rot    = ro_ptr_reg[5:0];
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
            em_tile_reg    <= 4'd0;
            em_quarter_reg <= 2'd0;
            em_left_reg    <= {ro_flen_reg, 2'b00};
        end else if (em_issue) begin
            em_quarter_reg <= em_quarter_reg + 1'b1;
            if (em_quarter_reg == 2'd3) begin
                em_tile_reg <= em_tile_reg + 1'b1;
            end
            em_left_reg <= em_left_reg - 13'd64;
        end
    end

    // Place each readout beat like a row beat of the same group
    always @(posedge clk) begin
        if (!rst_n) begin
            em_valid_reg <= {EM_LAT{1'b0}};
        end else begin
            em_valid_reg <= {em_valid_reg[EM_LAT-2:0], em_issue};
        end
        em_pos_reg[0]   <= {em_start_reg[RING_W-1], em_start_reg[REGION_W-1:0] + {3'd0, em_tile_reg, em_quarter_reg}};
        em_bytes_reg[0] <= em_final ? em_left_reg[6:0] : 7'd64;
        em_last_reg     <= {em_last_reg[EM_LAT-2:0], em_final};
        for (index = 1; index < EM_LAT; index = index + 1) begin
            em_pos_reg[index]   <= em_pos_reg[index-1];
            em_bytes_reg[index] <= em_bytes_reg[index-1];
        end
    end

    // Mark a group complete when its last beat is stored
    wire               store_valid = pipe_valid_reg[STAGES-1] && !ctx_kill[pipe_ctx_reg[STAGES-1]];
    wire               store_last  = store_valid && pipe_last_reg[STAGES-1];
    wire [GROUP_W-1:0] store_slot  = pipe_slot_reg[STAGES-1];

    // Group records, written in the cycle after allocation once the base address is known
    reg  [`BW_CTX_W-1:0]  group_ctx_reg   [0:GROUPS-1];
    reg  [`BW_OFF_W-7:0]  group_beat_reg  [0:GROUPS-1];
    reg  [RING_W:0]       group_span_reg  [0:GROUPS-1];
    reg  [RING_W-1:0]     group_start_reg [0:GROUPS-1];
    reg                   group_big_reg   [0:GROUPS-1];
    reg  [5:0]            group_off_reg   [0:GROUPS-1];
    reg  [5:0]            group_end_reg   [0:GROUPS-1];
    reg                   group_done_reg  [0:GROUPS-1];
    reg  [`BW_RING_W-1:0] group_ring_reg  [0:GROUPS-1];
    reg  [GROUPS-1:0]     group_complete_reg;
    reg  [GROUPS-1:0]     group_live_reg;

    reg                   rec_valid_reg;
    reg  [GROUP_W-1:0]    rec_slot_reg;
    reg  [`BW_CTX_W-1:0]  rec_ctx_reg;
    reg  [`BW_OFF_W-1:0]  rec_product_reg;
    reg  [`BW_OFF_W-1:0]  rec_x_out_reg;
    reg  [RING_W:0]       rec_span_reg;
    reg  [RING_W-1:0]     rec_start_reg;
    reg                   rec_big_reg;
    reg  [5:0]            rec_off_reg;
    reg  [5:0]            rec_end_reg;
    reg  [`BW_RING_W-1:0] rec_ring_reg;

    // Bursts start on whole beats
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_OFF_W-1:0]  rec_base = rec_x_out_reg + rec_product_reg;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (!rst_n) begin
            rec_valid_reg <= 1'b0;
        end else begin
            rec_valid_reg <= alloc_any;
        end
        rec_slot_reg  <= alloc_slot;
        rec_start_reg <= alloc_start;
        rec_big_reg   <= alloc_big;
        rec_span_reg  <= alloc_span;
        if (em_alloc) begin
            rec_ctx_reg     <= ro_ctx_reg;
            rec_product_reg <= {`BW_OFF_W{1'b0}};
            rec_x_out_reg   <= ro_ptr_reg;
            rec_off_reg     <= ro_ptr_reg[5:0];
            rec_end_reg     <= ro_final[5:0];
            rec_ring_reg    <= ro_ring_reg;
        end else begin
            rec_ctx_reg     <= beat_ctx;
            rec_product_reg <= beat_product;
            rec_x_out_reg   <= beat_x_out;
            rec_off_reg     <= beat_off;
            rec_end_reg     <= beat_final;
            rec_ring_reg    <= beat_ring;
        end
    end

    always @(posedge clk) begin
        if (rec_valid_reg) begin
            group_ctx_reg[rec_slot_reg]   <= rec_ctx_reg;
            group_beat_reg[rec_slot_reg]  <= rec_base[`BW_OFF_W-1:6];
            group_span_reg[rec_slot_reg]  <= rec_span_reg;
            group_start_reg[rec_slot_reg] <= rec_start_reg;
            group_big_reg[rec_slot_reg]   <= rec_big_reg;
            group_off_reg[rec_slot_reg]   <= rec_off_reg;
            group_end_reg[rec_slot_reg]   <= rec_end_reg;
            group_ring_reg[rec_slot_reg]  <= rec_ring_reg;
            group_done_reg[rec_slot_reg]  <= 1'b0;
        end
        if (store_last) begin
            group_done_reg[store_slot] <= pipe_done_reg[STAGES-1];
        end
    end

    // Flush complete groups in bursts, each region from its own cursor
    localparam FLUSH_IDLE  = 2'd0;
    localparam FLUSH_ADDR  = 2'd1;
    localparam FLUSH_DATA  = 2'd2;

    reg  [1:0]            flush_state_reg;
    reg                   flush_region_reg;
    reg                   flush_turn_reg;
    reg  [1:0]            cursor_live_reg;
    reg  [`BW_OFF_W-7:0]  cursor_beat_reg  [0:1];
    reg  [RING_W:0]       cursor_left_reg  [0:1];
    reg  [RING_W-1:0]     cursor_pos_reg   [0:1];
    reg  [1:0]            cursor_first_reg;
    reg  [4:0]            burst_left_reg;

    wire [GROUP_W-1:0]    head_slot   [0:1];
    wire [`BW_CTX_W-1:0]  head_ctx    [0:1];
    wire [1:0]            head_drop;
    wire [1:0]            head_ready;

    generate
        for (region = 0; region < 2; region = region + 1) begin : g_region_head
            wire rec_pending = rec_valid_reg && (rec_slot_reg == head_slot[region]);
            wire valid       = (head_reg[region] != tail_reg[region]) && !rec_pending;

            assign head_slot[region]  = {region[0], head_reg[region][RECORD_W-1:0]};
            assign head_ctx[region]   = group_ctx_reg[head_slot[region]];
            assign head_drop[region]  = valid && ctx_kill[head_ctx[region]];
            assign head_ready[region] = valid && !ctx_kill[head_ctx[region]] &&
                                        group_complete_reg[head_slot[region]] && !wr_debt[head_ctx[region]];
        end
    endgenerate

    // Drop a killed head first, then take turns between ready regions
    wire                  idle_state  = flush_state_reg == FLUSH_IDLE;
    wire                  drop_any    = idle_state && (head_drop != 2'b00);
    wire                  drop_region = !head_drop[0];
    wire                  start_any   = idle_state && !drop_any && (head_ready != 2'b00);
    wire                  start_region = head_ready[!flush_turn_reg] ? !flush_turn_reg : flush_turn_reg;

    wire                  sel         = flush_region_reg;
    wire [GROUP_W-1:0]    sel_slot    = head_slot[sel];
    wire [`BW_CTX_W-1:0]  sel_ctx     = head_ctx[sel];
    wire                  sel_killed  = ctx_kill[sel_ctx];
    wire [`BW_OFF_W-7:0]  sel_beat    = cursor_beat_reg[sel];
    wire [RING_W:0]       sel_left    = cursor_left_reg[sel];
    wire [4:0]            to_boundary = 5'd16 - {1'b0, sel_beat[3:0]};
    wire [4:0]            burst_beats = (sel_left < {6'd0, to_boundary}) ? sel_left[4:0] : to_boundary;

    wire                  wd_space;
    wire                  data_read   = (flush_state_reg == FLUSH_DATA) && wd_space;
    wire                  group_end   = data_read && (sel_left == 11'd1);

    assign m_wr_valid  = rst_n && (flush_state_reg == FLUSH_ADDR);
    assign m_wr_ctx    = sel_ctx;
    assign m_wr_offset = {sel_beat, 6'd0};
    assign m_wr_len    = burst_beats[3:0] - 4'd1;
    assign m_wr_tag    = {{(`BW_TAG_W - `BW_CTX_W){1'b0}}, sel_ctx};

    always @(posedge clk) begin
        if (!rst_n) begin
            flush_state_reg  <= FLUSH_IDLE;
            flush_region_reg <= 1'b0;
            flush_turn_reg   <= 1'b0;
        end else begin
            case (flush_state_reg)
                FLUSH_IDLE: begin
                    if (start_any) begin
                        flush_state_reg  <= FLUSH_ADDR;
                        flush_region_reg <= start_region;
                        flush_turn_reg   <= start_region;
                    end
                end
                // A request taken in the cycle of a kill still owes its data beats
                FLUSH_ADDR: begin
                    if (m_wr_ready) begin
                        flush_state_reg <= FLUSH_DATA;
                    end else if (sel_killed) begin
                        flush_state_reg <= FLUSH_IDLE;
                    end
                end
                FLUSH_DATA: begin
                    if (data_read && (burst_left_reg == 5'd1)) begin
                        flush_state_reg <= FLUSH_IDLE;
                    end
                end
                default: begin
                    flush_state_reg <= FLUSH_IDLE;
                end
            endcase
        end
    end

    // Release ring space and group records
    wire               retire        = group_end || drop_any;
    wire               retire_region = group_end ? sel : drop_region;
    wire [GROUP_W-1:0] retire_slot   = head_slot[retire_region];

    always @(posedge clk) begin
        if (!rst_n) begin
            cursor_live_reg <= 2'b00;
        end else begin
            if (start_any && !cursor_live_reg[start_region]) begin
                cursor_live_reg[start_region] <= 1'b1;
            end
            if (retire) begin
                cursor_live_reg[retire_region] <= 1'b0;
            end
        end
        if (start_any && !cursor_live_reg[start_region]) begin
            cursor_beat_reg[start_region]  <= group_beat_reg[head_slot[start_region]];
            cursor_left_reg[start_region]  <= group_span_reg[head_slot[start_region]];
            cursor_pos_reg[start_region]   <= group_start_reg[head_slot[start_region]];
            cursor_first_reg[start_region] <= 1'b1;
        end else if (data_read) begin
            cursor_beat_reg[sel]  <= sel_beat + 1'b1;
            cursor_left_reg[sel]  <= sel_left - 1'b1;
            cursor_pos_reg[sel]   <= group_big_reg[sel_slot] ? cursor_pos_reg[sel] + 1'b1 :
                                     {cursor_pos_reg[sel][RING_W-1], cursor_pos_reg[sel][REGION_W-1:0] + 1'b1};
            cursor_first_reg[sel] <= 1'b0;
        end
        if ((flush_state_reg == FLUSH_ADDR) && m_wr_ready) begin
            burst_left_reg <= burst_beats;
        end else if (data_read) begin
            burst_left_reg <= burst_left_reg - 1'b1;
        end
    end

    // Allocate and free ring space, records and the open group of each half
    integer r;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (r = 0; r < 2; r = r + 1) begin
                alloc_ptr_reg[r] <= {REGION_W{1'b0}};
                used_reg[r]      <= {(RING_W+1){1'b0}};
                tail_reg[r]      <= {(RECORD_W+1){1'b0}};
                head_reg[r]      <= {(RECORD_W+1){1'b0}};
            end
            big_reg            <= 1'b0;
            open_reg           <= 2'b00;
            group_complete_reg <= {GROUPS{1'b0}};
            group_live_reg     <= {GROUPS{1'b0}};
        end else begin
            for (r = 0; r < 2; r = r + 1) begin
                used_reg[r] <= used_reg[r] +
                               ((alloc_any && (alloc_region == r[0])) ? alloc_span : {(RING_W+1){1'b0}}) -
                               ((retire && (retire_region == r[0])) ? group_span_reg[retire_slot] : {(RING_W+1){1'b0}});
                if (retire && (retire_region == r[0])) begin
                    head_reg[r] <= head_reg[r] + 1'b1;
                end
                if (ctx_kill[open_ctx_reg[r]]) begin
                    open_reg[r] <= 1'b0;
                end
            end
            if (retire) begin
                group_live_reg[retire_slot] <= 1'b0;
                if (group_big_reg[retire_slot]) begin
                    big_reg <= 1'b0;
                end
            end
            if (alloc_any) begin
                alloc_ptr_reg[alloc_region] <= alloc_ptr_reg[alloc_region] + alloc_span[REGION_W-1:0];
                tail_reg[alloc_region]      <= tail_reg[alloc_region] + 1'b1;
                group_complete_reg[alloc_slot] <= 1'b0;
                group_live_reg[alloc_slot]     <= 1'b1;
                if (alloc_big) begin
                    big_reg <= 1'b1;
                end
            end
            if (alloc) begin
                open_reg[beat_half] <= 1'b1;
            end
            if (in_keep && !beat_hidden && beat_last) begin
                open_reg[beat_half] <= 1'b0;
            end
            if (store_last) begin
                group_complete_reg[store_slot] <= 1'b1;
            end
        end
        if (alloc_any) begin
            owner_reg[alloc_region] <= em_alloc ? ro_ctx_reg : beat_ctx;
        end
        if (alloc) begin
            open_region_reg[beat_half] <= alloc_region;
            open_ctx_reg[beat_half]    <= beat_ctx;
        end
    end

    // Read beats from the buffer and add strobes
    wire [LANES*8-1:0] ring_data;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank
            bw_ram_1r1w #(
                .WIDTH (8),
                .DEPTH (1 << RING_W)
            ) u_bank (
                .clk   (clk),
                .re    (data_read),
                .raddr (cursor_pos_reg[sel]),
                .rdata (ring_data[8*lane +: 8]),
                .we    (bank_we_reg[lane]),
                .waddr (bank_addr_reg[lane]),
                .wdata (bank_data_reg[lane])
            );
        end
    endgenerate

    wire [`BW_STRB_W-1:0] strobe_from = {`BW_STRB_W{1'b1}} << group_off_reg[sel_slot];
    wire [`BW_STRB_W-1:0] strobe_upto = {`BW_STRB_W{1'b1}} >> (6'd63 - group_end_reg[sel_slot]);
    wire [`BW_STRB_W-1:0] strobe      = (cursor_first_reg[sel] ? strobe_from : {`BW_STRB_W{1'b1}}) &
                                        ((sel_left == 11'd1) ? strobe_upto : {`BW_STRB_W{1'b1}});

    reg                   read_valid_reg;
    reg [`BW_STRB_W-1:0]  read_strobe_reg;
    reg                   read_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_valid_reg <= 1'b0;
        end else begin
            read_valid_reg <= data_read;
        end
        read_strobe_reg <= strobe;
        read_last_reg   <= (burst_left_reg == 5'd1);
    end

    wire [$clog2(5)-1:0] wd_level;
    wire                 wd_valid;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (`BW_DATA_W + `BW_STRB_W + 1),
        .DEPTH (4)
    ) u_wd (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (read_valid_reg),
        .s_ready (),
        .s_data  ({ring_data, read_strobe_reg, read_last_reg}),
        .m_valid (wd_valid),
        .m_ready (m_wd_ready),
        .m_data  ({m_wd_data, m_wd_strb, m_wd_last}),
        .level   (wd_level)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign m_wd_valid = rst_n && wd_valid;
    assign wd_space = ({1'b0, wd_level} + {2'b00, read_valid_reg}) < 4'd4;

    // Count outstanding bursts and report finished layers
    wire [`BW_NCTX-1:0] quiet;

    bw_post_done u_done (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctx_kill        (ctx_kill),
        .wr_fire         (m_wr_valid && m_wr_ready),
        .wr_ctx          (sel_ctx),
        .s_wb0_valid     (s_wb0_valid),
        .s_wb0_ctx       (s_wb0_ctx),
        .s_wb1_valid     (s_wb1_valid),
        .s_wb1_ctx       (s_wb1_ctx),
        .layer_flushed   (group_end && group_done_reg[sel_slot]),
        .layer_ctx       (sel_ctx),
        .layer_ring      (group_ring_reg[sel_slot]),
        .m_done_valid    (m_done_valid),
        .m_done_ctx      (m_done_ctx),
        .m_done_ring_idx (m_done_ring_idx),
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
        for (index = 0; index < GROUPS; index = index + 1) begin
            if (group_live_reg[index]) begin
                held[group_ctx_reg[index]] = 1'b1;
            end
        end
        held = held | hidden_held;
        if (rec_valid_reg) begin
            held[rec_ctx_reg] = 1'b1;
        end
        if (ro_armed) begin
            held[ro_ctx_reg] = 1'b1;
        end
        if (flush_state_reg != FLUSH_IDLE) begin
            held[sel_ctx] = 1'b1;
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
