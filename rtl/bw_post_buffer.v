// Output buffer of the post unit: regions, group records and the burst writer
`include "bw_defs.vh"

module bw_post_buffer (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX-1:0]                    wr_debt,

    // First beat of a group asking for space, and its record
    input  wire                                   beat_half,
    input  wire [`BW_CTX_W-1:0]                   beat_ctx,
    input  wire [10:0]                            beat_span,
    output wire                                   beat_fits,
    input  wire                                   beat_alloc,
    input  wire                                   beat_group_end,
    input  wire [`BW_OFF_W-1:0]                   beat_product,
    input  wire [`BW_OFF_W-1:0]                   beat_x_out,
    input  wire [5:0]                             beat_off,
    input  wire [5:0]                             beat_final,
    input  wire [`BW_RING_W-1:0]                  beat_ring,

    // Readout row asking for space, and its record
    input  wire [`BW_CTX_W-1:0]                   em_ctx,
    input  wire [10:0]                            em_span,
    output wire                                   em_fits,
    input  wire                                   em_alloc,
    input  wire [`BW_OFF_W-1:0]                   em_ptr,
    input  wire [5:0]                             em_end,
    input  wire [`BW_RING_W-1:0]                  em_ring,

    // Place of the group granted in this cycle
    output wire [9:0]                             alloc_start,
    output wire [3:0]                             alloc_slot,
    output wire                                   alloc_big,

    // Bytes of one beat, rotated and written into the ring
    input  wire                                   rot_valid,
    input  wire [5:0]                             rot,
    input  wire [9:0]                             rot_pos,
    input  wire                                   rot_big,
    input  wire [6:0]                             rot_bytes,
    input  wire [`BW_TILE_OUT*8-1:0]              rot_data,

    // Last beat of a group stored
    input  wire                                   store_last,
    input  wire [3:0]                             store_slot,
    input  wire                                   store_done,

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
    input  wire                                   s_wb0_err,
    input  wire                                   s_wb1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_wb1_ctx,
    input  wire                                   s_wb1_err,

    // Layer completions
    output wire                                   m_done_valid,
    output wire [`BW_CTX_W-1:0]                   m_done_ctx,
    output wire [`BW_RING_W-1:0]                  m_done_ring_idx,

    // Contexts with a group or burst held, and with nothing outstanding
    output reg  [`BW_NCTX-1:0]                    held,
    output wire [`BW_NCTX-1:0]                    quiet
);

    // One byte-wide bank per byte of a memory beat; a beat in brings BW_TILE_OUT bytes
    localparam LANES     = `BW_STRB_W;
    localparam COL_W     = $clog2(`BW_TILE_OUT);
    localparam RING_W    = 10;
    localparam REGION    = 512;
    localparam REGION_W  = 9;
    localparam GROUPS    = 16;
    localparam GROUP_W   = 4;
    localparam RECORD_W  = 3;

    integer index;
    genvar  lane;
    genvar  region;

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

    // Choose a region: the one the context already holds, else an empty one.
    // A region holding the other half's unfinished group is skipped for a new group, because the new
    // group could wait for space that only beats queued behind it would free.
    wire [1:0] beat_own = {!region_empty[1] && (owner_reg[1] == beat_ctx) && !open_other[1],
                           !region_empty[0] && (owner_reg[0] == beat_ctx) && !open_other[0]};
    wire [1:0] em_own   = {!region_empty[1] && (owner_reg[1] == em_ctx) && !open_any[1],
                           !region_empty[0] && (owner_reg[0] == em_ctx) && !open_any[0]};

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
    assign beat_fits = !big_reg && (beat_big ? (region_empty == 2'b11) :
                                  (beat_has_region && !region_full[beat_region] &&
                                   (region_free[beat_region] >= beat_span)));
    assign em_fits   = !big_reg && em_has_region && !region_full[em_region] && (region_free[em_region] >= em_span);

    // Place the granted group
    wire                  alloc_any    = beat_alloc || em_alloc;
    wire                  alloc_region = em_alloc ? em_region : (!beat_big && beat_region);
    wire [RING_W:0]       alloc_span   = em_alloc ? em_span : beat_span;
    wire [`BW_CTX_W-1:0]  alloc_ctx    = em_alloc ? em_ctx : beat_ctx;

    assign alloc_big   = !em_alloc && beat_big;
    assign alloc_slot  = {alloc_region, tail_reg[alloc_region][RECORD_W-1:0]};
    assign alloc_start = alloc_big ? {RING_W{1'b0}} : {alloc_region, alloc_ptr_reg[alloc_region]};

    // Rotate finished bytes onto their byte lanes; the stage before the RAM
    wire [RING_W-1:0]    rot_next  = rot_big ? rot_pos + 1'b1 :
                                     {rot_pos[RING_W-1], rot_pos[REGION_W-1:0] + 1'b1};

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
                bank_data_reg[lane] <= rot_data[8*element[COL_W-1:0] +: 8];
            end
        end
    endgenerate

    // Group records. The owner is written together with the live bit, because held[] reads the owner
    // of every live slot. The other fields follow a cycle later, once the base address is known.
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
            rec_product_reg <= {`BW_OFF_W{1'b0}};
            rec_x_out_reg   <= em_ptr;
            rec_off_reg     <= em_ptr[5:0];
            rec_end_reg     <= em_end;
            rec_ring_reg    <= em_ring;
        end else begin
            rec_product_reg <= beat_product;
            rec_x_out_reg   <= beat_x_out;
            rec_off_reg     <= beat_off;
            rec_end_reg     <= beat_final;
            rec_ring_reg    <= beat_ring;
        end
    end

    always @(posedge clk) begin
        if (alloc_any) begin
            group_ctx_reg[alloc_slot] <= alloc_ctx;
        end
        if (rec_valid_reg) begin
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
            group_done_reg[store_slot] <= store_done;
        end
    end

    // Request bursts ahead of their data
    // The port tracker passes no data beat until its request has arrived, five cycles after the
    // request leaves bw_post, so requests run up to BURST_AHEAD bursts ahead of the ring reads.
    // Only bursts of one context are queued at a time, so that a killed context never has a burst
    // waiting behind the data of another context that the port holds.
    localparam ISSUE_IDLE  = 1'b0;
    localparam ISSUE_OFFER = 1'b1;
    localparam BURST_AHEAD = 3;
    localparam AHEAD_W     = $clog2(BURST_AHEAD + 1);
    localparam BURST_W     = GROUP_W + RING_W + 7;

    reg                   issue_state_reg;
    reg                   issue_region_reg;
    reg                   issue_turn_reg;
    reg  [RECORD_W:0]     issue_ptr_reg   [0:1];
    reg  [1:0]            issue_live_reg;
    reg  [`BW_OFF_W-7:0]  issue_beat_reg  [0:1];
    reg  [RING_W:0]       issue_left_reg  [0:1];
    reg  [RING_W-1:0]     issue_pos_reg   [0:1];
    reg  [1:0]            issue_first_reg;
    reg  [AHEAD_W-1:0]    queued_reg      [0:1];
    reg  [`BW_CTX_W-1:0]  queue_ctx_reg;

    wire [GROUP_W-1:0]    head_slot   [0:1];
    wire [`BW_CTX_W-1:0]  head_ctx    [0:1];
    wire [GROUP_W-1:0]    issue_slot  [0:1];
    wire [1:0]            head_drop;
    wire [1:0]            issue_ready;
    wire [1:0]            issue_go;
    wire                  queue_valid;

    generate
        for (region = 0; region < 2; region = region + 1) begin : g_region_head
            wire head_pending  = rec_valid_reg && (rec_slot_reg == head_slot[region]);
            wire head_valid    = (head_reg[region] != tail_reg[region]) && !head_pending;
            wire issue_pending = rec_valid_reg && (rec_slot_reg == issue_slot[region]);
            wire issue_valid   = (issue_ptr_reg[region] != tail_reg[region]) && !issue_pending;
            wire offering      = (issue_state_reg == ISSUE_OFFER) && (issue_region_reg == region[0]);

            wire [`BW_CTX_W-1:0] issue_ctx = group_ctx_reg[issue_slot[region]];

            assign head_slot[region]   = {region[0], head_reg[region][RECORD_W-1:0]};
            assign head_ctx[region]    = group_ctx_reg[head_slot[region]];
            assign issue_slot[region]  = {region[0], issue_ptr_reg[region][RECORD_W-1:0]};
            // Drop a killed head only once no burst of it is queued or offered
            assign head_drop[region]   = head_valid && ctx_kill[head_ctx[region]] &&
                                         (queued_reg[region] == {AHEAD_W{1'b0}}) && !offering;
            assign issue_ready[region] = issue_valid && !ctx_kill[issue_ctx] &&
                                         group_complete_reg[issue_slot[region]] && !wr_debt[issue_ctx];
            assign issue_go[region]    = issue_ready[region] && (!queue_valid || (issue_ctx == queue_ctx_reg));
        end
    endgenerate

    wire                  queue_room;
    wire                  issue_idle   = issue_state_reg == ISSUE_IDLE;
    wire                  sel          = issue_region_reg;
    wire [GROUP_W-1:0]    sel_slot     = issue_slot[sel];
    wire [`BW_CTX_W-1:0]  sel_ctx      = group_ctx_reg[sel_slot];
    wire                  sel_killed   = ctx_kill[sel_ctx];
    wire [`BW_OFF_W-7:0]  sel_beat     = issue_beat_reg[sel];
    wire [RING_W:0]       sel_left     = issue_left_reg[sel];
    wire [4:0]            to_boundary  = 5'd16 - {1'b0, sel_beat[3:0]};
    wire [4:0]            burst_beats  = (sel_left < {6'd0, to_boundary}) ? sel_left[4:0] : to_boundary;
    wire                  burst_ends   = sel_left == {6'd0, burst_beats};
    wire                  issue_take   = (issue_state_reg == ISSUE_OFFER) && m_wr_ready;
    wire                  start_any    = issue_idle && queue_room && (issue_go != 2'b00);
    wire                  start_region = issue_go[!issue_turn_reg] ? !issue_turn_reg : issue_turn_reg;
    wire [RING_W-1:0]     sel_pos_next = group_big_reg[sel_slot] ? issue_pos_reg[sel] + {5'd0, burst_beats} :
                                         {issue_pos_reg[sel][RING_W-1],
                                          issue_pos_reg[sel][REGION_W-1:0] + {4'd0, burst_beats}};

    assign m_wr_valid  = rst_n && (issue_state_reg == ISSUE_OFFER);
    assign m_wr_ctx    = sel_ctx;
    assign m_wr_offset = {sel_beat, 6'd0};
    assign m_wr_len    = burst_beats[3:0] - 4'd1;
    assign m_wr_tag    = {{(`BW_TAG_W - `BW_CTX_W){1'b0}}, sel_ctx};

    // Take turns between ready regions, one request per turn
    // A request taken in the cycle of a kill still owes its data beats.
    always @(posedge clk) begin
        if (!rst_n) begin
            issue_state_reg  <= ISSUE_IDLE;
            issue_region_reg <= 1'b0;
            issue_turn_reg   <= 1'b0;
        end else if (issue_idle) begin
            if (start_any) begin
                issue_state_reg  <= ISSUE_OFFER;
                issue_region_reg <= start_region;
                issue_turn_reg   <= start_region;
            end
        end else if (m_wr_ready || sel_killed) begin
            issue_state_reg <= ISSUE_IDLE;
        end
        if (issue_take) begin
            queue_ctx_reg <= sel_ctx;
        end
    end

    // Queue taken bursts for the data side
    wire [GROUP_W-1:0]    queue_slot;
    wire [RING_W-1:0]     queue_pos;
    wire [4:0]            queue_beats;
    wire                  queue_first;
    wire                  queue_ends;
    wire                  burst_done;

    /* verilator lint_off UNUSEDSIGNAL */
    wire [AHEAD_W-1:0]    queue_level;
    /* verilator lint_on UNUSEDSIGNAL */

    bw_fifo #(
        .WIDTH (BURST_W),
        .DEPTH (BURST_AHEAD)
    ) u_bursts (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (issue_take),
        .s_ready (queue_room),
        .s_data  ({sel_slot, issue_pos_reg[sel], burst_beats, issue_first_reg[sel], burst_ends}),
        .m_valid (queue_valid),
        .m_ready (burst_done),
        .m_data  ({queue_slot, queue_pos, queue_beats, queue_first, queue_ends}),
        .level   (queue_level)
    );

    // Read the beats of the oldest queued burst
    reg  [4:0]            read_count_reg;
    reg  [RING_W-1:0]     read_pos_reg;

    wire                  wd_space;
    wire                  read_region = queue_slot[GROUP_W-1];
    wire                  read_start  = read_count_reg == 5'd0;
    wire [RING_W-1:0]     read_pos    = read_start ? queue_pos : read_pos_reg;
    wire                  read_final  = (read_count_reg + 5'd1) == queue_beats;
    wire                  data_read   = queue_valid && wd_space;
    wire                  group_end   = data_read && read_final && queue_ends;

    assign burst_done = data_read && read_final;

    always @(posedge clk) begin
        if (!rst_n) begin
            read_count_reg <= 5'd0;
        end else if (data_read) begin
            read_count_reg <= read_final ? 5'd0 : read_count_reg + 5'd1;
        end
        if (data_read) begin
            read_pos_reg <= group_big_reg[queue_slot] ? read_pos + 1'b1 :
                            {read_pos[RING_W-1], read_pos[REGION_W-1:0] + 1'b1};
        end
    end

    // Retire a group on its last beat read, or drop a killed head in a cycle without one
    wire               drop_any      = !group_end && (head_drop != 2'b00);
    wire               drop_region   = !head_drop[0];
    wire               retire        = group_end || drop_any;
    wire               retire_region = group_end ? read_region : drop_region;
    wire [GROUP_W-1:0] retire_slot   = head_slot[retire_region];

    // Advance the issue cursors
    // A dropped head is always the group under its region's issue cursor, so both move on together.
    integer side;

    always @(posedge clk) begin
        if (!rst_n) begin
            issue_live_reg <= 2'b00;
            for (side = 0; side < 2; side = side + 1) begin
                issue_ptr_reg[side] <= {(RECORD_W+1){1'b0}};
                queued_reg[side]    <= {AHEAD_W{1'b0}};
            end
        end else begin
            if (start_any && !issue_live_reg[start_region]) begin
                issue_live_reg[start_region] <= 1'b1;
            end
            if (issue_take && burst_ends) begin
                issue_live_reg[sel] <= 1'b0;
                issue_ptr_reg[sel]  <= issue_ptr_reg[sel] + 1'b1;
            end
            if (drop_any) begin
                issue_live_reg[drop_region] <= 1'b0;
                issue_ptr_reg[drop_region]  <= issue_ptr_reg[drop_region] + 1'b1;
            end
            for (side = 0; side < 2; side = side + 1) begin
                queued_reg[side] <= queued_reg[side] +
                                    {{(AHEAD_W-1){1'b0}}, issue_take && (sel == side[0])} -
                                    {{(AHEAD_W-1){1'b0}}, burst_done && (read_region == side[0])};
            end
        end
        if (start_any && !issue_live_reg[start_region]) begin
            issue_beat_reg[start_region]  <= group_beat_reg[issue_slot[start_region]];
            issue_left_reg[start_region]  <= group_span_reg[issue_slot[start_region]];
            issue_pos_reg[start_region]   <= group_start_reg[issue_slot[start_region]];
            issue_first_reg[start_region] <= 1'b1;
        end else if (issue_take) begin
            issue_beat_reg[sel]  <= sel_beat + {{(`BW_OFF_W-11){1'b0}}, burst_beats};
            issue_left_reg[sel]  <= sel_left - {6'd0, burst_beats};
            issue_pos_reg[sel]   <= sel_pos_next;
            issue_first_reg[sel] <= 1'b0;
        end
    end

    // Allocate and free ring space, records and the open group of each half
    // The space of a retired group is returned a cycle after its retire, from registers, to keep
    // the head lookup off the add of the space count. A region then shows one cycle less room, and
    // a group over both regions holds them one cycle longer.
    integer r;

    reg                   freed_reg;
    reg                   freed_region_reg;
    reg  [RING_W:0]       freed_span_reg;
    reg                   freed_big_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            freed_reg <= 1'b0;
        end else begin
            freed_reg <= retire;
        end
        freed_region_reg <= retire_region;
        freed_span_reg   <= group_span_reg[retire_slot];
        freed_big_reg    <= group_big_reg[retire_slot];
    end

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
                               ((freed_reg && (freed_region_reg == r[0])) ? freed_span_reg : {(RING_W+1){1'b0}});
                if (retire && (retire_region == r[0])) begin
                    head_reg[r] <= head_reg[r] + 1'b1;
                end
                if (ctx_kill[open_ctx_reg[r]]) begin
                    open_reg[r] <= 1'b0;
                end
            end
            if (retire) begin
                group_live_reg[retire_slot] <= 1'b0;
            end
            if (freed_reg && freed_big_reg) begin
                big_reg <= 1'b0;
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
            if (beat_alloc) begin
                open_reg[beat_half] <= 1'b1;
            end
            if (beat_group_end) begin
                open_reg[beat_half] <= 1'b0;
            end
            if (store_last) begin
                group_complete_reg[store_slot] <= 1'b1;
            end
        end
        if (alloc_any) begin
            owner_reg[alloc_region] <= alloc_ctx;
        end
        if (beat_alloc) begin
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
                .raddr (read_pos),
                .rdata (ring_data[8*lane +: 8]),
                .we    (bank_we_reg[lane]),
                .waddr (bank_addr_reg[lane]),
                .wdata (bank_data_reg[lane])
            );
        end
    endgenerate

    wire [`BW_STRB_W-1:0] strobe_from = {`BW_STRB_W{1'b1}} << group_off_reg[queue_slot];
    wire [`BW_STRB_W-1:0] strobe_upto = {`BW_STRB_W{1'b1}} >> (6'd63 - group_end_reg[queue_slot]);
    wire [`BW_STRB_W-1:0] strobe      = ((queue_first && read_start) ? strobe_from : {`BW_STRB_W{1'b1}}) &
                                        ((queue_ends && read_final) ? strobe_upto : {`BW_STRB_W{1'b1}});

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
        read_last_reg   <= read_final;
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

    bw_post_done u_done (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctx_kill        (ctx_kill),
        .wr_fire         (m_wr_valid && m_wr_ready),
        .wr_ctx          (sel_ctx),
        .s_wb0_valid     (s_wb0_valid),
        .s_wb0_ctx       (s_wb0_ctx),
        .s_wb0_err       (s_wb0_err),
        .s_wb1_valid     (s_wb1_valid),
        .s_wb1_ctx       (s_wb1_ctx),
        .s_wb1_err       (s_wb1_err),
        .layer_flushed   (group_end && group_done_reg[queue_slot]),
        .layer_ctx       (group_ctx_reg[queue_slot]),
        .layer_ring      (group_ring_reg[queue_slot]),
        .m_done_valid    (m_done_valid),
        .m_done_ctx      (m_done_ctx),
        .m_done_ring_idx (m_done_ring_idx),
        .quiet           (quiet)
    );

    // Hold a context while a record of it is live
    always @* begin
        held = {`BW_NCTX{1'b0}};
        for (index = 0; index < GROUPS; index = index + 1) begin
            if (group_live_reg[index]) begin
                held[group_ctx_reg[index]] = 1'b1;
            end
        end
    end

endmodule
