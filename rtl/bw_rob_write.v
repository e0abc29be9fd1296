// Write path of one port tracker
`include "bw_defs.vh"

module bw_rob_write #(
    parameter WR_DEPTH    = 32,
    parameter BURST_DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input wire [`BW_NCTX-1:0] ctx_kill,

    // Bursts and data from bw_marb
    input  wire                   s_aw_valid,
    output wire                   s_aw_ready,
    input  wire [ `BW_ADDR_W-1:0] s_aw_addr,
    input  wire [`BW_WRLEN_W-1:0] s_aw_len,
    input  wire [  `BW_CTX_W-1:0] s_aw_ctx,
    input  wire [  `BW_REQ_W-1:0] s_aw_req,
    input  wire [  `BW_TAG_W-1:0] s_aw_tag,
    input  wire [  `BW_QOS_W-1:0] s_aw_qos,
    input  wire [ `BW_USER_W-1:0] s_aw_stream,
    input  wire                   s_w_valid,
    output wire                   s_w_ready,
    input  wire [ `BW_DATA_W-1:0] s_w_data,
    input  wire [ `BW_STRB_W-1:0] s_w_strb,
    input  wire                   s_w_last,

    // AXI4 write channels
    output wire [   `BW_ID_W-1:0] m_axi_awid,
    output wire [ `BW_ADDR_W-1:0] m_axi_awaddr,
    output wire [            7:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,
    output wire [  `BW_QOS_W-1:0] m_axi_awqos,
    output wire [ `BW_USER_W-1:0] m_axi_awuser,
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [ `BW_DATA_W-1:0] m_axi_wdata,
    output wire [ `BW_STRB_W-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    input  wire [            1:0] m_axi_bresp,
    input  wire                   m_axi_bvalid,

    // Write acknowledgements, no backpressure
    output wire                   m_wb_valid,
    output wire [  `BW_REQ_W-1:0] m_wb_req,
    output wire [  `BW_CTX_W-1:0] m_wb_ctx,
    output wire [  `BW_TAG_W-1:0] m_wb_tag,
    output wire                   m_wb_err,

    // Burst taken, a dropped burst's last beat taken, and the burst whose response arrives,
    // for counts and faults
    output wire                   aw_take,
    output wire                   drop_done,
    output wire [  `BW_CTX_W-1:0] drop_ctx,
    output wire                   b_ok,
    output wire [  `BW_REQ_W-1:0] track_req,
    output wire [  `BW_CTX_W-1:0] track_ctx,
    output wire [ `BW_ADDR_W-1:0] track_addr
);

    localparam AW_W    = `BW_ADDR_W + `BW_WRLEN_W + `BW_QOS_W + `BW_USER_W;
    localparam W_W     = `BW_DATA_W + `BW_STRB_W + 1;
    localparam TRACK_W = `BW_REQ_W + `BW_CTX_W + `BW_TAG_W + `BW_ADDR_W;

    localparam [`BW_REQ_W-1:0] REQ_RECORD = {{(`BW_REQ_W - 1){1'b0}}, `BW_WR_HOST};

    // Accept write bursts
    wire aw_skid_ready;
    wire track_ready;
    wire burst_ready;
    assign aw_take = s_aw_valid && s_aw_ready;

    assign s_aw_ready = rst_n && aw_skid_ready && track_ready && burst_ready;

    // Drop a completion record whose context is killed when it is taken. It never reaches the
    // port and gets no response, so bw_host does not count it. A record taken before the kill
    // keeps its strobes and is counted when its response arrives.
    wire aw_record = (s_aw_req == REQ_RECORD);
    wire aw_drop   = aw_record && ctx_kill[s_aw_ctx];
    wire aw_issue  = aw_take && !aw_drop;

    wire [AW_W-1:0] aw_out;
    wire            aw_out_valid;

    bw_skid #(
        .WIDTH (AW_W)
    ) u_aw_skid (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (aw_issue),
        .s_ready (aw_skid_ready),
        .s_data  ({s_aw_addr, s_aw_len, s_aw_qos, s_aw_stream}),
        .m_valid (aw_out_valid),
        .m_ready (m_axi_awready),
        .m_data  (aw_out)
    );

    wire [`BW_WRLEN_W-1:0] aw_out_len;

    assign {m_axi_awaddr, aw_out_len, m_axi_awqos, m_axi_awuser} = aw_out;
    assign m_axi_awvalid = aw_out_valid && rst_n;
    assign m_axi_awid    = {`BW_ID_W{1'b0}};
    assign m_axi_awlen   = {{(8 - `BW_WRLEN_W){1'b0}}, aw_out_len};
    assign m_axi_awsize  = 3'd6;
    assign m_axi_awburst = 2'b01;
    assign m_axi_awcache = 4'b0011;
    assign m_axi_awprot  = 3'b000;

    // Queue the context of each burst for its data beats
    wire                 burst_valid;
    wire [`BW_CTX_W-1:0] burst_ctx;
    wire                 burst_record;
    wire                 burst_drop;
    wire                 w_skid_ready;
    wire                 w_take = s_w_valid && s_w_ready;

    wire [$clog2(BURST_DEPTH+1)-1:0] burst_level;
    wire [$clog2(WR_DEPTH+1)-1:0]    track_level;

    bw_fifo #(
        .WIDTH (`BW_CTX_W + 2),
        .DEPTH (BURST_DEPTH)
    ) u_burst_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (aw_take),
        .s_ready (burst_ready),
        .s_data  ({aw_drop, aw_record, s_aw_ctx}),
        .m_valid (burst_valid),
        .m_ready (w_take && s_w_last),
        .m_data  ({burst_drop, burst_record, burst_ctx}),
        .level   (burst_level)
    );

    assign s_w_ready = rst_n && (w_skid_ready || burst_drop) && burst_valid;

    assign drop_done = w_take && s_w_last && burst_drop;
    assign drop_ctx  = burst_ctx;

    // Send data beats, with no strobes once an output burst's context is killed
    wire                  w_out_valid;
    wire                  w_blank = ctx_kill[burst_ctx] && !burst_record;
    wire [`BW_STRB_W-1:0] w_strb  = w_blank ? {`BW_STRB_W{1'b0}} : s_w_strb;

    bw_skid #(
        .WIDTH (W_W)
    ) u_w_skid (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (w_take && !burst_drop),
        .s_ready (w_skid_ready),
        .s_data  ({s_w_data, w_strb, s_w_last}),
        .m_valid (w_out_valid),
        .m_ready (m_axi_wready),
        .m_data  ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
    );

    assign m_axi_wvalid = w_out_valid && rst_n;

    // Track bursts until their response, which comes back in order on the single write ID
    wire                  track_valid;
    wire [`BW_TAG_W-1:0]  track_tag;

    assign b_ok = m_axi_bvalid && track_valid;

    bw_fifo #(
        .WIDTH (TRACK_W),
        .DEPTH (WR_DEPTH)
    ) u_track_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (aw_issue),
        .s_ready (track_ready),
        .s_data  ({s_aw_req, s_aw_ctx, s_aw_tag, s_aw_addr}),
        .m_valid (track_valid),
        .m_ready (b_ok),
        .m_data  ({track_req, track_ctx, track_tag, track_addr}),
        .level   (track_level)
    );

    // Route write responses
    reg                 wb_valid_reg;
    reg [`BW_REQ_W-1:0] wb_req_reg;
    reg [`BW_CTX_W-1:0] wb_ctx_reg;
    reg [`BW_TAG_W-1:0] wb_tag_reg;
    reg                 wb_err_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            wb_valid_reg <= 1'b0;
        end else begin
            wb_valid_reg <= b_ok;
        end
        wb_req_reg <= track_req;
        wb_ctx_reg <= track_ctx;
        wb_tag_reg <= track_tag;
        wb_err_reg <= m_axi_bresp[1];
    end

    assign m_wb_valid = wb_valid_reg && rst_n;
    assign m_wb_req   = wb_req_reg;
    assign m_wb_ctx   = wb_ctx_reg;
    assign m_wb_tag   = wb_tag_reg;
    assign m_wb_err   = wb_err_reg;

    // Only bit 1 of a response tells an error
    wire unused_inputs = &{1'b0, m_axi_bresp[0], burst_level, track_level};

endmodule
