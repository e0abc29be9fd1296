// Post-processing and output unit
`include "bw_defs.vh"

module bw_post (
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

    // Layer completions to bw_host and bw_cmd
    output wire                                   m_done_valid,
    output wire [`BW_CTX_W-1:0]                   m_done_ctx,
    output wire [`BW_RING_W-1:0]                  m_done_ring_idx,

    output wire [`BW_NCTX-1:0]                    idle
);

    localparam LANES     = `BW_TILE_OUT;
    localparam RING      = 1024;
    localparam RING_W    = 10;
    localparam GROUPS    = 8;
    localparam GROUP_W   = 3;
    localparam LANE_LAT  = 5;
    localparam STAGES    = LANE_LAT + 1;

    integer index;
    genvar  lane;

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
        .beat_bias      (beat_bias)
    );

    // Readout job of the layer that has just ended
    wire                  ro_armed;
    wire                  em_alloc;
    wire [RING_W:0]       em_span;
    reg                   ro_armed_reg;
    reg  [`BW_CTX_W-1:0]  ro_ctx_reg;
    reg                   ro_mean_reg;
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

    // Ring space and group records
    reg  [RING_W-1:0]     alloc_ptr_reg;
    reg  [RING_W:0]       ring_used_reg;
    reg  [GROUP_W:0]      group_tail_reg;
    reg  [GROUP_W:0]      group_head_reg;
    reg  [RING_W-1:0]     cur_start_reg;
    reg  [GROUP_W-1:0]    cur_slot_reg;

    wire [RING_W:0]       ring_free   = RING[RING_W:0] - ring_used_reg;
    wire                  groups_full = (group_tail_reg - group_head_reg) == GROUPS[GROUP_W:0];
    wire                  alloc_block = beat_first && !beat_killed && ((ring_free < beat_span) || groups_full);
    wire                  in_keep     = beat_take && !beat_killed;
    wire                  alloc       = in_keep && beat_first;
    wire                  alloc_any   = alloc || em_alloc;
    wire [RING_W:0]       alloc_span  = em_alloc ? em_span : beat_span;

    // Beats wait while a readout row is being written, so the row sees every beat of its layer
    assign beat_take = beat_valid && !alloc_block && !ro_armed;

    // Position of the beat within its group
    wire [RING_W-1:0]     beat_start  = alloc ? alloc_ptr_reg : cur_start_reg;
    wire [GROUP_W-1:0]    beat_slot   = alloc ? group_tail_reg[GROUP_W-1:0] : cur_slot_reg;

    always @(posedge clk) begin
        if (alloc) begin
            cur_start_reg <= alloc_ptr_reg;
            cur_slot_reg  <= group_tail_reg[GROUP_W-1:0];
        end
    end

    // Requantize all lanes
    wire [LANES*8-1:0] lane_out;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
            bw_post_lane u_lane (
                .clk   (clk),
                .sum   (beat_data[`BW_ACC_W*lane +: `BW_ACC_W]),
                .bias  (beat_bias[`BW_ACC_W*lane +: `BW_ACC_W]),
                .mult  (beat_mult),
                .shift (beat_shift),
                .relu  (beat_relu),
                .out   (lane_out[8*lane +: 8])
            );
        end
    endgenerate

    // Carry the placement of each beat beside the lanes
    reg                   pipe_valid_reg [0:STAGES-1];
    reg [`BW_CTX_W-1:0]   pipe_ctx_reg   [0:STAGES-1];
    reg [RING_W-1:0]      pipe_pos_reg   [0:STAGES-1];
    reg [5:0]             pipe_rot_reg   [0:STAGES-1];
    reg [6:0]             pipe_bytes_reg [0:STAGES-1];
    reg [GROUP_W-1:0]     pipe_slot_reg  [0:STAGES-1];
    reg                   pipe_last_reg  [0:STAGES-1];
    reg                   pipe_done_reg  [0:STAGES-1];
    reg                   pipe_fold_reg  [0:STAGES-1];
    reg                   pipe_init_reg  [0:STAGES-1];
    reg                   pipe_max_reg   [0:STAGES-1];
    reg [3:0]             pipe_tile_reg  [0:STAGES-1];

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
            pipe_valid_reg[LANE_LAT] <= pipe_valid_reg[LANE_LAT-1] || em_inject;
        end
        pipe_ctx_reg[0]   <= beat_ctx;
        pipe_pos_reg[0]   <= beat_start + beat_rel_byte[15:6];
        pipe_rot_reg[0]   <= beat_rel_byte[5:0];
        pipe_bytes_reg[0] <= beat_bytes;
        pipe_slot_reg[0]  <= beat_slot;
        pipe_last_reg[0]  <= beat_last;
        pipe_done_reg[0]  <= beat_layer_end && (beat_ro_mode == `BW_RO_NONE);
        pipe_fold_reg[0]  <= beat_fold;
        pipe_init_reg[0]  <= beat_init;
        pipe_max_reg[0]   <= beat_max;
        pipe_tile_reg[0]  <= beat_tile;
        for (index = 1; index < STAGES; index = index + 1) begin
            pipe_ctx_reg[index]   <= pipe_ctx_reg[index-1];
            pipe_pos_reg[index]   <= pipe_pos_reg[index-1];
            pipe_rot_reg[index]   <= pipe_rot_reg[index-1];
            pipe_bytes_reg[index] <= pipe_bytes_reg[index-1];
            pipe_slot_reg[index]  <= pipe_slot_reg[index-1];
            pipe_last_reg[index]  <= pipe_last_reg[index-1];
            pipe_done_reg[index]  <= pipe_done_reg[index-1];
            pipe_fold_reg[index]  <= pipe_fold_reg[index-1];
            pipe_init_reg[index]  <= pipe_init_reg[index-1];
            pipe_max_reg[index]   <= pipe_max_reg[index-1];
            pipe_tile_reg[index]  <= pipe_tile_reg[index-1];
        end
        if (em_inject) begin
            pipe_ctx_reg[LANE_LAT]  <= em_ctx;
            pipe_slot_reg[LANE_LAT] <= em_slot;
            pipe_last_reg[LANE_LAT] <= em_last;
            pipe_done_reg[LANE_LAT] <= em_last;
        end
    end

    // Rotate finished bytes onto their byte lanes; the stage before the RAM
    wire [`BW_CTX_W-1:0] rot_ctx   = em_inject ? em_ctx : pipe_ctx_reg[LANE_LAT-1];
    wire                 rot_valid = (pipe_valid_reg[LANE_LAT-1] || em_inject) && !ctx_kill[rot_ctx];
    wire [5:0]           rot       = em_inject ? em_rot : pipe_rot_reg[LANE_LAT-1];
    wire [RING_W-1:0]    rot_pos   = em_inject ? em_pos : pipe_pos_reg[LANE_LAT-1];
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
                bank_addr_reg[lane] <= rot_pos + {9'd0, (lane[5:0] < rot)};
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
    reg                 lanes_busy;
    wire                fold_busy;
    wire                emit_out_valid;

    wire em_killed = ctx_kill[ro_ctx_reg];
    wire em_issue  = (em_state_reg == EM_EMIT) && !em_killed;
    wire em_final  = em_left_reg <= 13'd64;

    assign em_alloc  = (em_state_reg == EM_ALLOC) && !em_killed && (ring_free >= em_span) && !groups_full;
    assign em_inject = emit_out_valid;
    assign em_ctx    = ro_ctx_reg;
    assign em_pos    = em_pos_reg[EM_LAT-1];
    assign em_rot    = ro_ptr_reg[5:0];
    assign em_bytes  = em_bytes_reg[EM_LAT-1];
    assign em_slot   = em_slot_reg;
    assign em_last   = em_last_reg[EM_LAT-1];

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
        .fold_data      (lane_out),
        .fold_busy      (fold_busy),
        .emit_valid     (em_issue),
        .emit_ctx       (ro_ctx_reg),
        .emit_tile      (em_tile_reg),
        .emit_quarter   (em_quarter_reg),
        .emit_mean      (ro_mean_reg),
        .emit_recip     (ro_recip),
        .emit_out_valid (emit_out_valid),
        .emit_out_data  (em_data)
    );

    bw_comb_recip u_recip (
        .clk   (clk),
        .count (ro_count_reg),
        .recip (ro_recip)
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
            em_start_reg   <= alloc_ptr_reg;
            em_slot_reg    <= group_tail_reg[GROUP_W-1:0];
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
        em_pos_reg[0]   <= em_start_reg + {4'd0, em_tile_reg, em_quarter_reg};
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
        rec_slot_reg    <= group_tail_reg[GROUP_W-1:0];
        rec_start_reg   <= alloc_ptr_reg;
        rec_span_reg    <= alloc_span;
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
            group_off_reg[rec_slot_reg]   <= rec_off_reg;
            group_end_reg[rec_slot_reg]   <= rec_end_reg;
            group_ring_reg[rec_slot_reg]  <= rec_ring_reg;
            group_done_reg[rec_slot_reg]  <= 1'b0;
        end
        if (store_last) begin
            group_done_reg[store_slot] <= pipe_done_reg[STAGES-1];
        end
    end

    // Flush the oldest group in bursts
    localparam FLUSH_IDLE  = 2'd0;
    localparam FLUSH_ADDR  = 2'd1;
    localparam FLUSH_DATA  = 2'd2;

    reg  [1:0]            flush_state_reg;
    reg  [`BW_OFF_W-7:0]  flush_beat_reg;
    reg  [RING_W:0]       flush_left_reg;
    reg  [RING_W-1:0]     flush_pos_reg;
    reg                   flush_first_reg;
    reg  [4:0]            burst_left_reg;

    wire [GROUP_W-1:0]    head        = group_head_reg[GROUP_W-1:0];
    wire                  rec_pending = rec_valid_reg && (rec_slot_reg == head);
    wire                  head_valid  = (group_head_reg != group_tail_reg) && !rec_pending;
    wire [`BW_CTX_W-1:0]  head_ctx    = group_ctx_reg[head];
    wire                  head_killed = ctx_kill[head_ctx];
    wire [4:0]            to_boundary = 5'd16 - {1'b0, flush_beat_reg[3:0]};
    wire [4:0]            burst_beats = (flush_left_reg < {6'd0, to_boundary}) ? flush_left_reg[4:0] : to_boundary;

    wire                  wd_space;
    wire                  data_read   = (flush_state_reg == FLUSH_DATA) && wd_space;
    wire                  group_end   = data_read && (flush_left_reg == 11'd1);
    wire                  drop_head   = (flush_state_reg == FLUSH_IDLE) && head_valid && head_killed;
    wire                  start_head  = (flush_state_reg == FLUSH_IDLE) && head_valid && !head_killed &&
                                        group_complete_reg[head];

    assign m_wr_valid  = rst_n && (flush_state_reg == FLUSH_ADDR);
    assign m_wr_ctx    = head_ctx;
    assign m_wr_offset = {flush_beat_reg, 6'd0};
    assign m_wr_len    = burst_beats[3:0] - 4'd1;
    assign m_wr_tag    = {{(`BW_TAG_W - `BW_CTX_W){1'b0}}, head_ctx};

    always @(posedge clk) begin
        if (!rst_n) begin
            flush_state_reg <= FLUSH_IDLE;
        end else begin
            case (flush_state_reg)
                FLUSH_IDLE: begin
                    if (start_head) begin
                        flush_state_reg <= FLUSH_ADDR;
                    end
                end
                // A request taken in the cycle of a kill still owes its data beats
                FLUSH_ADDR: begin
                    if (m_wr_ready) begin
                        flush_state_reg <= FLUSH_DATA;
                    end else if (head_killed) begin
                        flush_state_reg <= FLUSH_IDLE;
                    end
                end
                FLUSH_DATA: begin
                    if (data_read && (burst_left_reg == 5'd1)) begin
                        flush_state_reg <= group_end ? FLUSH_IDLE : FLUSH_ADDR;
                    end
                end
                default: begin
                    flush_state_reg <= FLUSH_IDLE;
                end
            endcase
        end
    end

    always @(posedge clk) begin
        if (start_head) begin
            flush_beat_reg  <= group_beat_reg[head];
            flush_left_reg  <= group_span_reg[head];
            flush_pos_reg   <= group_start_reg[head];
            flush_first_reg <= 1'b1;
        end else if (data_read) begin
            flush_beat_reg  <= flush_beat_reg + 1'b1;
            flush_left_reg  <= flush_left_reg - 1'b1;
            flush_pos_reg   <= flush_pos_reg + 1'b1;
            flush_first_reg <= 1'b0;
        end
        if ((flush_state_reg == FLUSH_ADDR) && m_wr_ready) begin
            burst_left_reg <= burst_beats;
        end else if (data_read) begin
            burst_left_reg <= burst_left_reg - 1'b1;
        end
    end

    // Release ring space and group records
    wire abandon = (flush_state_reg == FLUSH_ADDR) && head_killed && !m_wr_ready;
    wire retire  = group_end || drop_head || abandon;

    always @(posedge clk) begin
        if (!rst_n) begin
            alloc_ptr_reg      <= {RING_W{1'b0}};
            ring_used_reg      <= {(RING_W+1){1'b0}};
            group_tail_reg     <= {(GROUP_W+1){1'b0}};
            group_head_reg     <= {(GROUP_W+1){1'b0}};
            group_complete_reg <= {GROUPS{1'b0}};
            group_live_reg     <= {GROUPS{1'b0}};
        end else begin
            if (retire) begin
                group_live_reg[head] <= 1'b0;
            end
            if (alloc_any) begin
                alloc_ptr_reg  <= alloc_ptr_reg + alloc_span[RING_W-1:0];
                group_tail_reg <= group_tail_reg + 1'b1;
                group_complete_reg[group_tail_reg[GROUP_W-1:0]] <= 1'b0;
                group_live_reg[group_tail_reg[GROUP_W-1:0]]     <= 1'b1;
            end
            if (store_last) begin
                group_complete_reg[store_slot] <= 1'b1;
            end
            ring_used_reg <= ring_used_reg + (alloc_any ? alloc_span : 11'd0) - (retire ? group_span_reg[head] : 11'd0);
            if (retire) begin
                group_head_reg <= group_head_reg + 1'b1;
            end
        end
    end

    // Read beats from the buffer and add strobes
    wire [LANES*8-1:0] ring_data;

    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bank
            bw_ram_1r1w #(
                .WIDTH (8),
                .DEPTH (RING)
            ) u_bank (
                .clk   (clk),
                .re    (data_read),
                .raddr (flush_pos_reg),
                .rdata (ring_data[8*lane +: 8]),
                .we    (bank_we_reg[lane]),
                .waddr (bank_addr_reg[lane]),
                .wdata (bank_data_reg[lane])
            );
        end
    endgenerate

    wire [`BW_STRB_W-1:0] strobe_from = {`BW_STRB_W{1'b1}} << group_off_reg[head];
    wire [`BW_STRB_W-1:0] strobe_upto = {`BW_STRB_W{1'b1}} >> (6'd63 - group_end_reg[head]);
    wire [`BW_STRB_W-1:0] strobe      = (flush_first_reg ? strobe_from : {`BW_STRB_W{1'b1}}) &
                                        ((flush_left_reg == 11'd1) ? strobe_upto : {`BW_STRB_W{1'b1}});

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
        .wr_ctx          (head_ctx),
        .s_wb0_valid     (s_wb0_valid),
        .s_wb0_ctx       (s_wb0_ctx),
        .s_wb1_valid     (s_wb1_valid),
        .s_wb1_ctx       (s_wb1_ctx),
        .layer_flushed   (group_end && group_done_reg[head]),
        .layer_ctx       (head_ctx),
        .layer_ring      (group_ring_reg[head]),
        .m_done_valid    (m_done_valid),
        .m_done_ctx      (m_done_ctx),
        .m_done_ring_idx (m_done_ring_idx),
        .quiet           (quiet)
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
        if (rec_valid_reg) begin
            held[rec_ctx_reg] = 1'b1;
        end
        if (ro_armed) begin
            held[ro_ctx_reg] = 1'b1;
        end
        if (flush_state_reg != FLUSH_IDLE) begin
            held[head_ctx] = 1'b1;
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
