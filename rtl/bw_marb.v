// Memory arbiter
`include "bw_defs.vh"

module bw_marb #(
    parameter RD_ENTRIES  = 4,
    parameter WR_ENTRIES  = 4,
    parameter ORDER_DEPTH = 8
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX-1:0]                    cfg_open,
    input  wire [`BW_NCTX*6-1:0]                  cfg_rd_rate,
    input  wire [`BW_NCTX*16-1:0]                 cfg_rd_depth,
    input  wire [`BW_NCTX*6-1:0]                  cfg_wr_rate,
    input  wire [`BW_NCTX*16-1:0]                 cfg_wr_depth,
    input  wire [31:0]                            cfg_port_mask,
    input  wire [31:0]                            cfg_bank_mask0,
    input  wire [31:0]                            cfg_bank_mask1,
    input  wire [15:0]                            cfg_aging,

    // Read reservations at dispatch and what stays reserved after each retire, from bw_cmd
    input  wire                                   s_resv_valid,
    input  wire [`BW_CTX_W-1:0]                   s_resv_ctx,
    input  wire [`BW_CHARGE_W-1:0]                s_resv_beats,
    input  wire                                   s_refund_valid,
    input  wire [`BW_CTX_W-1:0]                   s_refund_ctx,
    input  wire [`BW_CHARGE_W-1:0]                s_refund_left,

    // Checked reads from bw_mpu, lane index is the requester
    input  wire [`BW_NRD-1:0]                     s_rd_valid,
    output wire [`BW_NRD-1:0]                     s_rd_ready,
    input  wire [`BW_NRD*`BW_CTX_W-1:0]           s_rd_ctx,
    input  wire [`BW_NRD*`BW_ADDR_W-1:0]          s_rd_addr,
    input  wire [`BW_NRD-1:0]                     s_rd_two,
    input  wire [`BW_NRD*`BW_TAG_W-1:0]           s_rd_tag,
    input  wire [`BW_NRD*`BW_QOS_W-1:0]           s_rd_qos,
    input  wire [`BW_NRD*`BW_USER_W-1:0]          s_rd_stream,

    // Checked writes from bw_mpu
    input  wire [`BW_NWR-1:0]                     s_wr_valid,
    output wire [`BW_NWR-1:0]                     s_wr_ready,
    input  wire [`BW_NWR*`BW_CTX_W-1:0]           s_wr_ctx,
    input  wire [`BW_NWR*`BW_ADDR_W-1:0]          s_wr_addr,
    input  wire [`BW_NWR*`BW_WRLEN_W-1:0]         s_wr_len,
    input  wire [`BW_NWR*`BW_TAG_W-1:0]           s_wr_tag,
    input  wire [`BW_NWR*`BW_QOS_W-1:0]           s_wr_qos,
    input  wire [`BW_NWR*`BW_USER_W-1:0]          s_wr_stream,
    input  wire [`BW_NWR-1:0]                     s_wd_valid,
    output wire [`BW_NWR-1:0]                     s_wd_ready,
    input  wire [`BW_NWR*`BW_DATA_W-1:0]          s_wd_data,
    input  wire [`BW_NWR*`BW_STRB_W-1:0]          s_wd_strb,
    input  wire [`BW_NWR-1:0]                     s_wd_last,

    // Port 0 requests to bw_rob
    output wire                                   m_ar0_valid,
    input  wire                                   m_ar0_ready,
    output wire [`BW_ADDR_W-1:0]                  m_ar0_addr,
    output wire                                   m_ar0_two,
    output wire [`BW_CTX_W-1:0]                   m_ar0_ctx,
    output wire [`BW_REQ_W-1:0]                   m_ar0_req,
    output wire [`BW_TAG_W-1:0]                   m_ar0_tag,
    output wire [`BW_QOS_W-1:0]                   m_ar0_qos,
    output wire [`BW_USER_W-1:0]                  m_ar0_stream,
    output wire                                   m_aw0_valid,
    input  wire                                   m_aw0_ready,
    output wire [`BW_ADDR_W-1:0]                  m_aw0_addr,
    output wire [`BW_WRLEN_W-1:0]                 m_aw0_len,
    output wire [`BW_CTX_W-1:0]                   m_aw0_ctx,
    output wire [`BW_REQ_W-1:0]                   m_aw0_req,
    output wire [`BW_TAG_W-1:0]                   m_aw0_tag,
    output wire [`BW_QOS_W-1:0]                   m_aw0_qos,
    output wire [`BW_USER_W-1:0]                  m_aw0_stream,
    output wire                                   m_w0_valid,
    input  wire                                   m_w0_ready,
    output wire [`BW_DATA_W-1:0]                  m_w0_data,
    output wire [`BW_STRB_W-1:0]                  m_w0_strb,
    output wire                                   m_w0_last,

    // Port 1 requests to bw_rob
    output wire                                   m_ar1_valid,
    input  wire                                   m_ar1_ready,
    output wire [`BW_ADDR_W-1:0]                  m_ar1_addr,
    output wire                                   m_ar1_two,
    output wire [`BW_CTX_W-1:0]                   m_ar1_ctx,
    output wire [`BW_REQ_W-1:0]                   m_ar1_req,
    output wire [`BW_TAG_W-1:0]                   m_ar1_tag,
    output wire [`BW_QOS_W-1:0]                   m_ar1_qos,
    output wire [`BW_USER_W-1:0]                  m_ar1_stream,
    output wire                                   m_aw1_valid,
    input  wire                                   m_aw1_ready,
    output wire [`BW_ADDR_W-1:0]                  m_aw1_addr,
    output wire [`BW_WRLEN_W-1:0]                 m_aw1_len,
    output wire [`BW_CTX_W-1:0]                   m_aw1_ctx,
    output wire [`BW_REQ_W-1:0]                   m_aw1_req,
    output wire [`BW_TAG_W-1:0]                   m_aw1_tag,
    output wire [`BW_QOS_W-1:0]                   m_aw1_qos,
    output wire [`BW_USER_W-1:0]                  m_aw1_stream,
    output wire                                   m_w1_valid,
    input  wire                                   m_w1_ready,
    output wire [`BW_DATA_W-1:0]                  m_w1_data,
    output wire [`BW_STRB_W-1:0]                  m_w1_strb,
    output wire                                   m_w1_last,

    // Read beats free to reserve and write debt, to bw_cmd
    output wire [`BW_NCTX*`BW_CHARGE_W-1:0]       rd_avail,
    output wire [`BW_NCTX-1:0]                    wr_debt,

    output wire [`BW_NCTX-1:0]                    idle
);

    // Size rules
    generate
        if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
            bw_size_rule_ctx_width_matches_contexts u_rule ();
        end
    endgenerate

    // Levels are signed. Writes are never held, so a write level can fall by whole bursts
    // below zero before bw_cmd stops dispatching; 19 bits leave room for far more than that.
    localparam LEVEL_W = 19;
    localparam AVAIL_W = `BW_CHARGE_W;

    // Beats kept free for descriptor, colptr and weight reads chosen before the hold showed
    // the previous ones: a read reaches the level one cycle after it issues and the hold one
    // cycle after that, so three cycles of two-beat reads on both ports are not yet counted.
    localparam [AVAIL_W-1:0] SLACK = 20'd12;

    // The free beats sent to bw_cmd lag the reads by one cycle more than the hold, and the hold
    // misses a reservation arriving in the same cycle, so two more cycles of reads can go
    // against a new reservation. The report is that much lower, so the eight beats that bw_cmd
    // asks above each bound still cover them.
    localparam [AVAIL_W-1:0] BLIND = 20'd8;

    // Register the configuration and kill inputs, which come from registers of bw_host. The
    // configuration follows its input without a reset, so it holds the reset values of bw_host
    // from the first cycle after reset. AGING is registered per entry in the ports.
    reg [`BW_NCTX-1:0]    kill_reg;
    reg [`BW_NCTX-1:0]    open_reg;
    reg [`BW_NCTX*6-1:0]  rd_rate_reg;
    reg [`BW_NCTX*16-1:0] rd_depth_reg;
    reg [`BW_NCTX*6-1:0]  wr_rate_reg;
    reg [`BW_NCTX*16-1:0] wr_depth_reg;
    reg [31:0]            port_mask_reg;
    reg [31:0]            bank_mask0_reg;
    reg [31:0]            bank_mask1_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            kill_reg <= {`BW_NCTX{1'b0}};
            open_reg <= {`BW_NCTX{1'b0}};
        end else begin
            kill_reg <= ctx_kill;
            open_reg <= cfg_open;
        end
        rd_rate_reg    <= cfg_rd_rate;
        rd_depth_reg   <= cfg_rd_depth;
        wr_rate_reg    <= cfg_wr_rate;
        wr_depth_reg   <= cfg_wr_depth;
        port_mask_reg  <= cfg_port_mask;
        bank_mask0_reg <= cfg_bank_mask0;
        bank_mask1_reg <= cfg_bank_mask1;
    end

    // Select port and bank from address bits 38..7
    function port_of;
        input [31:0] bits;
        input [31:0] mask;
        begin
            port_of = ^(bits & mask);
        end
    endfunction

    reg [`BW_NRD-1:0]   rd_port;
    reg [`BW_NRD*2-1:0] rd_bank;
    reg [`BW_NWR-1:0]   wr_port;

    always @* begin : map_reads
        integer lane;

        for (lane = 0; lane < `BW_NRD; lane = lane + 1) begin
            rd_port[lane]          = port_of(s_rd_addr[lane * `BW_ADDR_W + 7 +: 32], port_mask_reg);
            rd_bank[lane * 2]      = port_of(s_rd_addr[lane * `BW_ADDR_W + 7 +: 32], bank_mask0_reg);
            rd_bank[lane * 2 + 1]  = port_of(s_rd_addr[lane * `BW_ADDR_W + 7 +: 32], bank_mask1_reg);
        end
        for (lane = 0; lane < `BW_NWR; lane = lane + 1) begin
            wr_port[lane] = port_of(s_wr_addr[lane * `BW_ADDR_W + 7 +: 32], port_mask_reg);
        end
    end

    // Accept reads when both ports have room for the lane, and drop those of a killed context
    wire [`BW_NRD-1:0] rd_room0;
    wire [`BW_NRD-1:0] rd_room1;
    reg  [`BW_NRD-1:0] rd_kill;
    reg  [`BW_NRD-1:0] rd_wait;
    wire [`BW_NCTX-1:0] rd_held;

    always @* begin : find_killed_reads
        integer lane;

        for (lane = 0; lane < `BW_NRD; lane = lane + 1) begin
            rd_kill[lane] = kill_reg[s_rd_ctx[lane * `BW_CTX_W +: `BW_CTX_W]];
            rd_wait[lane] = s_rd_valid[lane] && !rd_held[s_rd_ctx[lane * `BW_CTX_W +: `BW_CTX_W]];
        end
    end

    assign s_rd_ready = {`BW_NRD{rst_n}} & rd_room0 & rd_room1;

    wire [`BW_NRD-1:0] rd_keep = s_rd_valid & ~rd_kill;
    wire [`BW_NRD-1:0] rd_ins0 = rd_keep & ~rd_port;
    wire [`BW_NRD-1:0] rd_ins1 = rd_keep & rd_port;

    // Accept one burst per cycle from the granted lane. The grant and the room are registered
    // state only, so a burst's valid and address never reach the ready outputs. The grant moves
    // to the other lane when that lane waited in this cycle, so both lanes take turns.
    wire               wr_room0;
    wire               wr_room1;
    reg                wr_grant_reg;
    wire [`BW_NWR-1:0] lane_order_room;
    wire [1:0]         port_order_room;

    wire wr_lane = wr_grant_reg;
    wire wr_dest = wr_port[wr_lane];
    wire wr_fits = wr_room0 && wr_room1 && lane_order_room[wr_lane] && (&port_order_room);
    wire wr_take = rst_n && s_wr_valid[wr_lane] && wr_fits;

    assign s_wr_ready = (rst_n && wr_fits) ? ({{(`BW_NWR - 1){1'b0}}, 1'b1} << wr_lane) : {`BW_NWR{1'b0}};

    always @(posedge clk) begin
        if (!rst_n) begin
            wr_grant_reg <= 1'b0;
        end else if (s_wr_valid[!wr_lane]) begin
            wr_grant_reg <= !wr_lane;
        end
    end

    wire [`BW_CTX_W-1:0]   wr_ctx    = s_wr_ctx[wr_lane * `BW_CTX_W +: `BW_CTX_W];
    wire [`BW_ADDR_W-1:0]  wr_addr   = s_wr_addr[wr_lane * `BW_ADDR_W +: `BW_ADDR_W];
    wire [`BW_WRLEN_W-1:0] wr_len    = s_wr_len[wr_lane * `BW_WRLEN_W +: `BW_WRLEN_W];
    wire [`BW_TAG_W-1:0]   wr_tag    = s_wr_tag[wr_lane * `BW_TAG_W +: `BW_TAG_W];
    wire [`BW_QOS_W-1:0]   wr_qos    = s_wr_qos[wr_lane * `BW_QOS_W +: `BW_QOS_W];
    wire [`BW_USER_W-1:0]  wr_stream = s_wr_stream[wr_lane * `BW_USER_W +: `BW_USER_W];
    wire [`BW_REQ_W-1:0]   wr_req    = {{(`BW_REQ_W - 1){1'b0}}, wr_lane};

    // Read buckets hold descriptor, colptr and weight reads when nothing is free
    wire [`BW_NCTX-1:0] held_soon;
    reg  [`BW_NCTX-1:0] wr_debt_reg;
    reg  [`BW_NCTX-1:0] rd_held_reg;

    wire [`BW_NCTX-1:0] busy0;
    wire [`BW_NCTX-1:0] busy1;

    bw_marb_port #(
        .RD_ENTRIES (RD_ENTRIES),
        .WR_ENTRIES (WR_ENTRIES)
    ) u_port0 (
        .clk         (clk),
        .rst_n       (rst_n),
        .ctx_kill    (kill_reg),
        .rd_held     (rd_held),
        .kill_next   (ctx_kill),
        .held_next   (held_soon),
        .aging_next  (cfg_aging),
        .s_rd_wait   (rd_wait),
        .s_rd_valid  (rd_ins0 & s_rd_ready),
        .s_rd_room   (rd_room0),
        .s_rd_ctx    (s_rd_ctx),
        .s_rd_addr   (s_rd_addr),
        .s_rd_two    (s_rd_two),
        .s_rd_tag    (s_rd_tag),
        .s_rd_qos    (s_rd_qos),
        .s_rd_stream (s_rd_stream),
        .s_rd_bank   (rd_bank),
        .s_wr_valid  (wr_take && !wr_dest),
        .s_wr_room   (wr_room0),
        .s_wr_ctx    (wr_ctx),
        .s_wr_addr   (wr_addr),
        .s_wr_len    (wr_len),
        .s_wr_req    (wr_req),
        .s_wr_tag    (wr_tag),
        .s_wr_qos    (wr_qos),
        .s_wr_stream (wr_stream),
        .m_ar_valid  (m_ar0_valid),
        .m_ar_ready  (m_ar0_ready),
        .m_ar_addr   (m_ar0_addr),
        .m_ar_two    (m_ar0_two),
        .m_ar_ctx    (m_ar0_ctx),
        .m_ar_req    (m_ar0_req),
        .m_ar_tag    (m_ar0_tag),
        .m_ar_qos    (m_ar0_qos),
        .m_ar_stream (m_ar0_stream),
        .m_aw_valid  (m_aw0_valid),
        .m_aw_ready  (m_aw0_ready),
        .m_aw_addr   (m_aw0_addr),
        .m_aw_len    (m_aw0_len),
        .m_aw_ctx    (m_aw0_ctx),
        .m_aw_req    (m_aw0_req),
        .m_aw_tag    (m_aw0_tag),
        .m_aw_qos    (m_aw0_qos),
        .m_aw_stream (m_aw0_stream),
        .ctx_busy    (busy0)
    );

    bw_marb_port #(
        .RD_ENTRIES (RD_ENTRIES),
        .WR_ENTRIES (WR_ENTRIES)
    ) u_port1 (
        .clk         (clk),
        .rst_n       (rst_n),
        .ctx_kill    (kill_reg),
        .rd_held     (rd_held),
        .kill_next   (ctx_kill),
        .held_next   (held_soon),
        .aging_next  (cfg_aging),
        .s_rd_wait   (rd_wait),
        .s_rd_valid  (rd_ins1 & s_rd_ready),
        .s_rd_room   (rd_room1),
        .s_rd_ctx    (s_rd_ctx),
        .s_rd_addr   (s_rd_addr),
        .s_rd_two    (s_rd_two),
        .s_rd_tag    (s_rd_tag),
        .s_rd_qos    (s_rd_qos),
        .s_rd_stream (s_rd_stream),
        .s_rd_bank   (rd_bank),
        .s_wr_valid  (wr_take && wr_dest),
        .s_wr_room   (wr_room1),
        .s_wr_ctx    (wr_ctx),
        .s_wr_addr   (wr_addr),
        .s_wr_len    (wr_len),
        .s_wr_req    (wr_req),
        .s_wr_tag    (wr_tag),
        .s_wr_qos    (wr_qos),
        .s_wr_stream (wr_stream),
        .m_ar_valid  (m_ar1_valid),
        .m_ar_ready  (m_ar1_ready),
        .m_ar_addr   (m_ar1_addr),
        .m_ar_two    (m_ar1_two),
        .m_ar_ctx    (m_ar1_ctx),
        .m_ar_req    (m_ar1_req),
        .m_ar_tag    (m_ar1_tag),
        .m_ar_qos    (m_ar1_qos),
        .m_ar_stream (m_ar1_stream),
        .m_aw_valid  (m_aw1_valid),
        .m_aw_ready  (m_aw1_ready),
        .m_aw_addr   (m_aw1_addr),
        .m_aw_len    (m_aw1_len),
        .m_aw_ctx    (m_aw1_ctx),
        .m_aw_req    (m_aw1_req),
        .m_aw_tag    (m_aw1_tag),
        .m_aw_qos    (m_aw1_qos),
        .m_aw_stream (m_aw1_stream),
        .ctx_busy    (busy1)
    );

    // Record where each burst's data goes: the port per write lane, the lane per port.
    // Bursts issue on each port in acceptance order, so both orders agree with one total order and
    // the oldest burst without data is always at the head of its lane and of its port.
    wire [`BW_NWR-1:0] lane_order_valid;
    wire [`BW_NWR-1:0] lane_order_port;
    wire [1:0]         port_order_valid;
    wire [1:0]         port_order_lane;
    wire [`BW_NWR-1:0] lane_done;
    wire [1:0]         port_done;

    genvar g;
    generate
        for (g = 0; g < `BW_NWR; g = g + 1) begin : g_lane_order
            wire [$clog2(ORDER_DEPTH+1)-1:0] level_unused;

            bw_fifo #(
                .WIDTH (1),
                .DEPTH (ORDER_DEPTH)
            ) u_lane_order (
                .clk     (clk),
                .rst_n   (rst_n),
                .s_valid (wr_take && wr_lane == g),
                .s_ready (lane_order_room[g]),
                .s_data  (wr_dest),
                .m_valid (lane_order_valid[g]),
                .m_ready (lane_done[g]),
                .m_data  (lane_order_port[g]),
                .level   (level_unused)
            );
        end

        for (g = 0; g < 2; g = g + 1) begin : g_port_order
            wire [$clog2(ORDER_DEPTH+1)-1:0] level_unused;

            bw_fifo #(
                .WIDTH (1),
                .DEPTH (ORDER_DEPTH)
            ) u_port_order (
                .clk     (clk),
                .rst_n   (rst_n),
                .s_valid (wr_take && wr_dest == g),
                .s_ready (port_order_room[g]),
                .s_data  (wr_lane),
                .m_valid (port_order_valid[g]),
                .m_ready (port_done[g]),
                .m_data  (port_order_lane[g]),
                .level   (level_unused)
            );
        end
    endgenerate

    // Pass data beats from the lane at the head of each port
    wire lane_for0 = port_order_lane[0];
    wire lane_for1 = port_order_lane[1];

    wire flow0 = rst_n && port_order_valid[0] && lane_order_valid[lane_for0] && !lane_order_port[lane_for0];
    wire flow1 = rst_n && port_order_valid[1] && lane_order_valid[lane_for1] && lane_order_port[lane_for1];

    assign m_w0_valid = flow0 && s_wd_valid[lane_for0];
    assign m_w1_valid = flow1 && s_wd_valid[lane_for1];
    assign {m_w0_data, m_w0_strb, m_w0_last} = {s_wd_data[lane_for0 * `BW_DATA_W +: `BW_DATA_W],
                                                s_wd_strb[lane_for0 * `BW_STRB_W +: `BW_STRB_W],
                                                s_wd_last[lane_for0]};
    assign {m_w1_data, m_w1_strb, m_w1_last} = {s_wd_data[lane_for1 * `BW_DATA_W +: `BW_DATA_W],
                                                s_wd_strb[lane_for1 * `BW_STRB_W +: `BW_STRB_W],
                                                s_wd_last[lane_for1]};

    wire beat0 = m_w0_valid && m_w0_ready;
    wire beat1 = m_w1_valid && m_w1_ready;

    assign s_wd_ready = (flow0 ? ({{(`BW_NWR - 1){1'b0}}, m_w0_ready} << lane_for0) : {`BW_NWR{1'b0}}) |
                        (flow1 ? ({{(`BW_NWR - 1){1'b0}}, m_w1_ready} << lane_for1) : {`BW_NWR{1'b0}});

    assign port_done = {beat1 && m_w1_last, beat0 && m_w0_last};
    assign lane_done = ((beat0 && m_w0_last) ? ({{(`BW_NWR - 1){1'b0}}, 1'b1} << lane_for0) : {`BW_NWR{1'b0}}) |
                       ((beat1 && m_w1_last) ? ({{(`BW_NWR - 1){1'b0}}, 1'b1} << lane_for1) : {`BW_NWR{1'b0}});

    // Register the requests issued on both ports and charge them one cycle later, which keeps the
    // tracker's ready off the bucket adders
    reg                   rd_fire0;
    reg                   rd_fire1;
    reg                   wr_fire0;
    reg                   wr_fire1;
    reg [`BW_CTX_W-1:0]   rd_ctx0;
    reg [`BW_CTX_W-1:0]   rd_ctx1;
    reg [`BW_CTX_W-1:0]   wr_ctx0;
    reg [`BW_CTX_W-1:0]   wr_ctx1;
    reg                   rd_two0;
    reg                   rd_two1;
    reg                   rd_resv0;
    reg                   rd_resv1;
    reg [`BW_WRLEN_W-1:0] wr_len0;
    reg [`BW_WRLEN_W-1:0] wr_len1;

    // Edge and gather reads spend beats reserved at dispatch
    wire issue_resv0 = (m_ar0_req == `BW_RD_EDGE) || (m_ar0_req == `BW_RD_GATHER);
    wire issue_resv1 = (m_ar1_req == `BW_RD_EDGE) || (m_ar1_req == `BW_RD_GATHER);

    always @(posedge clk) begin
        if (!rst_n) begin
            rd_fire0 <= 1'b0;
            rd_fire1 <= 1'b0;
            wr_fire0 <= 1'b0;
            wr_fire1 <= 1'b0;
        end else begin
            rd_fire0 <= m_ar0_valid && m_ar0_ready;
            rd_fire1 <= m_ar1_valid && m_ar1_ready;
            wr_fire0 <= m_aw0_valid && m_aw0_ready;
            wr_fire1 <= m_aw1_valid && m_aw1_ready;
        end
        rd_ctx0 <= m_ar0_ctx;
        rd_ctx1 <= m_ar1_ctx;
        wr_ctx0 <= m_aw0_ctx;
        wr_ctx1 <= m_aw1_ctx;
        rd_two0 <= m_ar0_two;
        rd_two1 <= m_ar1_two;
        wr_len0 <= m_aw0_len;
        wr_len1 <= m_aw1_len;
        rd_resv0 <= issue_resv0;
        rd_resv1 <= issue_resv1;
    end

    // Refill every 16 cycles
    reg [3:0] tick_count_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            tick_count_reg <= 4'd0;
        end else begin
            tick_count_reg <= tick_count_reg + 1'b1;
        end
    end

    wire refill = (tick_count_reg == 4'hF);

    reg [LEVEL_W-1:0] rd_level_reg [0:`BW_NCTX-1];
    reg [LEVEL_W-1:0] wr_level_reg [0:`BW_NCTX-1];
    reg [AVAIL_W-1:0] rd_resv_reg  [0:`BW_NCTX-1];
    reg [AVAIL_W-1:0] rd_avail_reg [0:`BW_NCTX-1];

    generate
        for (g = 0; g < `BW_NCTX; g = g + 1) begin : g_bucket
            wire [5:0]  rd_rate  = rd_rate_reg[g * 6 +: 6];
            wire [5:0]  wr_rate  = wr_rate_reg[g * 6 +: 6];
            wire [15:0] rd_depth = rd_depth_reg[g * 16 +: 16];
            wire [15:0] wr_depth = wr_depth_reg[g * 16 +: 16];

            wire [1:0] beats0 = rd_two0 ? 2'd2 : 2'd1;
            wire [1:0] beats1 = rd_two1 ? 2'd2 : 2'd1;
            wire       mine0  = rd_fire0 && (rd_ctx0 == g);
            wire       mine1  = rd_fire1 && (rd_ctx1 == g);
            wire [2:0] rd_spent = (mine0 ? {1'b0, beats0} : 3'd0) + (mine1 ? {1'b0, beats1} : 3'd0);
            wire [2:0] rd_resv_spent = ((mine0 && rd_resv0) ? {1'b0, beats0} : 3'd0) +
                                       ((mine1 && rd_resv1) ? {1'b0, beats1} : 3'd0);
            wire [5:0] wr_spent = ((wr_fire0 && wr_ctx0 == g) ? {1'b0, wr_len0} + 6'd1 : 6'd0) +
                                  ((wr_fire1 && wr_ctx1 == g) ? {1'b0, wr_len1} + 6'd1 : 6'd0);

            wire [LEVEL_W-1:0] rd_cap = {{(LEVEL_W - 16){1'b0}}, rd_depth};
            wire [LEVEL_W-1:0] wr_cap = {{(LEVEL_W - 16){1'b0}}, wr_depth};

            wire [LEVEL_W-1:0] rd_sum = rd_level_reg[g] - {{(LEVEL_W - 3){1'b0}}, rd_spent} +
                                        (refill ? {{(LEVEL_W - 6){1'b0}}, rd_rate} : {LEVEL_W{1'b0}});
            wire [LEVEL_W-1:0] wr_sum = wr_level_reg[g] - {{(LEVEL_W - 6){1'b0}}, wr_spent} +
                                        (refill ? {{(LEVEL_W - 6){1'b0}}, wr_rate} : {LEVEL_W{1'b0}});

            // Keep a bucket at its depth when the rate is unlimited or the context is closed, and
            // never above it, so a reopened context starts with full buckets
            wire closed  = !open_reg[g];
            wire rd_over = !rd_sum[LEVEL_W-1] && (rd_sum > rd_cap);
            wire wr_over = !wr_sum[LEVEL_W-1] && (wr_sum > wr_cap);
            wire rd_free = (rd_rate == 6'd0);

            // Reserved beats fall with every edge or gather beat, are cut to what the work
            // units still in flight reserved at each retire, and rise with each reservation
            wire resv_here   = s_resv_valid && (s_resv_ctx == g);
            wire refund_here = s_refund_valid && (s_refund_ctx == g);
            wire [AVAIL_W-1:0] resv_spent = {{(AVAIL_W - 3){1'b0}}, rd_resv_spent};
            wire [AVAIL_W-1:0] resv_used = (rd_resv_reg[g] > resv_spent) ?
                                           rd_resv_reg[g] - resv_spent : {AVAIL_W{1'b0}};
            wire [AVAIL_W-1:0] resv_cut = (refund_here && (s_refund_left < resv_used)) ?
                                          s_refund_left : resv_used;
            wire [AVAIL_W-1:0] resv_next = resv_cut + (resv_here ? s_resv_beats : {AVAIL_W{1'b0}});
            wire [AVAIL_W-1:0] resv_new  = resv_here ? s_resv_beats : {AVAIL_W{1'b0}};

            // Free beats are the registered level less the registered reserved beats and any
            // reservation of this cycle, so bw_cmd sees a reservation as soon as before
            wire signed [AVAIL_W+1:0] level_wide = $signed({{(AVAIL_W + 2 - LEVEL_W){rd_level_reg[g][LEVEL_W-1]}},
                                                            rd_level_reg[g]});
            wire signed [AVAIL_W+1:0] avail_wide = level_wide - $signed({2'b00, rd_resv_reg[g]}) -
                                                   $signed({2'b00, resv_new});

            // Report a full bucket as it is, so a work unit as large as the depth can still go
            wire avail_full = (rd_level_reg[g] == rd_cap) && (rd_resv_reg[g] == {AVAIL_W{1'b0}}) && !resv_here;
            wire signed [AVAIL_W+1:0] report_wide = level_wide - $signed({2'b00, rd_resv_reg[g]}) -
                                                    $signed({2'b00, resv_new}) -
                                                    (avail_full ? {(AVAIL_W + 2){1'b0}} :
                                                                  $signed({2'b00, BLIND}));

            // Saturate to the output width
            wire report_low  = report_wide < -$signed({3'b001, {(AVAIL_W - 1){1'b0}}});
            wire report_high = report_wide > $signed({3'b000, {(AVAIL_W - 1){1'b1}}});
            wire [AVAIL_W-1:0] avail_next = rd_free ? {1'b0, {(AVAIL_W - 1){1'b1}}} :
                                            report_low ? {1'b1, {(AVAIL_W - 1){1'b0}}} :
                                            report_high ? {1'b0, {(AVAIL_W - 1){1'b1}}} :
                                            report_wide[AVAIL_W-1:0];

            // Hold the other reads from the next cycle while the free beats are below the slack
            wire held_next = !rd_free && (avail_wide < $signed({2'b00, SLACK}));
            assign rd_held[g]   = rd_held_reg[g];
            assign held_soon[g] = held_next;
            assign rd_avail[g * AVAIL_W +: AVAIL_W] = rd_avail_reg[g];

            always @(posedge clk) begin
                if (!rst_n) begin
                    rd_level_reg[g] <= {LEVEL_W{1'b0}};
                    wr_level_reg[g] <= {LEVEL_W{1'b0}};
                    rd_resv_reg[g]  <= {AVAIL_W{1'b0}};
                    rd_avail_reg[g] <= {AVAIL_W{1'b0}};
                    rd_held_reg[g]  <= 1'b1;
                    wr_debt_reg[g]  <= 1'b0;
                end else begin
                    if (rd_free || rd_over || closed) begin
                        rd_level_reg[g] <= rd_cap;
                    end else begin
                        rd_level_reg[g] <= rd_sum;
                    end
                    if (wr_rate == 6'd0 || wr_over || closed) begin
                        wr_level_reg[g] <= wr_cap;
                    end else begin
                        wr_level_reg[g] <= wr_sum;
                    end
                    if (kill_reg[g] || rd_free || closed) begin
                        rd_resv_reg[g]  <= {AVAIL_W{1'b0}};
                    end else begin
                        rd_resv_reg[g]  <= resv_next;
                    end
                    rd_avail_reg[g] <= avail_next;
                    rd_held_reg[g]  <= held_next;
                    wr_debt_reg[g]  <= wr_level_reg[g][LEVEL_W-1];
                end
            end
        end
    endgenerate

    assign wr_debt = wr_debt_reg;

    // Report contexts with nothing queued, counting the requests accepted in this cycle
    reg [`BW_NCTX-1:0] idle_reg;
    reg [`BW_NCTX-1:0] taking;

    always @* begin : find_taken
        integer lane;

        taking = {`BW_NCTX{1'b0}};
        for (lane = 0; lane < `BW_NRD; lane = lane + 1) begin
            if (rd_keep[lane] && s_rd_ready[lane]) begin
                taking[s_rd_ctx[lane * `BW_CTX_W +: `BW_CTX_W]] = 1'b1;
            end
        end
        if (wr_take) begin
            taking[wr_ctx] = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            idle_reg <= {`BW_NCTX{1'b0}};
        end else begin
            idle_reg <= ~(busy0 | busy1 | taking);
        end
    end

    assign idle = idle_reg;

endmodule
