// Read and write tracker of one memory port
`include "bw_defs.vh"

module bw_rob #(
    parameter NUM_IDS      = `BW_ROB_IDS,
    parameter SLOTS_PER_ID = `BW_ROB_SLOTS / `BW_ROB_IDS,
    parameter WR_DEPTH     = 32,
    parameter BURST_DEPTH  = 4
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Requests from bw_marb
    input  wire                                   s_ar_valid,
    output wire                                   s_ar_ready,
    input  wire [`BW_ADDR_W-1:0]                  s_ar_addr,
    input  wire                                   s_ar_two,
    input  wire [`BW_CTX_W-1:0]                   s_ar_ctx,
    input  wire [`BW_REQ_W-1:0]                   s_ar_req,
    input  wire [`BW_TAG_W-1:0]                   s_ar_tag,
    input  wire [`BW_QOS_W-1:0]                   s_ar_qos,
    input  wire [`BW_USER_W-1:0]                  s_ar_stream,
    input  wire                                   s_aw_valid,
    output wire                                   s_aw_ready,
    input  wire [`BW_ADDR_W-1:0]                  s_aw_addr,
    input  wire [`BW_WRLEN_W-1:0]                 s_aw_len,
    input  wire [`BW_CTX_W-1:0]                   s_aw_ctx,
    input  wire [`BW_REQ_W-1:0]                   s_aw_req,
    input  wire [`BW_TAG_W-1:0]                   s_aw_tag,
    input  wire [`BW_QOS_W-1:0]                   s_aw_qos,
    input  wire [`BW_USER_W-1:0]                  s_aw_stream,
    input  wire                                   s_w_valid,
    output wire                                   s_w_ready,
    input  wire [`BW_DATA_W-1:0]                  s_w_data,
    input  wire [`BW_STRB_W-1:0]                  s_w_strb,
    input  wire                                   s_w_last,

    // AXI4 master
    output wire [`BW_ID_W-1:0]                    m_axi_awid,
    output wire [`BW_ADDR_W-1:0]                  m_axi_awaddr,
    output wire [7:0]                             m_axi_awlen,
    output wire [2:0]                             m_axi_awsize,
    output wire [1:0]                             m_axi_awburst,
    output wire [3:0]                             m_axi_awcache,
    output wire [2:0]                             m_axi_awprot,
    output wire [`BW_QOS_W-1:0]                   m_axi_awqos,
    output wire [`BW_USER_W-1:0]                  m_axi_awuser,
    output wire                                   m_axi_awvalid,
    input  wire                                   m_axi_awready,
    output wire [`BW_DATA_W-1:0]                  m_axi_wdata,
    output wire [`BW_STRB_W-1:0]                  m_axi_wstrb,
    output wire                                   m_axi_wlast,
    output wire                                   m_axi_wvalid,
    input  wire                                   m_axi_wready,
    input  wire [`BW_ID_W-1:0]                    m_axi_bid,
    input  wire [1:0]                             m_axi_bresp,
    input  wire                                   m_axi_bvalid,
    output wire                                   m_axi_bready,
    output wire [`BW_ID_W-1:0]                    m_axi_arid,
    output wire [`BW_ADDR_W-1:0]                  m_axi_araddr,
    output wire [7:0]                             m_axi_arlen,
    output wire [2:0]                             m_axi_arsize,
    output wire [1:0]                             m_axi_arburst,
    output wire [3:0]                             m_axi_arcache,
    output wire [2:0]                             m_axi_arprot,
    output wire [`BW_QOS_W-1:0]                   m_axi_arqos,
    output wire [`BW_USER_W-1:0]                  m_axi_aruser,
    output wire                                   m_axi_arvalid,
    input  wire                                   m_axi_arready,
    input  wire [`BW_ID_W-1:0]                    m_axi_rid,
    input  wire [`BW_DATA_W-1:0]                  m_axi_rdata,
    input  wire [1:0]                             m_axi_rresp,
    input  wire                                   m_axi_rlast,
    input  wire                                   m_axi_rvalid,
    output wire                                   m_axi_rready,

    // Routed read beats, no backpressure
    output wire                                   m_rsp_valid,
    output wire [`BW_REQ_W-1:0]                   m_rsp_req,
    output wire [`BW_CTX_W-1:0]                   m_rsp_ctx,
    output wire [`BW_TAG_W-1:0]                   m_rsp_tag,
    output wire                                   m_rsp_beat,
    output wire                                   m_rsp_err,
    output wire [`BW_DATA_W-1:0]                  m_rsp_data,

    // Write acknowledgements, no backpressure
    output wire                                   m_wb_valid,
    output wire [`BW_REQ_W-1:0]                   m_wb_req,
    output wire [`BW_CTX_W-1:0]                   m_wb_ctx,
    output wire [`BW_TAG_W-1:0]                   m_wb_tag,
    output wire                                   m_wb_err,

    output wire                                   fault_valid,
    output wire [`BW_CTX_W-1:0]                   fault_ctx,
    output wire [`BW_FAULT_W-1:0]                 fault_code,
    output wire [`BW_ADDR_W-1:0]                  fault_addr,
    output wire [`BW_REQ_W-1:0]                   fault_req,

    output wire [`BW_NCTX-1:0]                    idle
);

    // Size rules
    generate
        if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
            bw_size_rule_ctx_width_matches_contexts u_rule ();
        end
        if ((NUM_IDS & (NUM_IDS - 1)) != 0 || NUM_IDS > (1 << `BW_ID_W)) begin : g_rule_ids_power_of_two_within_id_width
            bw_size_rule_ids_power_of_two_within_id_width u_rule ();
        end
        if ((SLOTS_PER_ID & (SLOTS_PER_ID - 1)) != 0 || SLOTS_PER_ID < 2) begin : g_rule_slots_per_id_power_of_two
            bw_size_rule_slots_per_id_power_of_two u_rule ();
        end
    endgenerate

    localparam SLOTS      = NUM_IDS * SLOTS_PER_ID;
    localparam SLOT_W     = $clog2(SLOTS);
    localparam IDX_W      = $clog2(NUM_IDS);
    localparam PTR_W      = $clog2(SLOTS_PER_ID);
    localparam CNT_W      = $clog2(SLOTS_PER_ID + 1);
    localparam RDCNT_W    = $clog2(SLOTS + 1);
    localparam WRCNT_W    = $clog2(WR_DEPTH + BURST_DEPTH + 1);
    localparam ENTRY_W    = `BW_REQ_W + `BW_TAG_W + `BW_ADDR_W;
    localparam AR_W       = IDX_W + `BW_ADDR_W + 1 + `BW_QOS_W + `BW_USER_W;
    localparam [31:0]      ID_DEPTH = SLOTS_PER_ID;
    localparam [CNT_W-1:0] ID_FULL  = ID_DEPTH[CNT_W-1:0];
    localparam [RDCNT_W-1:0] ONE_READ  = {{(RDCNT_W - 1){1'b0}}, 1'b1};

    // Take every beat and response outside reset, from the first cycle after it
    assign m_axi_rready = rst_n;
    assign m_axi_bready = rst_n;

    // Per-ID ring state and per-slot state
    reg [PTR_W-1:0]     id_wr_ptr_reg [0:NUM_IDS-1];
    reg [PTR_W-1:0]     id_rd_ptr_reg [0:NUM_IDS-1];
    reg [CNT_W-1:0]     id_count_reg  [0:NUM_IDS-1];
    reg [NUM_IDS-1:0]   id_beat_reg;
    reg [SLOTS-1:0]     slot_valid_reg;
    reg [SLOTS-1:0]     slot_drop_reg;
    reg [`BW_CTX_W-1:0] slot_ctx_reg [0:SLOTS-1];
    reg [IDX_W-1:0]     id_pick_reg;
    reg                 id_pick_open_reg;
    reg [RDCNT_W-1:0]   rd_out_reg [0:`BW_NCTX-1];
    reg [WRCNT_W-1:0]   wr_out_reg [0:`BW_NCTX-1];

    // Register the read at the input
    // bw_marb drives its requests from its batch logic, so slot allocation starts from a
    // register. A read of a context killed as it arrives is dropped here, as before, and one
    // killed while it waits here still takes its slot, which then drops its beats.
    reg                   in_valid_reg;
    reg [`BW_ADDR_W-1:0]  in_addr_reg;
    reg                   in_two_reg;
    reg [`BW_CTX_W-1:0]   in_ctx_reg;
    reg [`BW_REQ_W-1:0]   in_req_reg;
    reg [`BW_TAG_W-1:0]   in_tag_reg;
    reg [`BW_QOS_W-1:0]   in_qos_reg;
    reg [`BW_USER_W-1:0]  in_stream_reg;
    reg                   in_drop_reg;

    wire ar_skid_ready;
    wire in_go    = ar_skid_ready && id_pick_open_reg;
    wire slot_alloc = in_valid_reg && in_go;

    // Count free slots and keep one back for a read waiting here
    // The count moves only with allocation and the last beat, both from registers, so the
    // request valid of bw_marb reaches the input register and nothing wider.
    localparam [RDCNT_W-1:0] ALL_SLOTS = SLOTS;

    reg [RDCNT_W-1:0] free_count_reg;

    wire in_room = !in_valid_reg || in_go;

    assign s_ar_ready = rst_n && in_room && (free_count_reg > {{(RDCNT_W - 1){1'b0}}, in_valid_reg});

    wire ar_take  = s_ar_valid && s_ar_ready;
    wire ar_alloc = ar_take && !ctx_kill[s_ar_ctx];

    // Load the read fields whenever the register can take a read
    always @(posedge clk) begin
        if (!rst_n) begin
            in_valid_reg <= 1'b0;
        end else if (in_room) begin
            in_valid_reg <= ar_alloc;
        end
        if (in_room) begin
            in_drop_reg <= 1'b0;
        end else if (ctx_kill[in_ctx_reg]) begin
            in_drop_reg <= 1'b1;
        end
        if (in_room) begin
            in_addr_reg   <= s_ar_addr;
            in_two_reg    <= s_ar_two;
            in_ctx_reg    <= s_ar_ctx;
            in_req_reg    <= s_ar_req;
            in_tag_reg    <= s_ar_tag;
            in_qos_reg    <= s_ar_qos;
            in_stream_reg <= s_ar_stream;
        end
    end

    wire [SLOT_W-1:0] alloc_slot = {id_pick_reg, id_wr_ptr_reg[id_pick_reg]};
    wire              r0_free;

    always @(posedge clk) begin
        if (!rst_n) begin
            free_count_reg <= ALL_SLOTS;
        end else if (slot_alloc && !r0_free) begin
            free_count_reg <= free_count_reg - 1'b1;
        end else if (!slot_alloc && r0_free) begin
            free_count_reg <= free_count_reg + 1'b1;
        end
    end

    wire [NUM_IDS-1:0] alloc_id_hot = slot_alloc ? ({{(NUM_IDS - 1){1'b0}}, 1'b1} << id_pick_reg) : {NUM_IDS{1'b0}};

    // Pick the ID of the next read one cycle ahead, rotating from the one in use
    // The other IDs are searched by their room before this cycle, rotated to start after the
    // ID in use, which stays picked while it is not used. The ID in use comes last and counts
    // this cycle's read. Slots freed in this cycle are left out, which only delays the pick by
    // a cycle when every ID is full.
    localparam [CNT_W-1:0] ID_LAST = ID_DEPTH[CNT_W-1:0] - 1'b1;

    reg  [NUM_IDS-1:0]   id_open;
    reg  [IDX_W-1:0]     id_step;
    reg                  id_found;
    reg  [IDX_W-1:0]     id_next;
    reg                  id_next_open;

    // Only one copy of the rotated vector is used, and its first bit is the ID in use
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2*NUM_IDS-1:0] id_rotated  = {id_open, id_open} >> id_pick_reg;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [CNT_W-1:0]     pick_count  = id_count_reg[id_pick_reg];
    wire                 pick_room   = (pick_count != ID_FULL) && !(slot_alloc && (pick_count == ID_LAST));

    always @* begin : pick_id
        integer i;
        integer k;

        for (i = 0; i < NUM_IDS; i = i + 1) begin
            id_open[i] = (id_count_reg[i] != ID_FULL);
        end
        id_step  = {IDX_W{1'b0}};
        id_found = 1'b0;
        for (k = NUM_IDS - 1; k >= 1; k = k - 1) begin
            if (id_rotated[k]) begin
                id_step  = k[IDX_W-1:0];
                id_found = 1'b1;
            end
        end
        if (!slot_alloc && id_pick_open_reg) begin
            id_next      = id_pick_reg;
            id_next_open = 1'b1;
        end else if (id_found) begin
            id_next      = id_pick_reg + id_step;
            id_next_open = 1'b1;
        end else begin
            id_next      = id_pick_reg;
            id_next_open = pick_room;
        end
    end

    wire [AR_W-1:0]   ar_out;
    wire              ar_out_valid;
    wire [IDX_W-1:0]  ar_out_id;
    wire              ar_out_two;

    bw_skid #(
        .WIDTH (AR_W)
    ) u_ar_skid (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (slot_alloc),
        .s_ready (ar_skid_ready),
        .s_data  ({id_pick_reg, in_addr_reg, in_two_reg, in_qos_reg, in_stream_reg}),
        .m_valid (ar_out_valid),
        .m_ready (m_axi_arready),
        .m_data  (ar_out)
    );

    assign {ar_out_id, m_axi_araddr, ar_out_two, m_axi_arqos, m_axi_aruser} = ar_out;
    // Hold every valid low from the first cycle of reset
    assign m_axi_arvalid = ar_out_valid && rst_n;
    assign m_axi_arid    = {{(`BW_ID_W - IDX_W){1'b0}}, ar_out_id};
    assign m_axi_arlen   = {7'd0, ar_out_two};
    assign m_axi_arsize  = 3'd6;
    assign m_axi_arburst = 2'b01;
    assign m_axi_arcache = 4'b0011;
    assign m_axi_arprot  = 3'b000;

    // Register returning beats
    reg                  r0_valid_reg;
    reg [IDX_W-1:0]      r0_id_reg;
    reg                  r0_err_reg;
    reg                  r0_last_reg;
    reg [`BW_DATA_W-1:0] r0_data_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            r0_valid_reg <= 1'b0;
        end else begin
            r0_valid_reg <= m_axi_rvalid;
        end
        r0_id_reg   <= m_axi_rid[IDX_W-1:0];
        r0_err_reg  <= m_axi_rresp[1];
        r0_last_reg <= m_axi_rlast;
        r0_data_reg <= m_axi_rdata;
    end

    // Look up the head slot of the beat's ID
    wire [PTR_W-1:0]     r0_ptr    = id_rd_ptr_reg[r0_id_reg];
    wire [SLOT_W-1:0]    r0_slot   = {r0_id_reg, r0_ptr};
    wire                 r0_ok     = r0_valid_reg && (id_count_reg[r0_id_reg] != {CNT_W{1'b0}});
    assign               r0_free   = r0_ok && r0_last_reg;
    wire [`BW_CTX_W-1:0] r0_ctx    = slot_ctx_reg[r0_slot];
    wire                 r0_drop   = slot_drop_reg[r0_slot] || ctx_kill[r0_ctx];

    reg                  r1_valid_reg;
    reg                  r1_drop_reg;
    reg [`BW_CTX_W-1:0]  r1_ctx_reg;
    reg                  r1_beat_reg;
    reg                  r1_err_reg;
    reg [`BW_DATA_W-1:0] r1_data_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            r1_valid_reg <= 1'b0;
        end else begin
            r1_valid_reg <= r0_ok;
        end
        r1_drop_reg <= r0_drop;
        r1_ctx_reg  <= r0_ctx;
        r1_beat_reg <= id_beat_reg[r0_id_reg];
        r1_err_reg  <= r0_err_reg;
        r1_data_reg <= r0_data_reg;
    end

    // Slot table, written once per read and read on each of its beats
    wire [ENTRY_W-1:0]   entry_rdata;
    wire [`BW_REQ_W-1:0] r1_req;
    wire [`BW_TAG_W-1:0] r1_tag;
    wire [`BW_ADDR_W-1:0] r1_addr;

    bw_ram_1r1w #(
        .WIDTH (ENTRY_W),
        .DEPTH (SLOTS)
    ) u_slot_table (
        .clk   (clk),
        .re    (r0_ok),
        .raddr (r0_slot),
        .rdata (entry_rdata),
        .we    (slot_alloc),
        .waddr (alloc_slot),
        .wdata ({in_req_reg, in_tag_reg, in_addr_reg})
    );

    assign {r1_req, r1_tag, r1_addr} = entry_rdata;

    // Route the beat
    assign m_rsp_valid = r1_valid_reg && !r1_drop_reg && rst_n;
    assign m_rsp_req   = r1_req;
    assign m_rsp_ctx   = r1_ctx_reg;
    assign m_rsp_tag   = r1_tag;
    assign m_rsp_beat  = r1_beat_reg;
    assign m_rsp_err   = r1_err_reg;
    assign m_rsp_data  = r1_data_reg;

    // Update ID rings
    wire [NUM_IDS-1:0] free_id_hot    = r0_free ? ({{(NUM_IDS - 1){1'b0}}, 1'b1} << r0_id_reg) : {NUM_IDS{1'b0}};
    wire               alloc_drop     = in_drop_reg || ctx_kill[in_ctx_reg];
    wire [SLOTS-1:0]   alloc_slot_hot = slot_alloc ? ({{(SLOTS - 1){1'b0}}, 1'b1} << alloc_slot) : {SLOTS{1'b0}};
    wire [SLOTS-1:0]   free_slot_hot  = r0_free ? ({{(SLOTS - 1){1'b0}}, 1'b1} << r0_slot) : {SLOTS{1'b0}};

    always @(posedge clk) begin : update_ids
        integer i;

        if (!rst_n) begin
            id_pick_reg      <= {IDX_W{1'b0}};
            id_pick_open_reg <= 1'b1;
            id_beat_reg      <= {NUM_IDS{1'b0}};
            for (i = 0; i < NUM_IDS; i = i + 1) begin
                id_wr_ptr_reg[i] <= {PTR_W{1'b0}};
                id_rd_ptr_reg[i] <= {PTR_W{1'b0}};
                id_count_reg[i]  <= {CNT_W{1'b0}};
            end
        end else begin
            id_pick_reg      <= id_next;
            id_pick_open_reg <= id_next_open;
            if (slot_alloc) begin
                id_wr_ptr_reg[id_pick_reg] <= id_wr_ptr_reg[id_pick_reg] + 1'b1;
            end
            if (r0_ok) begin
                id_beat_reg[r0_id_reg] <= !r0_last_reg;
            end
            if (r0_free) begin
                id_rd_ptr_reg[r0_id_reg] <= r0_ptr + 1'b1;
            end
            for (i = 0; i < NUM_IDS; i = i + 1) begin
                if (alloc_id_hot[i] && !free_id_hot[i]) begin
                    id_count_reg[i] <= id_count_reg[i] + 1'b1;
                end else if (!alloc_id_hot[i] && free_id_hot[i]) begin
                    id_count_reg[i] <= id_count_reg[i] - 1'b1;
                end
            end
        end
    end

    // Update slots, marking those of a killed context to drop their beats
    always @(posedge clk) begin : update_slots
        integer i;

        if (!rst_n) begin
            slot_valid_reg <= {SLOTS{1'b0}};
            slot_drop_reg  <= {SLOTS{1'b0}};
        end else begin
            for (i = 0; i < SLOTS; i = i + 1) begin
                if (alloc_slot_hot[i]) begin
                    slot_valid_reg[i] <= 1'b1;
                    slot_drop_reg[i]  <= alloc_drop;
                end else if (free_slot_hot[i]) begin
                    slot_valid_reg[i] <= 1'b0;
                    slot_drop_reg[i]  <= 1'b0;
                end else if (slot_valid_reg[i] && ctx_kill[slot_ctx_reg[i]]) begin
                    slot_drop_reg[i] <= 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        if (slot_alloc) begin
            slot_ctx_reg[alloc_slot] <= in_ctx_reg;
        end
    end

    // Write bursts, their data and their responses
    wire                  aw_take;
    wire                  drop_done;
    wire [`BW_CTX_W-1:0]  drop_ctx;
    wire                  b_ok;
    wire [`BW_REQ_W-1:0]  track_req;
    wire [`BW_CTX_W-1:0]  track_ctx;
    wire [`BW_ADDR_W-1:0] track_addr;

    bw_rob_write #(
        .WR_DEPTH    (WR_DEPTH),
        .BURST_DEPTH (BURST_DEPTH)
    ) u_write (
        .clk           (clk),
        .rst_n         (rst_n),
        .ctx_kill      (ctx_kill),
        .s_aw_valid    (s_aw_valid),
        .s_aw_ready    (s_aw_ready),
        .s_aw_addr     (s_aw_addr),
        .s_aw_len      (s_aw_len),
        .s_aw_ctx      (s_aw_ctx),
        .s_aw_req      (s_aw_req),
        .s_aw_tag      (s_aw_tag),
        .s_aw_qos      (s_aw_qos),
        .s_aw_stream   (s_aw_stream),
        .s_w_valid     (s_w_valid),
        .s_w_ready     (s_w_ready),
        .s_w_data      (s_w_data),
        .s_w_strb      (s_w_strb),
        .s_w_last      (s_w_last),
        .m_axi_awid    (m_axi_awid),
        .m_axi_awaddr  (m_axi_awaddr),
        .m_axi_awlen   (m_axi_awlen),
        .m_axi_awsize  (m_axi_awsize),
        .m_axi_awburst (m_axi_awburst),
        .m_axi_awcache (m_axi_awcache),
        .m_axi_awprot  (m_axi_awprot),
        .m_axi_awqos   (m_axi_awqos),
        .m_axi_awuser  (m_axi_awuser),
        .m_axi_awvalid (m_axi_awvalid),
        .m_axi_awready (m_axi_awready),
        .m_axi_wdata   (m_axi_wdata),
        .m_axi_wstrb   (m_axi_wstrb),
        .m_axi_wlast   (m_axi_wlast),
        .m_axi_wvalid  (m_axi_wvalid),
        .m_axi_wready  (m_axi_wready),
        .m_axi_bresp   (m_axi_bresp),
        .m_axi_bvalid  (m_axi_bvalid),
        .m_wb_valid    (m_wb_valid),
        .m_wb_req      (m_wb_req),
        .m_wb_ctx      (m_wb_ctx),
        .m_wb_tag      (m_wb_tag),
        .m_wb_err      (m_wb_err),
        .aw_take       (aw_take),
        .drop_done     (drop_done),
        .drop_ctx      (drop_ctx),
        .b_ok          (b_ok),
        .track_req     (track_req),
        .track_ctx     (track_ctx),
        .track_addr    (track_addr)
    );

    // Count outstanding reads and writes per context. A dropped record counts as a write until
    // its beat is taken.
    wire [`BW_NCTX-1:0] rd_inc_hot = slot_alloc ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << in_ctx_reg) : {`BW_NCTX{1'b0}};
    wire [`BW_NCTX-1:0] rd_dec_hot = r0_free ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << r0_ctx) : {`BW_NCTX{1'b0}};
    wire [`BW_NCTX-1:0] wr_inc_hot = aw_take ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << s_aw_ctx) : {`BW_NCTX{1'b0}};
    wire [`BW_NCTX-1:0] wr_dec_hot = b_ok ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << track_ctx) : {`BW_NCTX{1'b0}};
    wire [`BW_NCTX-1:0] wr_drop_hot = drop_done ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << drop_ctx) : {`BW_NCTX{1'b0}};

    always @(posedge clk) begin : count_outstanding
        integer i;

        if (!rst_n) begin
            for (i = 0; i < `BW_NCTX; i = i + 1) begin
                rd_out_reg[i] <= {RDCNT_W{1'b0}};
                wr_out_reg[i] <= {WRCNT_W{1'b0}};
            end
        end else begin
            for (i = 0; i < `BW_NCTX; i = i + 1) begin
                if (rd_inc_hot[i] && !rd_dec_hot[i]) begin
                    rd_out_reg[i] <= rd_out_reg[i] + 1'b1;
                end else if (!rd_inc_hot[i] && rd_dec_hot[i]) begin
                    rd_out_reg[i] <= rd_out_reg[i] - 1'b1;
                end
                wr_out_reg[i] <= wr_out_reg[i] + {{(WRCNT_W - 1){1'b0}}, wr_inc_hot[i]} -
                                 {{(WRCNT_W - 1){1'b0}}, wr_dec_hot[i]} -
                                 {{(WRCNT_W - 1){1'b0}}, wr_drop_hot[i]};
            end
        end
    end

    // Hold one fault per context until the fault port takes it
    wire rd_fault = r1_valid_reg && !r1_drop_reg && r1_err_reg;
    wire wr_fault = b_ok && m_axi_bresp[1] && !ctx_kill[track_ctx];

    reg [`BW_NCTX-1:0]    fault_pend_reg;
    reg [`BW_NCTX-1:0]    fault_write_reg;
    reg [`BW_ADDR_W-1:0]  fault_addr_reg [0:`BW_NCTX-1];
    reg [`BW_REQ_W-1:0]   fault_req_reg  [0:`BW_NCTX-1];
    reg                   fault_out_valid_reg;
    reg [`BW_CTX_W-1:0]   fault_out_ctx_reg;
    reg                   fault_out_write_reg;
    reg [`BW_ADDR_W-1:0]  fault_out_addr_reg;
    reg [`BW_REQ_W-1:0]   fault_out_req_reg;

    reg                   fault_any;
    reg [`BW_CTX_W-1:0]   fault_pick;

    // Take pending faults in turn, so a context with errors every cycle cannot starve another
    reg [`BW_CTX_W-1:0] fault_rr_reg;
    reg [`BW_CTX_W-1:0] fault_probe;

    always @* begin : pick_fault
        integer k;

        fault_any   = 1'b0;
        fault_pick  = {`BW_CTX_W{1'b0}};
        fault_probe = {`BW_CTX_W{1'b0}};
        for (k = `BW_NCTX - 1; k >= 0; k = k - 1) begin
            fault_probe = fault_rr_reg + k[`BW_CTX_W-1:0];
            if (fault_pend_reg[fault_probe]) begin
                fault_any  = 1'b1;
                fault_pick = fault_probe;
            end
        end
    end

    wire [`BW_NCTX-1:0] fault_take_hot = fault_any ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << fault_pick) : {`BW_NCTX{1'b0}};
    wire [`BW_NCTX-1:0] rd_fault_hot   = rd_fault ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << r1_ctx_reg) : {`BW_NCTX{1'b0}};
    wire [`BW_NCTX-1:0] wr_fault_hot   = wr_fault ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << track_ctx) : {`BW_NCTX{1'b0}};

    always @(posedge clk) begin : hold_faults
        integer i;

        if (!rst_n) begin
            fault_pend_reg      <= {`BW_NCTX{1'b0}};
            fault_out_valid_reg <= 1'b0;
            fault_rr_reg        <= {`BW_CTX_W{1'b0}};
        end else begin
            fault_out_valid_reg <= fault_any;
            if (fault_any) begin
                fault_rr_reg <= fault_pick + 1'b1;
            end
            for (i = 0; i < `BW_NCTX; i = i + 1) begin
                if (fault_take_hot[i]) begin
                    fault_pend_reg[i] <= 1'b0;
                end
                if (!fault_pend_reg[i] || fault_take_hot[i]) begin
                    if (rd_fault_hot[i]) begin
                        fault_pend_reg[i] <= 1'b1;
                    end else if (wr_fault_hot[i]) begin
                        fault_pend_reg[i] <= 1'b1;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin : hold_fault_addr
        integer i;

        for (i = 0; i < `BW_NCTX; i = i + 1) begin
            if (!fault_pend_reg[i] || fault_take_hot[i]) begin
                if (rd_fault_hot[i]) begin
                    fault_write_reg[i] <= 1'b0;
                    fault_addr_reg[i]  <= r1_addr;
                    fault_req_reg[i]   <= r1_req;
                end else if (wr_fault_hot[i]) begin
                    fault_write_reg[i] <= 1'b1;
                    fault_addr_reg[i]  <= track_addr;
                    fault_req_reg[i]   <= track_req;
                end
            end
        end
        fault_out_ctx_reg   <= fault_pick;
        fault_out_write_reg <= fault_write_reg[fault_pick];
        fault_out_addr_reg  <= fault_addr_reg[fault_pick];
        fault_out_req_reg   <= fault_req_reg[fault_pick];
    end

    assign fault_valid = fault_out_valid_reg && rst_n;
    assign fault_ctx   = fault_out_ctx_reg;
    assign fault_code  = fault_out_write_reg ? `BW_FAULT_WR_ERR : `BW_FAULT_RD_ERR;
    assign fault_addr  = fault_out_addr_reg;
    assign fault_req   = fault_out_req_reg;

    // Report idle contexts from the counts after this cycle, so a read taken into a slot now
    // already counts. A beat between lookup and routing and an error on its way to the fault
    // register count too. A read in the input register and a burst taken in the cycle before
    // clear the flag after the registers, so the request valids of bw_marb do not reach the
    // idle flops of every context.
    reg [`BW_NCTX-1:0] idle_reg;
    reg [`BW_NCTX-1:0] aw_took_reg;

    wire [`BW_NCTX-1:0] beat_hot  = r0_ok ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << r0_ctx) : {`BW_NCTX{1'b0}};
    wire [`BW_NCTX-1:0] wait_hot  = in_valid_reg ? ({{(`BW_NCTX - 1){1'b0}}, 1'b1} << in_ctx_reg) : {`BW_NCTX{1'b0}};

    always @(posedge clk) begin : report_idle
        integer i;

        if (!rst_n) begin
            idle_reg    <= {`BW_NCTX{1'b0}};
            aw_took_reg <= {`BW_NCTX{1'b0}};
        end else begin
            aw_took_reg <= wr_inc_hot;
            for (i = 0; i < `BW_NCTX; i = i + 1) begin
                idle_reg[i] <= !rd_inc_hot[i] && !beat_hot[i] && !wait_hot[i] &&
                               (rd_out_reg[i] == {RDCNT_W{1'b0}} ||
                                (rd_out_reg[i] == ONE_READ && rd_dec_hot[i])) &&
                               (wr_out_reg[i] == {{(WRCNT_W - 1){1'b0}}, wr_dec_hot[i]} +
                                                 {{(WRCNT_W - 1){1'b0}}, wr_drop_hot[i]}) &&
                               !fault_pend_reg[i] && !rd_fault_hot[i] && !wr_fault_hot[i];
            end
        end
    end

    assign idle = idle_reg & ~wait_hot & ~aw_took_reg;

    // Writes use one ID, and only bit 1 of a response tells an error
    wire unused_inputs = &{1'b0, m_axi_bid, m_axi_rresp[0]};

endmodule
