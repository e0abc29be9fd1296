// Command unit
`include "bw_defs.vh"

module bw_cmd (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    cfg_open,
    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX*8-1:0]                  cfg_weight,
    input  wire [`BW_NCTX*`BW_OFF_W-1:0]          cfg_ring_base,
    input  wire [`BW_NCTX*`BW_RING_W-1:0]         cfg_ring_size,
    input  wire [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    input  wire [15:0]                            cfg_quantum,
    input  wire [`BW_WU_CAP_W-1:0]                cfg_wu_cap,

    // Doorbells and ring state
    input  wire                                   db_valid,
    input  wire [`BW_CTX_W-1:0]                   db_ctx,
    input  wire [`BW_RING_W-1:0]                  db_tail,
    output wire [`BW_NCTX*`BW_RING_W-1:0]         ring_head,
    output wire [`BW_NCTX-1:0]                    ctx_busy,

    // Descriptor reads
    output wire                                   m_ring_rd_valid,
    input  wire                                   m_ring_rd_ready,
    output wire [`BW_CTX_W-1:0]                   m_ring_rd_ctx,
    output wire [1:0]                             m_ring_rd_win,
    output wire [`BW_OFF_W-1:0]                   m_ring_rd_offset,
    output wire                                   m_ring_rd_two,
    output wire [`BW_TAG_W-1:0]                   m_ring_rd_tag,
    input  wire                                   s_ring_rsp0_valid,
    input  wire [`BW_CTX_W-1:0]                   s_ring_rsp0_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_ring_rsp0_tag,
    input  wire                                   s_ring_rsp0_beat,
    input  wire                                   s_ring_rsp0_err,
    input  wire [`BW_DATA_W-1:0]                  s_ring_rsp0_data,
    input  wire                                   s_ring_rsp1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_ring_rsp1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_ring_rsp1_tag,
    input  wire                                   s_ring_rsp1_beat,
    input  wire                                   s_ring_rsp1_err,
    input  wire [`BW_DATA_W-1:0]                  s_ring_rsp1_data,

    // Planner colptr reads
    output wire                                   m_plan_rd_valid,
    input  wire                                   m_plan_rd_ready,
    output wire [`BW_CTX_W-1:0]                   m_plan_rd_ctx,
    output wire [1:0]                             m_plan_rd_win,
    output wire [`BW_OFF_W-1:0]                   m_plan_rd_offset,
    output wire                                   m_plan_rd_two,
    output wire [`BW_TAG_W-1:0]                   m_plan_rd_tag,
    input  wire                                   s_plan_rsp0_valid,
    input  wire [`BW_CTX_W-1:0]                   s_plan_rsp0_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_plan_rsp0_tag,
    input  wire                                   s_plan_rsp0_beat,
    input  wire                                   s_plan_rsp0_err,
    input  wire [`BW_DATA_W-1:0]                  s_plan_rsp0_data,
    input  wire                                   s_plan_rsp1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_plan_rsp1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_plan_rsp1_tag,
    input  wire                                   s_plan_rsp1_beat,
    input  wire                                   s_plan_rsp1_err,
    input  wire [`BW_DATA_W-1:0]                  s_plan_rsp1_data,

    // Work units to bw_edge
    output wire                                   m_wu_valid,
    input  wire                                   m_wu_ready,
    output wire [`BW_WUI_W-1:0]                   m_wu_info,

    // Aggregation-buffer halves
    input  wire [1:0]                             half_free,
    output wire                                   m_ivopen_valid,
    output wire                                   m_ivopen_half,
    output wire [`BW_WUI_W-1:0]                   m_ivopen_info,

    // Retire reports from bw_agg
    input  wire                                   s_retire_valid,
    input  wire [`BW_CTX_W-1:0]                   s_retire_ctx,
    input  wire [`BW_CHARGE_W-1:0]                s_retire_est,
    input  wire                                   s_retire_bound,
    input  wire [`BW_CHARGE_W-1:0]                s_retire_cycles,

    // Layer completions from bw_post
    input  wire                                   done_valid,
    input  wire [`BW_CTX_W-1:0]                   done_ctx,

    // Token debt from bw_marb
    input  wire [`BW_NCTX-1:0]                    rd_debt,
    input  wire [`BW_NCTX-1:0]                    wr_debt,

    output wire                                   fault_valid,
    output wire [`BW_CTX_W-1:0]                   fault_ctx,
    output wire [`BW_FAULT_W-1:0]                 fault_code,
    output wire [`BW_ADDR_W-1:0]                  fault_addr,

    output wire [`BW_NCTX-1:0]                    idle
);

endmodule
