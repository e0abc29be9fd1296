// Feature gather unit
`include "bw_defs.vh"

module bw_gather (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Distinct source rows from bw_edge
    input  wire                                   s_row_valid,
    output wire                                   s_row_ready,
    input  wire [`BW_VTX_W-1:0]                   s_row_index,
    input  wire                                   s_row_win_last,
    input  wire [`BW_WUI_W-1:0]                   s_row_info,

    // Ordered edge stream from bw_edge
    input  wire                                   s_edge_valid,
    output wire                                   s_edge_ready,
    input  wire                                   s_edge_marker,
    input  wire [`BW_VTX_W-1:0]                   s_edge_src,
    input  wire [`BW_VOFF_W-1:0]                  s_edge_dst,
    input  wire [15:0]                            s_edge_coef,
    input  wire                                   s_edge_self,
    input  wire                                   s_edge_run_first,
    input  wire                                   s_edge_run_last,
    input  wire                                   s_edge_dst_first,
    input  wire                                   s_edge_dst_last,
    input  wire                                   s_edge_win_last,
    input  wire [`BW_WUI_W-1:0]                   s_edge_info,

    // Feature reads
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

    // Edges with feature chunks to bw_agg
    output wire                                   m_feat_valid,
    input  wire                                   m_feat_ready,
    output wire                                   m_feat_marker,
    output wire [`BW_FEAT_BYTES*8-1:0]            m_feat_data,
    output wire [2:0]                             m_feat_chunk,
    output wire                                   m_feat_chunk_last,
    output wire [`BW_VTX_W-1:0]                   m_feat_src,
    output wire [`BW_VOFF_W-1:0]                  m_feat_dst,
    output wire [15:0]                            m_feat_coef,
    output wire                                   m_feat_self,
    output wire                                   m_feat_run_first,
    output wire                                   m_feat_run_last,
    output wire                                   m_feat_dst_first,
    output wire                                   m_feat_dst_last,
    output wire [`BW_WUI_W-1:0]                   m_feat_info,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
