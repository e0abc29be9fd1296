// Aggregation engine
`include "bw_defs.vh"

module bw_agg (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Edges with feature chunks from bw_gather
    input  wire                                   s_feat_valid,
    output wire                                   s_feat_ready,
    input  wire                                   s_feat_marker,
    input  wire [`BW_FEAT_BYTES*8-1:0]            s_feat_data,
    input  wire [2:0]                             s_feat_chunk,
    input  wire                                   s_feat_chunk_last,
    input  wire [`BW_VTX_W-1:0]                   s_feat_src,
    input  wire [`BW_VOFF_W-1:0]                  s_feat_dst,
    input  wire [15:0]                            s_feat_coef,
    input  wire                                   s_feat_self,
    input  wire                                   s_feat_run_first,
    input  wire                                   s_feat_run_last,
    input  wire                                   s_feat_dst_first,
    input  wire                                   s_feat_dst_last,
    input  wire [`BW_WUI_W-1:0]                   s_feat_info,

    // Row writes to bw_pipe
    output wire                                   m_pw_valid,
    input  wire                                   m_pw_ready,
    output wire                                   m_pw_half,
    output wire [`BW_CTX_W-1:0]                   m_pw_ctx,
    output wire [`BW_VOFF_W-1:0]                  m_pw_vertex,
    output wire [`BW_VOFF_W-1:0]                  m_pw_first,
    output wire [15:0]                            m_pw_mask,
    output wire [`BW_LANES*`BW_ACC_W-1:0]         m_pw_data,
    output wire                                   m_pw_final,
    output wire [`BW_VTX_W-1:0]                   m_pw_count,

    // Partial-row reads from bw_pipe
    output wire                                   m_pr_valid,
    input  wire                                   m_pr_ready,
    output wire                                   m_pr_half,
    output wire [`BW_CTX_W-1:0]                   m_pr_ctx,
    output wire [`BW_VOFF_W-1:0]                  m_pr_vertex,
    output wire [`BW_VOFF_W-1:0]                  m_pr_first,
    input  wire                                   s_pr_valid,
    input  wire [`BW_LANES*`BW_ACC_W-1:0]         s_pr_data,

    // Work-unit completion to bw_pipe
    output wire                                   m_wudone_valid,
    output wire [`BW_WUI_W-1:0]                   m_wudone_info,

    // Retire reports to bw_cmd
    output wire                                   m_retire_valid,
    output wire [`BW_CTX_W-1:0]                   m_retire_ctx,
    output wire [`BW_CHARGE_W-1:0]                m_retire_est,
    output wire                                   m_retire_bound,
    output wire [`BW_CHARGE_W-1:0]                m_retire_cycles,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
