// Post-processing and output unit
`include "bw_defs.vh"

module bw_post (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Accumulator tiles from bw_comb
    input  wire                                   s_tile_valid,
    output wire                                   s_tile_ready,
    input  wire [`BW_WUI_W-1:0]                   s_tile_info,
    input  wire [`BW_VTX_W-1:0]                   s_tile_vertex,
    input  wire [`BW_FLEN_W-1:0]                  s_tile_col,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      s_tile_data,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      s_tile_bias,
    input  wire                                   s_tile_iv_last,

    // Output writes
    output wire                                   m_wr_valid,
    input  wire                                   m_wr_ready,
    output wire [`BW_CTX_W-1:0]                   m_wr_ctx,
    output wire [`BW_OFF_W-1:0]                   m_wr_offset,
    output wire [`BW_WRLEN_W-1:0]                 m_wr_len,
    output wire [`BW_TAG_W-1:0]                   m_wr_tag,
    output wire                                   m_wd_valid,
    input  wire                                   m_wd_ready,
    output wire [`BW_DATA_W-1:0]                  m_wd_data,
    output wire [`BW_STRB_W-1:0]                  m_wd_strb,
    output wire                                   m_wd_last,
    input  wire                                   s_wb0_valid,
    input  wire [`BW_CTX_W-1:0]                   s_wb0_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_wb0_tag,
    input  wire                                   s_wb0_err,
    input  wire                                   s_wb1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_wb1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_wb1_tag,
    input  wire                                   s_wb1_err,

    // Layer completions to bw_host and bw_cmd
    output wire                                   m_done_valid,
    output wire [`BW_CTX_W-1:0]                   m_done_ctx,
    output wire [`BW_RING_W-1:0]                  m_done_ring_idx,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
