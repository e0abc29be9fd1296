// Memory protection unit
`include "bw_defs.vh"

module bw_mpu (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX*`BW_QOS_W-1:0]          cfg_qos,
    input  wire [`BW_NCTX*`BW_USER_W-1:0]         cfg_stream,
    input  wire [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    input  wire [`BW_NCTX*`BW_NWIN*`BW_WLEN_W-1:0] cfg_win_len,

    // Read requests, one lane per requester
    input  wire [`BW_NRD-1:0]                     s_rd_valid,
    output wire [`BW_NRD-1:0]                     s_rd_ready,
    input  wire [`BW_NRD*`BW_CTX_W-1:0]           s_rd_ctx,
    input  wire [`BW_NRD*2-1:0]                   s_rd_win,
    input  wire [`BW_NRD*`BW_OFF_W-1:0]           s_rd_offset,
    input  wire [`BW_NRD-1:0]                     s_rd_two,
    input  wire [`BW_NRD*`BW_TAG_W-1:0]           s_rd_tag,

    // Write requests, one lane per requester
    input  wire [`BW_NWR-1:0]                     s_wr_valid,
    output wire [`BW_NWR-1:0]                     s_wr_ready,
    input  wire [`BW_NWR*`BW_CTX_W-1:0]           s_wr_ctx,
    input  wire [`BW_NWR*`BW_OFF_W-1:0]           s_wr_offset,
    input  wire [`BW_NWR*`BW_WRLEN_W-1:0]         s_wr_len,
    input  wire [`BW_NWR*`BW_TAG_W-1:0]           s_wr_tag,
    input  wire [`BW_NWR-1:0]                     s_wd_valid,
    output wire [`BW_NWR-1:0]                     s_wd_ready,
    input  wire [`BW_NWR*`BW_DATA_W-1:0]          s_wd_data,
    input  wire [`BW_NWR*`BW_STRB_W-1:0]          s_wd_strb,
    input  wire [`BW_NWR-1:0]                     s_wd_last,

    // Checked reads to bw_marb
    output wire [`BW_NRD-1:0]                     m_rd_valid,
    input  wire [`BW_NRD-1:0]                     m_rd_ready,
    output wire [`BW_NRD*`BW_CTX_W-1:0]           m_rd_ctx,
    output wire [`BW_NRD*`BW_ADDR_W-1:0]          m_rd_addr,
    output wire [`BW_NRD-1:0]                     m_rd_two,
    output wire [`BW_NRD*`BW_TAG_W-1:0]           m_rd_tag,
    output wire [`BW_NRD*`BW_QOS_W-1:0]           m_rd_qos,
    output wire [`BW_NRD*`BW_USER_W-1:0]          m_rd_stream,

    // Checked writes to bw_marb
    output wire [`BW_NWR-1:0]                     m_wr_valid,
    input  wire [`BW_NWR-1:0]                     m_wr_ready,
    output wire [`BW_NWR*`BW_CTX_W-1:0]           m_wr_ctx,
    output wire [`BW_NWR*`BW_ADDR_W-1:0]          m_wr_addr,
    output wire [`BW_NWR*`BW_WRLEN_W-1:0]         m_wr_len,
    output wire [`BW_NWR*`BW_TAG_W-1:0]           m_wr_tag,
    output wire [`BW_NWR*`BW_QOS_W-1:0]           m_wr_qos,
    output wire [`BW_NWR*`BW_USER_W-1:0]          m_wr_stream,
    output wire [`BW_NWR-1:0]                     m_wd_valid,
    input  wire [`BW_NWR-1:0]                     m_wd_ready,
    output wire [`BW_NWR*`BW_DATA_W-1:0]          m_wd_data,
    output wire [`BW_NWR*`BW_STRB_W-1:0]          m_wd_strb,
    output wire [`BW_NWR-1:0]                     m_wd_last,

    output wire                                   fault_valid,
    output wire [`BW_CTX_W-1:0]                   fault_ctx,
    output wire [`BW_FAULT_W-1:0]                 fault_code,
    output wire [`BW_ADDR_W-1:0]                  fault_addr,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
