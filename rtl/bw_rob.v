// Read tracker and write tracker of one memory port
`include "bw_defs.vh"

module bw_rob (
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

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
