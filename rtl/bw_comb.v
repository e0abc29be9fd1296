// Combination engine
`include "bw_defs.vh"

module bw_comb (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Ready intervals from bw_pipe
    input  wire                                   s_iv_valid,
    output wire                                   s_iv_ready,
    input  wire                                   s_iv_half,
    input  wire [`BW_WUI_W-1:0]                   s_iv_info,

    // Row reads from bw_pipe
    output wire                                   m_cr_valid,
    input  wire                                   m_cr_ready,
    output wire                                   m_cr_half,
    output wire [`BW_VOFF_W-1:0]                  m_cr_vertex,
    output wire [4:0]                             m_cr_group,
    input  wire                                   s_cr_valid,
    input  wire [`BW_PIPE_ELEMS*`BW_ACC_W-1:0]    s_cr_data,
    input  wire [`BW_VTX_W-1:0]                   s_cr_count,

    // Half release to bw_pipe
    output wire                                   m_release_valid,
    output wire                                   m_release_half,

    // Weight and bias reads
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

    // Accumulator tiles to bw_post
    output wire                                   m_tile_valid,
    input  wire                                   m_tile_ready,
    output wire [`BW_WUI_W-1:0]                   m_tile_info,
    output wire [`BW_VTX_W-1:0]                   m_tile_vertex,
    output wire [`BW_FLEN_W-1:0]                  m_tile_col,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      m_tile_data,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      m_tile_bias,
    output wire                                   m_tile_iv_last,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
