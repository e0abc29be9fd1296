// Combination input stage
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_input (
    input  wire                              clk,
    input  wire                              rst_n,

    // Interval table, two entries in arrival order
    input  wire [1:0]                        iv_in_ptr,
    input  wire                              iv_fill,
    input  wire [1:0]                        iv_killed,
    input  wire [1:0]                        iv_pipe_half,
    input  wire [2*`BW_FLEN_W-1:0]           iv_vertices,
    input  wire [2*`BW_FLEN_W-1:0]           iv_flen_in,
    input  wire [1:0]                        iv_mean,
    input  wire [1:0]                        iv_bf16,
    input  wire [2*16-1:0]                   iv_mult,
    input  wire [2*6-1:0]                    iv_shift,
    input  wire [1:0]                        iv_hidden,
    input  wire [1:0]                        iv_keep,
    input  wire [1:0]                        iv_resident,
    output wire [1:0]                        iv_released,

    // Row reads from bw_pipe
    output wire                              m_cr_valid,
    input  wire                              m_cr_ready,
    output wire                              m_cr_half,
    output wire                              m_cr_hidden,
    output wire [`BW_VOFF_W-1:0]             m_cr_vertex,
    output wire [`BW_COMB_GROUP_W-1:0]       m_cr_group,
    input  wire                              s_cr_valid,
    input  wire [`BW_PIPE_ELEMS*`BW_ACC_W-1:0] s_cr_data,
    input  wire [`BW_PIPE_ELEMS*`BW_ACC_W-1:0] s_cr_data_upper,
    input  wire [`BW_VTX_W-1:0]              s_cr_count,

    output wire                              m_release_valid,
    output wire                              m_release_half,

    // Half of a first pass that stays held for the second
    output wire                              keep_valid,
    output wire                              keep_half,

    // Activation slots, one group of vertices each
    output wire [1:0]                        slot_ready,
    input  wire [1:0]                        slot_use_ptr,
    input  wire [`BW_FLEN_W-1:0]             slot_drained,
    input  wire                              act_re,
    input  wire                              act_slot,
    input  wire [9:0]                        act_k,
    output wire [`BW_COMB_ROWS*16-1:0]       act_data
);

    localparam ROWS        = `BW_COMB_ROWS;
    localparam ROW_W       = `BW_COMB_ROW_W;
    localparam GROUP_W     = `BW_COMB_GROUP_W;
    localparam OUTSTANDING = 32;
    // The dividers take 33 cycles and their results are registered once more per lane group
    localparam DIV_LAT     = 34;
    localparam GROUPS      = 4;
    localparam LANE_LAT    = 9;
    localparam META_W      = 15;
    localparam ROW_META_W  = 14;
    // Rows requested and not yet written, which bounds the rows that wait for the sweep
    localparam PARK_DEPTH  = 64;

    genvar lane;
    integer entry;

    // Reader state
    localparam READ_IDLE  = 2'd0;
    localparam READ_SLOT  = 2'd1;
    localparam READ_ISSUE = 2'd2;

    reg [1:0]             read_state_reg;
    reg [1:0]             read_ptr_reg;
    reg [1:0]             fill_ptr_reg;
    reg [GROUP_W-1:0]     group_reg;
    reg [GROUP_W-1:0]     block_reg;
    reg [ROW_W-1:0]       row_reg;

    wire                  read_entry   = read_ptr_reg[0];
    wire [`BW_FLEN_W-1:0] vertices     = iv_vertices[`BW_FLEN_W*read_entry +: `BW_FLEN_W];
    wire [`BW_FLEN_W-1:0] flen_in      = iv_flen_in[`BW_FLEN_W*read_entry +: `BW_FLEN_W];
    wire [`BW_FLEN_W-1:0] group_base   = {1'b0, group_reg, {ROW_W{1'b0}}};
    wire [`BW_FLEN_W-1:0] rows_left    = vertices - group_base;
    wire [ROW_W-1:0]      last_row     = (rows_left > ROWS) ? {ROW_W{1'b1}} : rows_left[ROW_W-1:0] - 1'b1;
    // Only the block and group numbers of the last element and vertex are used
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_FLEN_W-1:0] flen_in_less = flen_in - 1'b1;
    wire [`BW_FLEN_W-1:0] vertices_less = vertices - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [GROUP_W-1:0]    last_block   = flen_in_less[9:ROW_W];
    wire                  last_group   = (group_reg == vertices_less[9:ROW_W]);
    wire                  read_killed  = iv_killed[read_entry];
    wire [1:0]            slots_held   = fill_ptr_reg - slot_use_ptr;
    wire                  fill_slot    = fill_ptr_reg[0];

    // Read INT8 rows two blocks at a time, BF16 rows one
    wire                  read_pair    = !iv_bf16[read_entry];
    wire                  last_step    = read_pair ? (block_reg[GROUP_W-1:1] == last_block[GROUP_W-1:1]) :
                                                     (block_reg == last_block);
    wire                  read_upper   = read_pair && (block_reg != last_block);
    wire                  final_read   = (row_reg == last_row) && last_step;

    // Refill the slot in use as soon as the sequencer's last sweep of it has begun. Rows that arrive
    // before the sweep has passed their blocks wait in the park queue. The final read of a group waits
    // for the slot to be left, so a group is never complete in a slot that still holds the group before.
    wire                  slot_free    = (slots_held != 2'd2);
    wire                  slot_opening = (slot_drained != {`BW_FLEN_W{1'b0}});
    wire                  block_free   = slot_free || (slot_opening && !final_read);

    localparam UNWRITTEN_W = $clog2(PARK_DEPTH + 1);

    reg  [UNWRITTEN_W-1:0] unwritten_reg;
    wire                   park_room    = (unwritten_reg < PARK_DEPTH[UNWRITTEN_W-1:0]);

    wire                  meta_ready;
    wire                  request      = (read_state_reg == READ_ISSUE) && !read_killed && meta_ready && block_free &&
                                         park_room;
    wire                  request_fire = request && m_cr_ready;
    wire                  group_done   = (read_state_reg == READ_ISSUE) &&
                                         ((read_killed && slot_free) || (request_fire && final_read));

    assign m_cr_valid  = request;
    assign m_cr_half   = iv_pipe_half[read_entry];
    assign m_cr_hidden = iv_hidden[read_entry];
    assign m_cr_vertex = {group_reg, row_reg};
    assign m_cr_group  = block_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_state_reg <= READ_IDLE;
            read_ptr_reg   <= 2'd0;
            fill_ptr_reg   <= 2'd0;
        end else begin
            case (read_state_reg)
                READ_IDLE: begin
                    if (read_ptr_reg != iv_in_ptr) begin
                        read_state_reg <= READ_SLOT;
                    end
                end
                READ_SLOT: begin
                    if (slot_free || slot_opening) begin
                        read_state_reg <= READ_ISSUE;
                    end
                end
                READ_ISSUE: begin
                    if (group_done) begin
                        fill_ptr_reg <= fill_ptr_reg + 1'b1;
                        if (last_group) begin
                            read_ptr_reg   <= read_ptr_reg + 1'b1;
                            read_state_reg <= READ_IDLE;
                        end else begin
                            read_state_reg <= READ_SLOT;
                        end
                    end
                end
                default: begin
                    read_state_reg <= READ_IDLE;
                end
            endcase
        end
    end

    // Walk blocks, then vertices within a block
    always @(posedge clk) begin
        if (read_state_reg == READ_IDLE) begin
            group_reg <= {GROUP_W{1'b0}};
            block_reg <= {GROUP_W{1'b0}};
            row_reg   <= {ROW_W{1'b0}};
        end else if (group_done) begin
            group_reg <= group_reg + 1'b1;
            block_reg <= {GROUP_W{1'b0}};
            row_reg   <= {ROW_W{1'b0}};
        end else if (request_fire) begin
            if (row_reg == last_row) begin
                row_reg   <= {ROW_W{1'b0}};
                block_reg <= block_reg + {{(GROUP_W-2){1'b0}}, read_pair, !read_pair};
            end else begin
                row_reg <= row_reg + 1'b1;
            end
        end
    end

    // Requests waiting for their rows
    wire              meta_valid;
    wire [META_W-1:0] meta_head;
    // An early row notes the sequencer's slot pointer, whose slot bit is the fill slot, so that it waits
    // only for the sweep of the group it replaces and never for a later group in the same slot
    wire [META_W-1:0] meta_push = {read_entry, slot_use_ptr[1], !slot_free, read_upper, fill_slot, block_reg, row_reg};

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (META_W),
        .DEPTH (OUTSTANDING)
    ) u_meta (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (request_fire),
        .s_ready (meta_ready),
        .s_data  (meta_push),
        .m_valid (meta_valid),
        .m_ready (s_cr_valid),
        .m_data  (meta_head),
        .level   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    wire       answer       = s_cr_valid && meta_valid;
    wire       answer_entry = meta_head[META_W-1];

    // Track reads per interval and release a half once its last row has returned
    reg [5:0]  iv_pending_reg [0:1];
    reg [1:0]  iv_read_done_reg;
    reg [1:0]  iv_released_reg;
    reg        release_valid_reg;
    reg        release_half_reg;
    reg        keep_valid_reg;

    // Release one entry per cycle, entry 0 first. A live entry keeps its half until its weights are
    // resident, so an interval waiting for its context's read bucket never frees the half and lets
    // another context's interval queue behind it on this side.
    wire [1:0] release_ok     = iv_resident | iv_killed;
    wire       release_first  = iv_read_done_reg[0] && !iv_released_reg[0] && (iv_pending_reg[0] == 6'd0) &&
                                release_ok[0];
    wire       release_second = iv_read_done_reg[1] && !iv_released_reg[1] && (iv_pending_reg[1] == 6'd0) &&
                                release_ok[1] && !release_first;
    wire [1:0] release_now    = {release_second, release_first};

    always @(posedge clk) begin
        if (!rst_n) begin
            for (entry = 0; entry < 2; entry = entry + 1) begin
                iv_pending_reg[entry] <= 6'd0;
            end
            iv_read_done_reg  <= 2'b00;
            iv_released_reg   <= 2'b11;
            release_valid_reg <= 1'b0;
            keep_valid_reg    <= 1'b0;
        end else begin
            // Mark a killed entry read at once, so its half is released without waiting for the slots ahead of it
            for (entry = 0; entry < 2; entry = entry + 1) begin
                if (iv_killed[entry]) begin
                    iv_read_done_reg[entry] <= 1'b1;
                end
            end

            // Clear the flags of a new entry in its fill cycle
            if (iv_fill) begin
                iv_read_done_reg[iv_in_ptr[0]] <= 1'b0;
                iv_released_reg[iv_in_ptr[0]]  <= 1'b0;
            end
            for (entry = 0; entry < 2; entry = entry + 1) begin
                if ((request_fire && (read_entry == entry[0])) && !(answer && (answer_entry == entry[0]))) begin
                    iv_pending_reg[entry] <= iv_pending_reg[entry] + 1'b1;
                end else if (!(request_fire && (read_entry == entry[0])) && (answer && (answer_entry == entry[0]))) begin
                    iv_pending_reg[entry] <= iv_pending_reg[entry] - 1'b1;
                end
                if (release_now[entry]) begin
                    iv_released_reg[entry] <= 1'b1;
                end
            end
            if (group_done && last_group) begin
                iv_read_done_reg[read_entry] <= 1'b1;
            end
            release_valid_reg <= (release_now[0] && !iv_keep[0]) || (release_now[1] && !iv_keep[1]);
            keep_valid_reg    <= (release_now[0] && iv_keep[0]) || (release_now[1] && iv_keep[1]);
        end
        release_half_reg <= release_now[0] ? iv_pipe_half[0] : iv_pipe_half[1];
    end

    assign m_release_valid = release_valid_reg;
    assign m_release_half  = release_half_reg;
    assign keep_valid      = keep_valid_reg;
    assign keep_half       = release_half_reg;
    assign iv_released     = iv_released_reg;

    // Reciprocal of the count, in step with a delay line of the row data
    wire [32:0] recip;

    bw_comb_recip u_recip (
        .clk   (clk),
        .count (s_cr_count),
        .recip (recip)
    );

    wire [31:0] recip_f32;

    bw_comb_frecip u_frecip (
        .clk   (clk),
        .count (s_cr_count),
        .recip (recip_f32)
    );

    localparam FIELD_W = 1 + 1 + 1 + 16 + 6 + ROW_META_W;
    localparam DATA_W  = `BW_PIPE_ELEMS*`BW_ACC_W;
    localparam DELAY_W = 2*DATA_W + FIELD_W;

    reg  [5:0]         delay_ptr_reg;
    reg  [DIV_LAT-1:0] delay_valid_reg;
    wire [DELAY_W-1:0] delay_out;
    wire [15:0]        answer_mult  = iv_mult[16*answer_entry +: 16];
    wire [5:0]         answer_shift = iv_shift[6*answer_entry +: 6];
    wire [DELAY_W-1:0] delay_in     = {s_cr_data_upper, s_cr_data, iv_bf16[answer_entry], iv_mean[answer_entry],
                                       (s_cr_count == 24'd0), answer_mult, answer_shift, meta_head[ROW_META_W-1:0]};

    bw_ram_1r1w #(
        .WIDTH (DELAY_W),
        .DEPTH (64)
    ) u_delay (
        .clk   (clk),
        .re    (1'b1),
        .raddr (delay_ptr_reg - 6'd33),
        .rdata (delay_out),
        .we    (1'b1),
        .waddr (delay_ptr_reg),
        .wdata (delay_in)
    );

    always @(posedge clk) begin
        if (!rst_n) begin
            delay_ptr_reg   <= 6'd0;
            delay_valid_reg <= {DIV_LAT{1'b0}};
        end else begin
            delay_ptr_reg   <= delay_ptr_reg + 1'b1;
            delay_valid_reg <= {delay_valid_reg[DIV_LAT-2:0], answer};
        end
    end

    wire                  lane_bf16  = delay_out[FIELD_W-1];
    wire                  lane_mean  = delay_out[FIELD_W-2];
    wire                  lane_empty = delay_out[FIELD_W-3];
    wire [15:0]           lane_mult  = delay_out[ROW_META_W+6 +: 16];
    wire [5:0]            lane_shift = delay_out[ROW_META_W +: 6];
    wire [ROW_META_W-1:0] lane_meta  = delay_out[ROW_META_W-1:0];
    wire [`BW_PIPE_ELEMS*8-1:0]  h_int;
    wire [`BW_PIPE_ELEMS*8-1:0]  h_upper;
    wire [`BW_PIPE_ELEMS*16-1:0] h_float;
    wire [`BW_PIPE_ELEMS*16-1:0] h;
    reg  [LANE_LAT-1:0]          lane_bf16_reg;

    // Register the reciprocals once per group of lanes to cut their fan-out to the lane products
    reg  [32:0] recip_reg     [0:GROUPS-1];
    reg  [31:0] recip_f32_reg [0:GROUPS-1];

    always @(posedge clk) begin
        for (entry = 0; entry < GROUPS; entry = entry + 1) begin
            recip_reg[entry]     <= recip;
            recip_f32_reg[entry] <= recip_f32;
        end
    end

    generate
        for (lane = 0; lane < `BW_PIPE_ELEMS; lane = lane + 1) begin : g_lane
            bw_comb_lane u_lane (
                .clk   (clk),
                .acc   (delay_out[FIELD_W+`BW_ACC_W*lane +: `BW_ACC_W]),
                .recip (recip_reg[lane/(`BW_PIPE_ELEMS/GROUPS)]),
                .mean  (lane_mean),
                .empty (lane_empty),
                .mult  (lane_mult),
                .shift (lane_shift),
                .h     (h_int[8*lane +: 8])
            );

            bw_comb_lane u_lane_upper (
                .clk   (clk),
                .acc   (delay_out[FIELD_W+DATA_W+`BW_ACC_W*lane +: `BW_ACC_W]),
                .recip (recip_reg[lane/(`BW_PIPE_ELEMS/GROUPS)]),
                .mean  (lane_mean),
                .empty (lane_empty),
                .mult  (lane_mult),
                .shift (lane_shift),
                .h     (h_upper[8*lane +: 8])
            );

            bw_comb_flane u_flane (
                .clk   (clk),
                .acc   (delay_out[FIELD_W+`BW_ACC_W*lane +: `BW_ACC_W]),
                .recip (recip_f32_reg[lane/(`BW_PIPE_ELEMS/GROUPS)]),
                .mean  (lane_mean),
                .empty (lane_empty),
                .h     (h_float[16*lane +: 16])
            );

            // Keep INT8 activations in the low byte of a bank
            assign h[16*lane +: 16] = lane_bf16_reg[LANE_LAT-1] ? h_float[16*lane +: 16] :
                                      {{8{h_int[8*lane+7]}}, h_int[8*lane +: 8]};
        end
    endgenerate

    // Carry the row's place alongside the lanes
    reg [LANE_LAT-1:0]   lane_valid_reg;
    reg [ROW_META_W-1:0] lane_meta_reg [0:LANE_LAT-1];

    always @(posedge clk) begin
        if (!rst_n) begin
            lane_valid_reg <= {LANE_LAT{1'b0}};
        end else begin
            lane_valid_reg <= {lane_valid_reg[LANE_LAT-2:0], delay_valid_reg[DIV_LAT-1]};
        end
        lane_meta_reg[0] <= lane_meta;
        lane_bf16_reg    <= {lane_bf16_reg[LANE_LAT-2:0], lane_bf16};
        for (entry = 1; entry < LANE_LAT; entry = entry + 1) begin
            lane_meta_reg[entry] <= lane_meta_reg[entry-1];
        end
    end

    // Hold a row of an early refill until the sweep has passed every block it writes. Only a row read
    // while the slot still held the group before can wait, and it never waits once the slot is left.
    localparam PARK_W = ROWS*16 + ROWS*8 + ROW_META_W;

    wire                  row_valid = lane_valid_reg[LANE_LAT-1];
    wire [PARK_W-1:0]     row_park  = {h, h_upper, lane_meta_reg[LANE_LAT-1]};
    wire                  park_valid;
    wire [PARK_W-1:0]     park_head;
    wire [$clog2(PARK_DEPTH+1)-1:0] park_level;

    // A row may be written once it was read into a free slot, the sequencer has left the slot, or the last
    // sweep has read every column of the highest block it writes
    wire [ROW_META_W-1:0] row_meta      = row_park[ROW_META_W-1:0];
    wire [ROW_META_W-1:0] head_meta     = park_head[ROW_META_W-1:0];
    wire [GROUP_W-1:0]    row_top       = row_meta[ROW_W +: GROUP_W] + {{(GROUP_W-1){1'b0}}, row_meta[ROW_W+GROUP_W+1]};
    wire [GROUP_W-1:0]    head_top      = head_meta[ROW_W +: GROUP_W] + {{(GROUP_W-1){1'b0}}, head_meta[ROW_W+GROUP_W+1]};
    wire                  row_passed    = !row_meta[ROW_W+GROUP_W+2] ||
                                          ({row_meta[ROW_W+GROUP_W+3], row_meta[ROW_W+GROUP_W]} != slot_use_ptr) ||
                                          ({1'b0, row_top, {ROW_W{1'b1}}} < slot_drained);
    wire                  head_passed   = !head_meta[ROW_W+GROUP_W+2] ||
                                          ({head_meta[ROW_W+GROUP_W+3], head_meta[ROW_W+GROUP_W]} != slot_use_ptr) ||
                                          ({1'b0, head_top, {ROW_W{1'b1}}} < slot_drained);

    wire row_direct = row_valid && (park_level == {$clog2(PARK_DEPTH+1){1'b0}}) && row_passed;
    wire park_push  = row_valid && !row_direct;
    wire park_pop   = park_valid && head_passed;
    wire row_write  = row_direct || park_pop;

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (PARK_W),
        .DEPTH (PARK_DEPTH)
    ) u_park (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (park_push),
        .s_ready (),
        .s_data  (row_park),
        .m_valid (park_valid),
        .m_ready (park_pop),
        .m_data  (park_head),
        .level   (park_level)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    always @(posedge clk) begin
        if (!rst_n) begin
            unwritten_reg <= {UNWRITTEN_W{1'b0}};
        end else begin
            unwritten_reg <= unwritten_reg + {{(UNWRITTEN_W-1){1'b0}}, request_fire} -
                             {{(UNWRITTEN_W-1){1'b0}}, row_write};
        end
    end

    // Store rows diagonally so that a row block and a column each touch every bank of a set once. Even
    // blocks go to set 0 and odd blocks to set 1, so both blocks of an INT8 read are written together.
    wire [PARK_W-1:0]     write_row    = park_pop ? park_head : row_park;
    wire [ROW_META_W-1:0] write_meta   = write_row[ROW_META_W-1:0];
    wire [ROWS*8-1:0]     write_upper  = write_row[ROW_META_W +: ROWS*8];
    wire [ROWS*16-1:0]    write_lower  = write_row[ROW_META_W+ROWS*8 +: ROWS*16];
    wire                  write_slot   = write_meta[ROW_W+GROUP_W];
    wire                  write_two    = write_meta[ROW_W+GROUP_W+1];
    wire [GROUP_W-1:0]    write_block  = write_meta[ROW_W +: GROUP_W];
    wire [ROW_W-1:0]      write_vertex = write_meta[ROW_W-1:0];

    reg        bank_we_reg;
    reg [1:0]  bank_set_we_reg;
    reg [10:0] bank_waddr_reg [0:ROWS-1];
    reg [15:0] bank_wdata_reg [0:1][0:ROWS-1];
    reg        write_slot_reg;

    generate
        for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_bank_in
            wire [ROW_W-1:0] element = lane[ROW_W-1:0] - write_vertex;

            always @(posedge clk) begin
                bank_waddr_reg[lane]    <= {write_slot, write_block, element};
                bank_wdata_reg[0][lane] <= write_lower[16*element +: 16];
                bank_wdata_reg[1][lane] <= write_two ? {{8{write_upper[8*element+7]}}, write_upper[8*element +: 8]} :
                                                       write_lower[16*element +: 16];
            end
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            bank_we_reg     <= 1'b0;
            bank_set_we_reg <= 2'b00;
        end else begin
            bank_we_reg     <= row_write;
            bank_set_we_reg <= {row_write && (write_block[0] || write_two), row_write && !write_block[0]};
        end
        write_slot_reg <= write_slot;
    end

    // Read one column of a block for the array
    reg  [ROW_W-1:0]   act_rot_reg;
    reg                act_set_reg;
    wire [ROWS*16-1:0] bank_rdata [0:1];
    reg  [ROWS*16-1:0] act_data_reg;

    // Drop the set bit, the block's lowest, from the bank address
    wire [9:0] bank_addr [0:ROWS-1];

    generate
        for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_bank_addr
            /* verilator lint_off UNUSEDSIGNAL */
            wire [10:0] logical = bank_waddr_reg[lane];
            /* verilator lint_on UNUSEDSIGNAL */

            assign bank_addr[lane] = {logical[10], logical[9:ROW_W+1], logical[ROW_W-1:0]};
        end
    endgenerate

    genvar set;
    generate
        for (set = 0; set < 2; set = set + 1) begin : g_set
            for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_bank
                bw_ram_1r1w #(
                    .WIDTH (16),
                    .DEPTH (1024)
                ) u_bank (
                    .clk   (clk),
                    .re    (act_re && (act_k[ROW_W] == set)),
                    .raddr ({act_slot, act_k[9:ROW_W+1], act_k[ROW_W-1:0]}),
                    .rdata (bank_rdata[set][16*lane +: 16]),
                    .we    (bank_set_we_reg[set]),
                    .waddr (bank_addr[lane]),
                    .wdata (bank_wdata_reg[set][lane])
                );
            end
        end
    endgenerate

    generate
        for (lane = 0; lane < ROWS; lane = lane + 1) begin : g_bank_out
            wire [ROW_W-1:0] bank = lane[ROW_W-1:0] + act_rot_reg;

            always @(posedge clk) begin
                act_data_reg[16*lane +: 16] <= bank_rdata[act_set_reg][16*bank +: 16];
            end
        end
    endgenerate

    always @(posedge clk) begin
        act_rot_reg <= act_k[ROW_W-1:0];
        act_set_reg <= act_k[ROW_W];
    end

    assign act_data = act_data_reg;

    // Count rows still to be written per slot; a slot is ready once its reads are issued and written
    reg [10:0] slot_pending_reg [0:1];
    reg [1:0]  slot_issued_reg;
    reg [1:0]  use_ptr_seen_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            slot_pending_reg[0] <= 11'd0;
            slot_pending_reg[1] <= 11'd0;
            slot_issued_reg     <= 2'b00;
            use_ptr_seen_reg    <= 2'd0;
        end else begin
            use_ptr_seen_reg <= slot_use_ptr;
            if (use_ptr_seen_reg != slot_use_ptr) begin
                slot_issued_reg[use_ptr_seen_reg[0]] <= 1'b0;
            end
            if (group_done) begin
                slot_issued_reg[fill_slot] <= 1'b1;
            end
            for (entry = 0; entry < 2; entry = entry + 1) begin
                if ((request_fire && (fill_slot == entry[0])) && !(bank_we_reg && (write_slot_reg == entry[0]))) begin
                    slot_pending_reg[entry] <= slot_pending_reg[entry] + 1'b1;
                end else if (!(request_fire && (fill_slot == entry[0])) && (bank_we_reg && (write_slot_reg == entry[0]))) begin
                    slot_pending_reg[entry] <= slot_pending_reg[entry] - 1'b1;
                end
            end
        end
    end

    assign slot_ready[0] = slot_issued_reg[0] && (slot_pending_reg[0] == 11'd0);
    assign slot_ready[1] = slot_issued_reg[1] && (slot_pending_reg[1] == 11'd0);


endmodule
