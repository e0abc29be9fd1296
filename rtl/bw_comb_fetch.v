// Weight and bias loader
`include "bw_defs.vh"

module bw_comb_fetch #(
    // Loader number carried in the upper bits of every read tag
    parameter LOADER = 0
) (
    input  wire                          clk,
    input  wire                          rst_n,

    // Load job
    input  wire                          start,
    input  wire                          cancel,
    input  wire [`BW_CTX_W-1:0]          job_ctx,
    input  wire                          job_half,
    input  wire [`BW_OFF_W-1:0]          job_w,
    input  wire [`BW_OFF_W-1:0]          job_bias,
    input  wire [`BW_FLEN_W-1:0]         job_flen_in,
    input  wire [`BW_FLEN_W-1:0]         job_flen_out,
    input  wire [11:0]                   job_row_bytes,
    input  wire [4:0]                    job_tile_first,
    input  wire [4:0]                    job_tiles,
    output wire                          busy,
    output wire                          done,

    // Weight buffer and bias writes
    output wire                          wbuf_we,
    output wire                          wbuf_half,
    output wire [11:0]                   wbuf_addr,
    output wire [`BW_DATA_W-1:0]         wbuf_data,
    output wire                          bias_we,
    output wire [6:0]                    bias_addr,
    output wire [`BW_DATA_W-1:0]         bias_data,

    // Weights window reads
    output wire                          m_rd_valid,
    input  wire                          m_rd_ready,
    output wire [`BW_CTX_W-1:0]          m_rd_ctx,
    output wire [1:0]                    m_rd_win,
    output wire [`BW_OFF_W-1:0]          m_rd_offset,
    output wire                          m_rd_two,
    output wire [`BW_TAG_W-1:0]          m_rd_tag,
    input  wire                          s_rsp0_valid,
    input  wire [`BW_CTX_W-1:0]          s_rsp0_ctx,
    input  wire [`BW_TAG_W-1:0]          s_rsp0_tag,
    input  wire                          s_rsp0_beat,
    input  wire [`BW_DATA_W-1:0]         s_rsp0_data,
    input  wire                          s_rsp1_valid,
    input  wire [`BW_CTX_W-1:0]          s_rsp1_ctx,
    input  wire [`BW_TAG_W-1:0]          s_rsp1_tag,
    input  wire                          s_rsp1_beat,
    input  wire [`BW_DATA_W-1:0]         s_rsp1_data
);

    localparam SLOTS      = 64;
    localparam SLOT_W     = 6;
    localparam GEN_W      = 4;
    localparam BEAT_W     = `BW_OFF_W - 6;
    localparam QUEUE_DEPTH = 4;
    localparam [`BW_TAG_W-GEN_W-SLOT_W-1:0] LOADER_TAG = LOADER;

    // Job registers
    reg                   active_reg;
    reg [`BW_CTX_W-1:0]   ctx_reg;
    reg                   half_reg;
    reg [`BW_FLEN_W-1:0]  flen_in_reg;
    reg [11:0]            row_bytes_reg;
    reg [4:0]             tile_first_reg;
    reg [4:0]             tiles_reg;
    reg                   contig_reg;
    reg [`BW_OFF_W-1:0]   w_reg;
    reg [GEN_W-1:0]       gen_reg;

    // Bytes of the matrix, or of one row slice when the pass holds only some 64-byte tiles
    wire [`BW_OFF_W-1:0] matrix_bytes = job_flen_in * job_row_bytes;
    wire [11:0]          pass_span    = {1'b0, job_tiles, 6'd0};
    wire [11:0]          pass_left    = job_row_bytes - {1'b0, job_tile_first, 6'd0};
    wire                 job_contig   = (job_tile_first == 5'd0) && (pass_span >= job_row_bytes);
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_OFF_W-1:0] bias_end     = job_bias + {{(`BW_OFF_W - 13) {1'b0}}, job_flen_out, 2'b00} - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */

    // Read generator
    localparam ISSUE_BIAS    = 2'd0;
    localparam ISSUE_WEIGHTS = 2'd1;
    localparam ISSUE_DONE    = 2'd2;

    reg [1:0]              issue_state_reg;
    reg [BEAT_W-1:0]       issue_beat_reg;
    reg [BEAT_W-1:0]       issue_last_reg;
    reg [`BW_OFF_W-1:0]    issue_row_start_reg;
    reg [`BW_FLEN_W-1:0]   issue_rows_left_reg;
    reg [11:0]             slice_bytes_reg;
    reg [`BW_OFF_W-1:0]    matrix_bytes_reg;
    reg [SLOT_W:0]         alloc_ptr_reg;
    reg [SLOT_W:0]         drain_ptr_reg;

    wire [SLOT_W:0] slots_used  = alloc_ptr_reg - drain_ptr_reg;
    wire            issue_two   = !issue_beat_reg[0] && (issue_beat_reg != issue_last_reg);
    wire [SLOT_W:0] issue_need  = issue_two ? 7'd2 : 7'd1;
    wire            issue_room  = (slots_used + issue_need) <= SLOTS;
    wire            issue_valid = active_reg && (issue_state_reg != ISSUE_DONE) && issue_room;
    wire            issue_fire  = issue_valid && m_rd_ready;
    wire            span_end    = issue_fire && (issue_beat_reg + {{(BEAT_W - 2) {1'b0}}, (issue_two ? 2'd2 : 2'd1)} > issue_last_reg);

    assign m_rd_valid  = issue_valid;
    assign m_rd_ctx    = ctx_reg;
    assign m_rd_win    = `BW_WIN_WEIGHTS;
    assign m_rd_offset = {issue_beat_reg, 6'd0};
    assign m_rd_two    = issue_two;
    assign m_rd_tag    = {LOADER_TAG, gen_reg, alloc_ptr_reg[SLOT_W-1:0]};

    // Start of the next weight span
    wire [`BW_OFF_W-1:0] next_row_start = issue_row_start_reg + {{(`BW_OFF_W - 12) {1'b0}}, row_bytes_reg};
    // Byte offsets within a beat are dropped from the span ends
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_OFF_W-1:0] first_span_end = contig_reg ? w_reg + matrix_bytes_reg - 1'b1
                                                     : issue_row_start_reg + {{(`BW_OFF_W - 12) {1'b0}}, slice_bytes_reg} - 1'b1;
    wire [`BW_OFF_W-1:0] next_span_end  = next_row_start + {{(`BW_OFF_W - 12) {1'b0}}, slice_bytes_reg} - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */

    always @(posedge clk) begin
        if (!rst_n) begin
            issue_state_reg <= ISSUE_DONE;
        end else if (start) begin
            issue_state_reg <= ISSUE_BIAS;
        end else if (cancel) begin
            issue_state_reg <= ISSUE_DONE;
        end else if (span_end) begin
            case (issue_state_reg)
                ISSUE_BIAS: begin
                    issue_state_reg <= ISSUE_WEIGHTS;
                end
                ISSUE_WEIGHTS: begin
                    if (contig_reg || (issue_rows_left_reg == 11'd1)) begin
                        issue_state_reg <= ISSUE_DONE;
                    end
                end
                default: begin
                end
            endcase
        end
    end

    // Walk the beats of each span
    always @(posedge clk) begin
        if (start) begin
            issue_beat_reg      <= job_bias[`BW_OFF_W-1:6];
            issue_last_reg      <= bias_end[`BW_OFF_W-1:6];
            issue_row_start_reg <= job_w + {{(`BW_OFF_W - 11) {1'b0}}, job_tile_first, 6'd0};
            issue_rows_left_reg <= job_flen_in;
        end else if (span_end) begin
            if (issue_state_reg == ISSUE_BIAS) begin
                issue_beat_reg <= issue_row_start_reg[`BW_OFF_W-1:6];
                issue_last_reg <= first_span_end[`BW_OFF_W-1:6];
            end else begin
                issue_beat_reg      <= next_row_start[`BW_OFF_W-1:6];
                issue_last_reg      <= next_span_end[`BW_OFF_W-1:6];
                issue_row_start_reg <= next_row_start;
                issue_rows_left_reg <= issue_rows_left_reg - 1'b1;
            end
        end else if (issue_fire) begin
            issue_beat_reg <= issue_beat_reg + {{(BEAT_W - 2) {1'b0}}, (issue_two ? 2'd2 : 2'd1)};
        end
    end

    // Latch the job
    always @(posedge clk) begin
        if (!rst_n) begin
            active_reg <= 1'b0;
            gen_reg    <= {GEN_W{1'b0}};
        end else if (start) begin
            active_reg <= 1'b1;
        end else if (cancel || done) begin
            active_reg <= 1'b0;
            gen_reg    <= gen_reg + 1'b1;
        end
        if (start) begin
            ctx_reg          <= job_ctx;
            half_reg         <= job_half;
            flen_in_reg      <= job_flen_in;
            row_bytes_reg    <= job_row_bytes;
            tile_first_reg   <= job_tile_first;
            tiles_reg        <= job_tiles;
            contig_reg       <= job_contig;
            w_reg            <= job_w;
            matrix_bytes_reg <= matrix_bytes;
            slice_bytes_reg  <= job_contig ? job_row_bytes :
                                (pass_span < pass_left) ? pass_span : pass_left;
        end
    end

    // Staging slots, written out of order by either port and drained in order
    reg  [SLOTS-1:0] arrived_reg;
    reg  [SLOTS-1:0] port_reg;

    wire [GEN_W-1:0]  gen0  = s_rsp0_tag[GEN_W+SLOT_W-1:SLOT_W];
    wire [GEN_W-1:0]  gen1  = s_rsp1_tag[GEN_W+SLOT_W-1:SLOT_W];
    wire              ours0 = (s_rsp0_ctx == ctx_reg) && (gen0 == gen_reg) && (s_rsp0_tag[`BW_TAG_W-1:GEN_W+SLOT_W] == LOADER_TAG);
    wire              ours1 = (s_rsp1_ctx == ctx_reg) && (gen1 == gen_reg) && (s_rsp1_tag[`BW_TAG_W-1:GEN_W+SLOT_W] == LOADER_TAG);
    wire              take0 = active_reg && !cancel && s_rsp0_valid && ours0;
    wire              take1 = active_reg && !cancel && s_rsp1_valid && ours1;
    wire [SLOT_W-1:0] slot0 = s_rsp0_tag[SLOT_W-1:0] + {{(SLOT_W-1){1'b0}}, s_rsp0_beat};
    wire [SLOT_W-1:0] slot1 = s_rsp1_tag[SLOT_W-1:0] + {{(SLOT_W-1){1'b0}}, s_rsp1_beat};

    wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_level;
    reg                              drain_pending_reg;
    reg                              drain_port_reg;
    reg  [BEAT_W-1:0]                drain_count_reg;
    reg                              drain_bias_reg;
    reg  [5:0]                       bias_beat_reg;
    reg  [6:0]                       bias_beats_reg;

    wire [SLOT_W-1:0] drain_slot = drain_ptr_reg[SLOT_W-1:0];
    wire              drain_fire = active_reg && !cancel && arrived_reg[drain_slot] &&
                                   ({1'b0, queue_level} + {2'b00, drain_pending_reg} < QUEUE_DEPTH);

    wire [`BW_DATA_W-1:0] stage0_data;
    wire [`BW_DATA_W-1:0] stage1_data;

    bw_ram_1r1w #(
        .WIDTH (`BW_DATA_W),
        .DEPTH (SLOTS)
    ) u_stage0 (
        .clk   (clk),
        .re    (drain_fire),
        .raddr (drain_slot),
        .rdata (stage0_data),
        .we    (take0),
        .waddr (slot0),
        .wdata (s_rsp0_data)
    );

    bw_ram_1r1w #(
        .WIDTH (`BW_DATA_W),
        .DEPTH (SLOTS)
    ) u_stage1 (
        .clk   (clk),
        .re    (drain_fire),
        .raddr (drain_slot),
        .rdata (stage1_data),
        .we    (take1),
        .waddr (slot1),
        .wdata (s_rsp1_data)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            arrived_reg <= {SLOTS{1'b0}};
        end else if (cancel || start) begin
            arrived_reg <= {SLOTS{1'b0}};
        end else begin
            if (take0) begin
                arrived_reg[slot0] <= 1'b1;
            end
            if (take1) begin
                arrived_reg[slot1] <= 1'b1;
            end
            if (drain_fire) begin
                arrived_reg[drain_slot] <= 1'b0;
            end
        end
        if (take0) begin
            port_reg[slot0] <= 1'b0;
        end
        if (take1) begin
            port_reg[slot1] <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            alloc_ptr_reg     <= {(SLOT_W+1){1'b0}};
            drain_ptr_reg     <= {(SLOT_W+1){1'b0}};
            drain_pending_reg <= 1'b0;
        end else if (cancel || start) begin
            alloc_ptr_reg     <= {(SLOT_W+1){1'b0}};
            drain_ptr_reg     <= {(SLOT_W+1){1'b0}};
            drain_pending_reg <= 1'b0;
        end else begin
            if (issue_fire) begin
                alloc_ptr_reg <= alloc_ptr_reg + issue_need;
            end
            if (drain_fire) begin
                drain_ptr_reg <= drain_ptr_reg + 1'b1;
            end
            drain_pending_reg <= drain_fire;
        end
        drain_port_reg <= port_reg[drain_slot];
        drain_bias_reg <= (drain_count_reg < {{(BEAT_W - 7) {1'b0}}, bias_beats_reg});
        bias_beat_reg  <= drain_count_reg[5:0];
    end

    // Count drained beats; the first ones hold the bias
    always @(posedge clk) begin
        if (start) begin
            drain_count_reg <= {BEAT_W{1'b0}};
            bias_beats_reg  <= job_flen_out[10:4] + {6'd0, job_flen_out[3:0] != 4'd0};
        end else if (drain_fire) begin
            drain_count_reg <= drain_count_reg + 1'b1;
        end
    end

    wire [`BW_DATA_W-1:0] drained      = drain_port_reg ? stage1_data : stage0_data;
    wire                  bias_beat    = drain_pending_reg && drain_bias_reg;
    wire                  weight_beat  = drain_pending_reg && !drain_bias_reg;

    assign bias_we      = bias_beat && !cancel;
    assign bias_addr    = {half_reg, bias_beat_reg};
    assign bias_data    = drained;

    // Weight beats in order
    wire                  queue_valid;
    wire [`BW_DATA_W-1:0] queue_head;
    wire                  queue_pop;
    reg                   queue_flush_reg;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (`BW_DATA_W),
        .DEPTH (QUEUE_DEPTH)
    ) u_queue (
        .clk     (clk),
        .rst_n   (rst_n && !queue_flush_reg),
        .s_valid (weight_beat),
        .s_ready (),
        .s_data  (drained),
        .m_valid (queue_valid),
        .m_ready (queue_pop),
        .m_data  (queue_head),
        .level   (queue_level)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Cut rows into tile words
    reg                   beat_valid_reg;
    reg [`BW_DATA_W-1:0]  beat_reg;
    reg [5:0]             byte_ptr_reg;
    reg [`BW_FLEN_W-1:0]  row_reg;
    reg [4:0]             tile_reg;
    reg [11:0]            word_addr_reg;
    reg [11:0]            col_left_reg;
    reg [5:0]             row_ptr_reg;

    // Byte offset of the next row slice in its first beat
    wire [5:0]            row_next_ptr = row_ptr_reg + row_bytes_reg[5:0];
    reg                   words_done_reg;

    wire [6:0]            word_len   = (col_left_reg > 12'd64) ? 7'd64 : col_left_reg[6:0];
    wire [6:0]            word_end   = {1'b0, byte_ptr_reg} + word_len;
    wire                  need_next  = word_end > 7'd64;
    wire                  row_end    = (tile_reg == tiles_reg - 1'b1);
    wire                  word_fire  = active_reg && !cancel && !words_done_reg && beat_valid_reg &&
                                       (!need_next || queue_valid);
    wire                  beat_load  = active_reg && !cancel && !beat_valid_reg && queue_valid;
    // Only the low beat of the shifted window is kept
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2*`BW_DATA_W-1:0] window   = {queue_head, beat_reg} >> {byte_ptr_reg, 3'b000};
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`BW_DATA_W-1:0] word_mask  = (word_len == 7'd64) ? {`BW_DATA_W{1'b1}} :
                                       ~({`BW_DATA_W{1'b1}} << {word_len[5:0], 3'b000});
    wire                  last_word  = word_fire && row_end && (row_reg == flen_in_reg - 1'b1);

    assign queue_pop = beat_load || (word_fire && need_next);

    always @(posedge clk) begin
        if (!rst_n) begin
            beat_valid_reg <= 1'b0;
            words_done_reg <= 1'b0;
        end else if (start || cancel) begin
            beat_valid_reg <= 1'b0;
            words_done_reg <= 1'b0;
        end else if (beat_load) begin
            beat_valid_reg <= 1'b1;
        end else if (word_fire) begin
            if ((!contig_reg && row_end) || (word_end == 7'd64)) begin
                beat_valid_reg <= 1'b0;
            end
            if (last_word) begin
                words_done_reg <= 1'b1;
            end
        end
        if (beat_load) begin
            beat_reg <= queue_head;
        end else if (word_fire && need_next && !(!contig_reg && row_end)) begin
            beat_reg <= queue_head;
        end
    end

    always @(posedge clk) begin
        if (start) begin
            byte_ptr_reg  <= 6'd0;
            row_reg       <= {`BW_FLEN_W{1'b0}};
            tile_reg      <= 5'd0;
            word_addr_reg <= 12'd0;
            col_left_reg  <= pass_left;
        end else if (word_fire) begin
            if (row_end) begin
                tile_reg      <= 5'd0;
                row_reg       <= row_reg + 1'b1;
                word_addr_reg <= {1'b0, row_reg + 1'b1};
                col_left_reg  <= row_bytes_reg - {1'b0, tile_first_reg, 6'd0};
                byte_ptr_reg  <= contig_reg ? word_end[5:0] : row_next_ptr;
            end else begin
                tile_reg      <= tile_reg + 1'b1;
                word_addr_reg <= word_addr_reg + {1'b0, flen_in_reg};
                col_left_reg  <= col_left_reg - 12'd64;
                byte_ptr_reg  <= word_end[5:0];
            end
        end
    end

    always @(posedge clk) begin
        if (start) begin
            row_ptr_reg <= 6'd0;
        end else if (word_fire && row_end) begin
            row_ptr_reg <= row_next_ptr;
        end
    end

    // Write one word per cycle
    reg                   wbuf_we_reg;
    reg [11:0]            wbuf_addr_reg;
    reg [`BW_DATA_W-1:0]  wbuf_data_reg;
    reg                   done_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            wbuf_we_reg     <= 1'b0;
            done_reg        <= 1'b0;
            queue_flush_reg <= 1'b0;
        end else begin
            wbuf_we_reg     <= word_fire;
            done_reg        <= last_word;
            queue_flush_reg <= start || cancel;
        end
        wbuf_addr_reg <= word_addr_reg;
        wbuf_data_reg <= window[`BW_DATA_W-1:0] & word_mask;
    end

    assign wbuf_we   = wbuf_we_reg;
    assign wbuf_half = half_reg;
    assign wbuf_addr = wbuf_addr_reg;
    assign wbuf_data = wbuf_data_reg;
    assign busy      = active_reg;
    assign done      = done_reg;

endmodule
