// Engine hand-off buffer
`include "bw_defs.vh"

module bw_pipe (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Half allocation by bw_cmd
    output wire [1:0]                             half_free,
    input  wire                                   s_ivopen_valid,
    input  wire                                   s_ivopen_half,
    input  wire [`BW_WUI_W-1:0]                   s_ivopen_info,

    // Row writes from bw_agg
    input  wire                                   s_pw_valid,
    output wire                                   s_pw_ready,
    input  wire                                   s_pw_half,
    input  wire [`BW_CTX_W-1:0]                   s_pw_ctx,
    input  wire [`BW_VOFF_W-1:0]                  s_pw_vertex,
    input  wire [`BW_VOFF_W-1:0]                  s_pw_first,
    input  wire [15:0]                            s_pw_mask,
    input  wire [`BW_LANES*`BW_ACC_W-1:0]         s_pw_data,
    input  wire                                   s_pw_final,
    input  wire [`BW_VTX_W-1:0]                   s_pw_count,

    // Partial-row reads from bw_agg
    input  wire                                   s_pr_valid,
    output wire                                   s_pr_ready,
    input  wire                                   s_pr_half,
    input  wire [`BW_CTX_W-1:0]                   s_pr_ctx,
    input  wire [`BW_VOFF_W-1:0]                  s_pr_vertex,
    input  wire [`BW_VOFF_W-1:0]                  s_pr_first,
    output wire                                   m_pr_valid,
    output wire [`BW_LANES*`BW_ACC_W-1:0]         m_pr_data,

    // Work-unit completion from bw_agg
    input  wire                                   s_wudone_valid,
    input  wire [`BW_WUI_W-1:0]                   s_wudone_info,

    // Ready intervals to bw_comb
    output wire                                   m_iv_valid,
    input  wire                                   m_iv_ready,
    output wire                                   m_iv_half,
    output wire [`BW_WUI_W-1:0]                   m_iv_info,

    // Row reads from bw_comb
    input  wire                                   s_cr_valid,
    output wire                                   s_cr_ready,
    input  wire                                   s_cr_half,
    input  wire [`BW_VOFF_W-1:0]                  s_cr_vertex,
    input  wire [4:0]                             s_cr_group,
    output wire                                   m_cr_valid,
    output wire [`BW_PIPE_ELEMS*`BW_ACC_W-1:0]    m_cr_data,
    output wire [`BW_VTX_W-1:0]                   m_cr_count,

    // Half release from bw_comb
    input  wire                                   s_release_valid,
    input  wire                                   s_release_half,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
