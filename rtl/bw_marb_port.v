// Request queues and batch arbiter of one memory port
`include "bw_defs.vh"

module bw_marb_port #(
    parameter RD_ENTRIES = 4,
    parameter WR_ENTRIES = 4
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX-1:0]                    rd_held,

    // Next values of the kill, hold and aging registers, looked up per entry a cycle early
    input  wire [`BW_NCTX-1:0]                    kill_next,
    input  wire [`BW_NCTX-1:0]                    held_next,
    input  wire [15:0]                            aging_next,

    // Lanes that offer a read of a context that is not held
    input  wire [`BW_NRD-1:0]                     s_rd_wait,

    // Reads of this port, one lane per requester
    input  wire [`BW_NRD-1:0]                     s_rd_valid,
    output wire [`BW_NRD-1:0]                     s_rd_room,
    input  wire [`BW_NRD*`BW_CTX_W-1:0]           s_rd_ctx,
    input  wire [`BW_NRD*`BW_ADDR_W-1:0]          s_rd_addr,
    input  wire [`BW_NRD-1:0]                     s_rd_two,
    input  wire [`BW_NRD*`BW_TAG_W-1:0]           s_rd_tag,
    input  wire [`BW_NRD*`BW_QOS_W-1:0]           s_rd_qos,
    input  wire [`BW_NRD*`BW_USER_W-1:0]          s_rd_stream,
    input  wire [`BW_NRD*2-1:0]                   s_rd_bank,

    // Writes of this port, in acceptance order
    input  wire                                   s_wr_valid,
    output wire                                   s_wr_room,
    input  wire [`BW_CTX_W-1:0]                   s_wr_ctx,
    input  wire [`BW_ADDR_W-1:0]                  s_wr_addr,
    input  wire [`BW_WRLEN_W-1:0]                 s_wr_len,
    input  wire [`BW_REQ_W-1:0]                   s_wr_req,
    input  wire [`BW_TAG_W-1:0]                   s_wr_tag,
    input  wire [`BW_QOS_W-1:0]                   s_wr_qos,
    input  wire [`BW_USER_W-1:0]                  s_wr_stream,

    // Requests to the port tracker
    output wire                                   m_ar_valid,
    input  wire                                   m_ar_ready,
    output wire [`BW_ADDR_W-1:0]                  m_ar_addr,
    output wire                                   m_ar_two,
    output wire [`BW_CTX_W-1:0]                   m_ar_ctx,
    output wire [`BW_REQ_W-1:0]                   m_ar_req,
    output wire [`BW_TAG_W-1:0]                   m_ar_tag,
    output wire [`BW_QOS_W-1:0]                   m_ar_qos,
    output wire [`BW_USER_W-1:0]                  m_ar_stream,
    output wire                                   m_aw_valid,
    input  wire                                   m_aw_ready,
    output wire [`BW_ADDR_W-1:0]                  m_aw_addr,
    output wire [`BW_WRLEN_W-1:0]                 m_aw_len,
    output wire [`BW_CTX_W-1:0]                   m_aw_ctx,
    output wire [`BW_REQ_W-1:0]                   m_aw_req,
    output wire [`BW_TAG_W-1:0]                   m_aw_tag,
    output wire [`BW_QOS_W-1:0]                   m_aw_qos,
    output wire [`BW_USER_W-1:0]                  m_aw_stream,

    output wire [`BW_NCTX-1:0]                    ctx_busy
);

    localparam ENTRIES = `BW_NRD * RD_ENTRIES;
    localparam SEL_W   = $clog2(ENTRIES);
    localparam ENT_SHIFT = $clog2(RD_ENTRIES);
    localparam WQ_W    = $clog2(WR_ENTRIES);
    localparam WCNT_W  = $clog2(WR_ENTRIES + 1);
    localparam RD_W    = `BW_ADDR_W + 1 + `BW_CTX_W + `BW_TAG_W + `BW_QOS_W + `BW_USER_W;
    localparam WR_W    = `BW_ADDR_W + `BW_WRLEN_W + `BW_CTX_W + `BW_REQ_W + `BW_TAG_W + `BW_QOS_W + `BW_USER_W;
    localparam [31:0]  WR_ENTRIES_WORD = WR_ENTRIES;
    localparam [WCNT_W-1:0] WQ_FULL    = WR_ENTRIES_WORD[WCNT_W-1:0];

    // Class of each read lane, from the requester table
    localparam [`BW_NRD*2-1:0] LANE_CLASS = {`BW_CLASS_WEIGHT, `BW_CLASS_FEAT, `BW_CLASS_EDGE,
                                             `BW_CLASS_EDGE, `BW_CLASS_EDGE};

    // Lanes whose beats were reserved when their work unit was dispatched
    localparam [`BW_NRD-1:0] RESERVED = (`BW_NRD'd1 << `BW_RD_EDGE) | (`BW_NRD'd1 << `BW_RD_GATHER);

    // Read entries, RD_ENTRIES per lane
    reg [ENTRIES-1:0]   ent_valid_reg;
    reg [ENTRIES-1:0]   ent_batch_reg;
    reg [15:0]          ent_age_reg  [0:ENTRIES-1];
    reg [`BW_CTX_W-1:0] ent_ctx_reg  [0:ENTRIES-1];
    reg [1:0]           ent_bank_reg [0:ENTRIES-1];
    reg [RD_W-1:0]      ent_data_reg [0:ENTRIES-1];

    // Write queue
    reg [WR_ENTRIES-1:0] wq_valid_reg;
    reg [WR_ENTRIES-1:0] wq_batch_reg;
    reg [WR_ENTRIES-1:0] wq_aged_reg;
    reg [15:0]           wq_age_reg  [0:WR_ENTRIES-1];
    reg [`BW_CTX_W-1:0]  wq_ctx_reg  [0:WR_ENTRIES-1];
    reg [WR_W-1:0]       wq_data_reg [0:WR_ENTRIES-1];
    reg [WQ_W-1:0]       wq_wr_ptr_reg;
    reg [WQ_W-1:0]       wq_rd_ptr_reg;
    reg [WCNT_W-1:0]     wq_count_reg;

    // Presented request held until taken
    reg                  lock_reg;
    reg                  lock_write_reg;
    reg [SEL_W-1:0]      lock_index_reg;
    reg [1:0]            bank_last_reg;

    // Find a free entry per lane
    reg [`BW_NRD-1:0]    lane_room;
    reg [SEL_W-1:0]      lane_free [0:`BW_NRD-1];

    always @* begin : find_free
        integer lane;
        integer slot;

        for (lane = 0; lane < `BW_NRD; lane = lane + 1) begin
            lane_room[lane] = 1'b0;
            lane_free[lane] = {SEL_W{1'b0}};
            for (slot = RD_ENTRIES - 1; slot >= 0; slot = slot - 1) begin
                if (!ent_valid_reg[lane * RD_ENTRIES + slot]) begin
                    lane_room[lane] = 1'b1;
                    lane_free[lane] = {lane[SEL_W-ENT_SHIFT-1:0], slot[ENT_SHIFT-1:0]};
                end
            end
        end
    end

    assign s_rd_room = lane_room;
    assign s_wr_room = (wq_count_reg != WQ_FULL);

    // Release the held reads of a lane whose entries are all taken by held reads while another
    // context waits for an entry there. The flag is registered and drops after one read of the
    // lane issues, so each blocked request lets one held read go on this port.
    reg  [`BW_NRD-1:0] lane_stuck;
    reg  [`BW_NRD-1:0] lane_fired;

    always @* begin : find_stuck
        integer e;

        lane_stuck = {`BW_NRD{1'b1}};
        for (e = 0; e < ENTRIES; e = e + 1) begin
            if (!ent_valid_reg[e] || ctx_kill[ent_ctx_reg[e]] || !rd_held[ent_ctx_reg[e]]) begin
                lane_stuck[e / RD_ENTRIES] = 1'b0;
            end
        end
    end

    // Mark requests that may go now
    wire                 wq_any      = (wq_count_reg != {WCNT_W{1'b0}});

    reg [ENTRIES-1:0] rd_ok;
    reg [ENTRIES-1:0] rd_aged;
    reg               wr_ok;
    reg               wr_aged;
    reg               batch_live;
    reg [ENTRIES-1:0] rd_cand;
    reg               wr_cand;

    // Eligible entries, batch members, aged entries and the batch flag are registered from the
    // next state of the flags they stand for, so the choice starts from flops.
    reg [ENTRIES-1:0] ok_reg;
    reg [ENTRIES-1:0] member_reg;
    reg [ENTRIES-1:0] aged_reg;
    reg               live_reg;
    wire              wr_member = wr_ok && wq_batch_reg[wq_rd_ptr_reg];

    always @* begin : mark_ready
        rd_ok      = ok_reg;
        rd_aged    = aged_reg;
        wr_ok      = wq_any;
        wr_aged    = wr_ok && wq_aged_reg[wq_rd_ptr_reg];
        batch_live = live_reg;
        rd_cand    = batch_live ? member_reg : rd_ok;
        wr_cand    = batch_live ? wr_member : wr_ok;
    end

    // Choose one request: the held one, then aged, then the batch by class with banks in turn
    reg               sel_valid;
    reg               sel_write;
    reg [SEL_W-1:0]   sel_index;
    reg [1:0]         sel_bank;
    reg               sel_found;
    reg [ENTRIES-1:0] class_cand;
    reg [3:0]         bank_has;
    reg [1:0]         bank_probe;
    reg [1:0]         bank_pick;

    always @* begin : choose
        integer e;
        integer cls;
        integer step;

        sel_valid  = 1'b0;
        sel_write  = 1'b0;
        sel_index  = {SEL_W{1'b0}};
        sel_found  = 1'b0;
        class_cand = {ENTRIES{1'b0}};
        bank_has   = 4'd0;
        bank_probe = 2'd0;
        bank_pick  = 2'd0;

        if (lock_reg) begin
            sel_valid = 1'b1;
            sel_write = lock_write_reg;
            sel_index = lock_index_reg;
        end else if (|rd_aged) begin
            sel_valid = 1'b1;
            for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
                if (rd_aged[e]) begin
                    sel_index = e[SEL_W-1:0];
                end
            end
        end else if (wr_aged) begin
            sel_valid = 1'b1;
            sel_write = 1'b1;
        end else begin
            for (cls = 2; cls >= 0; cls = cls - 1) begin
                class_cand = {ENTRIES{1'b0}};
                for (e = 0; e < ENTRIES; e = e + 1) begin
                    class_cand[e] = rd_cand[e] && (LANE_CLASS[(e >> ENT_SHIFT) * 2 +: 2] == cls[1:0]);
                end
                if (|class_cand) begin
                    sel_found = 1'b1;
                    bank_has  = 4'd0;
                    for (e = 0; e < ENTRIES; e = e + 1) begin
                        if (class_cand[e]) begin
                            bank_has[ent_bank_reg[e]] = 1'b1;
                        end
                    end
                    for (step = 4; step >= 1; step = step - 1) begin
                        bank_probe = bank_last_reg + step[1:0];
                        if (bank_has[bank_probe]) begin
                            bank_pick = bank_probe;
                        end
                    end
                    for (e = ENTRIES - 1; e >= 0; e = e - 1) begin
                        if (class_cand[e] && ent_bank_reg[e] == bank_pick) begin
                            sel_index = e[SEL_W-1:0];
                        end
                    end
                end
            end
            if (sel_found) begin
                sel_valid = 1'b1;
            end else if (wr_cand) begin
                sel_valid = 1'b1;
                sel_write = 1'b1;
            end
        end
    end

    // Present the choice
    reg [RD_W-1:0] sel_read;

    always @* begin : read_choice
        integer e;

        sel_read = {RD_W{1'b0}};
        sel_bank = 2'd0;
        for (e = 0; e < ENTRIES; e = e + 1) begin
            if (sel_index == e[SEL_W-1:0]) begin
                sel_read = ent_data_reg[e];
                sel_bank = ent_bank_reg[e];
            end
        end
    end

    wire [WR_W-1:0] sel_burst = wq_data_reg[wq_rd_ptr_reg];
    wire [SEL_W-ENT_SHIFT-1:0] sel_lane = sel_index[SEL_W-1:ENT_SHIFT];

    assign m_ar_valid = sel_valid && !sel_write && rst_n;
    assign m_aw_valid = sel_valid && sel_write && rst_n;
    assign {m_ar_addr, m_ar_two, m_ar_ctx, m_ar_tag, m_ar_qos, m_ar_stream} = sel_read;
    assign m_ar_req   = sel_lane[`BW_REQ_W-1:0];
    assign {m_aw_addr, m_aw_len, m_aw_ctx, m_aw_req, m_aw_tag, m_aw_qos, m_aw_stream} = sel_burst;

    wire rd_fire = m_ar_valid && m_ar_ready;
    wire wr_fire = m_aw_valid && m_aw_ready;

    // Release a stuck lane in the next cycle unless one of its reads issues now
    always @* begin : find_fired
        integer lane;

        for (lane = 0; lane < `BW_NRD; lane = lane + 1) begin
            lane_fired[lane] = rd_fire && (sel_lane == lane[SEL_W-ENT_SHIFT-1:0]);
        end
    end

    wire [`BW_NRD-1:0] waive_next = lane_stuck & s_rd_wait & ~lane_fired & ~RESERVED;

    // Hold the presented request until it is taken
    always @(posedge clk) begin
        if (!rst_n) begin
            lock_reg       <= 1'b0;
            lock_write_reg <= 1'b0;
            lock_index_reg <= {SEL_W{1'b0}};
            bank_last_reg  <= 2'd0;
        end else begin
            lock_reg       <= sel_valid && !rd_fire && !wr_fire;
            lock_write_reg <= sel_write;
            lock_index_reg <= sel_index;
            if (rd_fire) begin
                bank_last_reg <= sel_bank;
            end
        end
    end

    // Update read entries
    wire [ENTRIES-1:0] fire_hot = rd_fire ? ({{(ENTRIES - 1){1'b0}}, 1'b1} << sel_index) : {ENTRIES{1'b0}};
    reg  [ENTRIES-1:0] insert_hot;

    always @* begin : spread_inserts
        integer lane;

        insert_hot = {ENTRIES{1'b0}};
        for (lane = 0; lane < `BW_NRD; lane = lane + 1) begin
            if (s_rd_valid[lane] && lane_room[lane]) begin
                insert_hot[lane_free[lane]] = 1'b1;
            end
        end
    end

    wire [ENTRIES-1:0]    ok_next;
    wire [ENTRIES-1:0]    member_next;
    wire [ENTRIES-1:0]    aged_next;
    wire [WR_ENTRIES-1:0] wq_batch_next;

    genvar g;
    generate
        for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
            localparam LANE = g >> ENT_SHIFT;

            wire locked = lock_reg && !lock_write_reg && (lock_index_reg == g);

            // Count the age up to its limit, from zero at insertion
            reg [15:0] age_next;

            always @* begin
                age_next = ent_age_reg[g];
                if (ent_valid_reg[g] && ent_age_reg[g] != 16'hFFFF) begin
                    age_next = ent_age_reg[g] + 1'b1;
                end
                if (insert_hot[g]) begin
                    age_next = 16'd0;
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    ent_age_reg[g] <= 16'd0;
                end else begin
                    ent_age_reg[g] <= age_next;
                end
            end

            // A killed context's reads leave the queue, except one already presented
            wire leave      = fire_hot[g] || (ctx_kill[ent_ctx_reg[g]] && !locked);
            wire valid_next = insert_hot[g] || (ent_valid_reg[g] && !leave);
            wire batch_next = !insert_hot[g] && (batch_live ? ent_batch_reg[g] : ent_valid_reg[g]);

            always @(posedge clk) begin
                if (!rst_n) begin
                    ent_valid_reg[g] <= 1'b0;
                    ent_batch_reg[g] <= 1'b0;
                end else begin
                    ent_valid_reg[g] <= valid_next;
                    ent_batch_reg[g] <= batch_next;
                end
            end

            // Look up the kill, hold and age of the entry's context for the next cycle
            wire [`BW_CTX_W-1:0] ctx_next = insert_hot[g] ? s_rd_ctx[LANE * `BW_CTX_W +: `BW_CTX_W] : ent_ctx_reg[g];
            wire                 held     = held_next[ctx_next] && !RESERVED[LANE] && !waive_next[LANE];

            assign ok_next[g]     = valid_next && !kill_next[ctx_next] && !held;
            assign member_next[g] = ok_next[g] && batch_next;
            assign aged_next[g]   = ok_next[g] && (age_next >= aging_next);

            always @(posedge clk) begin
                if (insert_hot[g]) begin
                    ent_ctx_reg[g]  <= s_rd_ctx[LANE * `BW_CTX_W +: `BW_CTX_W];
                    ent_bank_reg[g] <= s_rd_bank[LANE * 2 +: 2];
                    ent_data_reg[g] <= {s_rd_addr[LANE * `BW_ADDR_W +: `BW_ADDR_W],
                                        s_rd_two[LANE],
                                        s_rd_ctx[LANE * `BW_CTX_W +: `BW_CTX_W],
                                        s_rd_tag[LANE * `BW_TAG_W +: `BW_TAG_W],
                                        s_rd_qos[LANE * `BW_QOS_W +: `BW_QOS_W],
                                        s_rd_stream[LANE * `BW_USER_W +: `BW_USER_W]};
                end
            end
        end

        // Update the write queue
        for (g = 0; g < WR_ENTRIES; g = g + 1) begin : g_burst
            wire push = s_wr_valid && s_wr_room && (wq_wr_ptr_reg == g);
            wire pop  = wr_fire && (wq_rd_ptr_reg == g);
            // Count the age up to its limit, from zero at the push
            reg [15:0] age_next;

            always @* begin
                age_next = wq_age_reg[g];
                if (wq_valid_reg[g] && wq_age_reg[g] != 16'hFFFF) begin
                    age_next = wq_age_reg[g] + 1'b1;
                end
                if (push) begin
                    age_next = 16'd0;
                end
            end

            always @(posedge clk) begin
                if (!rst_n) begin
                    wq_age_reg[g] <= 16'd0;
                end else begin
                    wq_age_reg[g] <= age_next;
                end
                wq_aged_reg[g] <= (age_next >= aging_next);
            end

            assign wq_batch_next[g] = !push && (batch_live ? wq_batch_reg[g] : wq_valid_reg[g]);

            always @(posedge clk) begin
                if (!rst_n) begin
                    wq_valid_reg[g] <= 1'b0;
                    wq_batch_reg[g] <= 1'b0;
                end else begin
                    wq_valid_reg[g] <= push || (wq_valid_reg[g] && !pop);
                    wq_batch_reg[g] <= wq_batch_next[g];
                end
            end

            always @(posedge clk) begin
                if (push) begin
                    wq_ctx_reg[g]  <= s_wr_ctx;
                    wq_data_reg[g] <= {s_wr_addr, s_wr_len, s_wr_ctx, s_wr_req, s_wr_tag, s_wr_qos, s_wr_stream};
                end
            end
        end
    endgenerate

    wire wq_push = s_wr_valid && s_wr_room;

    wire [WQ_W-1:0]   wq_rd_ptr_next = wq_rd_ptr_reg + {{(WQ_W - 1){1'b0}}, wr_fire};
    wire [WCNT_W-1:0] wq_count_next  = (wq_push && !wr_fire) ? wq_count_reg + 1'b1 :
                                       (!wq_push && wr_fire) ? wq_count_reg - 1'b1 : wq_count_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            wq_wr_ptr_reg <= {WQ_W{1'b0}};
            wq_rd_ptr_reg <= {WQ_W{1'b0}};
            wq_count_reg  <= {WCNT_W{1'b0}};
        end else begin
            if (wq_push) begin
                wq_wr_ptr_reg <= wq_wr_ptr_reg + 1'b1;
            end
            wq_rd_ptr_reg <= wq_rd_ptr_next;
            wq_count_reg  <= wq_count_next;
        end
    end

    // Register the eligible, member and aged flags and the batch flag from their next values.
    // A held request does not keep the batch open.
    wire wr_member_next = (wq_count_next != {WCNT_W{1'b0}}) && wq_batch_next[wq_rd_ptr_next];

    always @(posedge clk) begin
        if (!rst_n) begin
            ok_reg     <= {ENTRIES{1'b0}};
            member_reg <= {ENTRIES{1'b0}};
            aged_reg   <= {ENTRIES{1'b0}};
            live_reg   <= 1'b0;
        end else begin
            ok_reg     <= ok_next;
            member_reg <= member_next;
            aged_reg   <= aged_next;
            live_reg   <= (|member_next) || wr_member_next;
        end
    end

    // Contexts with a request queued here
    reg [`BW_NCTX-1:0] busy;

    always @* begin : find_busy
        integer e;

        busy = {`BW_NCTX{1'b0}};
        for (e = 0; e < ENTRIES; e = e + 1) begin
            if (ent_valid_reg[e]) begin
                busy[ent_ctx_reg[e]] = 1'b1;
            end
        end
        for (e = 0; e < WR_ENTRIES; e = e + 1) begin
            if (wq_valid_reg[e]) begin
                busy[wq_ctx_reg[e]] = 1'b1;
            end
        end
    end

    assign ctx_busy = busy;

endmodule
