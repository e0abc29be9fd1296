// Edge unit
`include "bw_defs.vh"

module bw_edge (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,

    // Work units from bw_cmd
    input  wire                                   s_wu_valid,
    output wire                                   s_wu_ready,
    input  wire [`BW_WUI_W-1:0]                   s_wu_info,

    // Graph reads
    output wire                                   m_rd_valid,
    input  wire                                   m_rd_ready,
    output wire [`BW_CTX_W-1:0]                   m_rd_ctx,
    output wire [1:0]                             m_rd_win,
    output wire [`BW_OFF_W-1:0]                   m_rd_offset,
    output wire                                   m_rd_two,
    output wire [`BW_TAG_W-1:0]                   m_rd_tag,
    input  wire                                   s_rsp0_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp0_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp0_tag,
    input  wire                                   s_rsp0_beat,
    input  wire                                   s_rsp0_err,
    input  wire [`BW_DATA_W-1:0]                  s_rsp0_data,
    input  wire                                   s_rsp1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp1_tag,
    input  wire                                   s_rsp1_beat,
    input  wire                                   s_rsp1_err,
    input  wire [`BW_DATA_W-1:0]                  s_rsp1_data,

    // Distinct source rows to bw_gather
    output wire                                   m_row_valid,
    input  wire                                   m_row_ready,
    output wire [`BW_VTX_W-1:0]                   m_row_index,
    output wire                                   m_row_win_last,
    output wire [`BW_WUI_W-1:0]                   m_row_info,

    // Ordered edge stream to bw_gather
    output wire                                   m_edge_valid,
    input  wire                                   m_edge_ready,
    output wire                                   m_edge_marker,
    output wire [`BW_VTX_W-1:0]                   m_edge_src,
    output wire [`BW_VOFF_W-1:0]                  m_edge_dst,
    output wire [15:0]                            m_edge_coef,
    output wire                                   m_edge_self,
    output wire                                   m_edge_run_first,
    output wire                                   m_edge_run_last,
    output wire                                   m_edge_dst_first,
    output wire                                   m_edge_dst_last,
    output wire                                   m_edge_win_last,
    output wire [`BW_WUI_W-1:0]                   m_edge_info,

    output wire                                   fault_valid,
    output wire [`BW_CTX_W-1:0]                   fault_ctx,
    output wire [`BW_FAULT_W-1:0]                 fault_code,
    output wire [`BW_ADDR_W-1:0]                  fault_addr,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
