// Memory arbiter
`include "bw_defs.vh"

module bw_marb (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX*6-1:0]                  cfg_rd_rate,
    input  wire [`BW_NCTX*16-1:0]                 cfg_rd_depth,
    input  wire [`BW_NCTX*6-1:0]                  cfg_wr_rate,
    input  wire [`BW_NCTX*16-1:0]                 cfg_wr_depth,
    input  wire [31:0]                            cfg_port_mask,
    input  wire [31:0]                            cfg_bank_mask0,
    input  wire [31:0]                            cfg_bank_mask1,
    input  wire [15:0]                            cfg_aging,
    input  wire [15:0]                            cfg_debt_floor,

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

    // Token debt flags to bw_cmd
    output wire [`BW_NCTX-1:0]                    rd_debt,
    output wire [`BW_NCTX-1:0]                    wr_debt,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
