// Aggregation engine and hand-off buffer testbench top
`include "bw_defs.vh"

module bw_agg_tb (
    input wire                clk,
    input wire                rst_n,
    input wire [`BW_NCTX-1:0] ctx_kill,

    // Holds row writes back to exercise the engine's stall
    input wire pw_hold,

    input  wire                        s_feat_valid,
    output wire                        s_feat_ready,
    input  wire                        s_feat_marker,
    input  wire [`BW_BEAT_BYTES*8-1:0] s_feat_data,
    input  wire [                 2:0] s_feat_terms,
    input  wire [ `BW_AGG_CHUNK_W-1:0] s_feat_chunk,
    input  wire                        s_feat_chunk_last,
    input  wire [`BW_BEAT_TERMS*`BW_VTX_W-1:0] s_feat_src,
    input  wire [      `BW_VOFF_W-1:0] s_feat_dst,
    input  wire [`BW_BEAT_TERMS*16-1:0] s_feat_coef,
    input  wire [  `BW_BEAT_TERMS-1:0] s_feat_self,
    input  wire                        s_feat_run_first,
    input  wire                        s_feat_run_last,
    input  wire                        s_feat_dst_first,
    input  wire                        s_feat_dst_last,
    input  wire [       `BW_WUI_W-1:0] s_feat_info,
    input  wire                        s_feat_pair,
    input  wire [      `BW_VOFF_W-1:0] s_feat_pair_dst,
    input  wire [                 1:0] s_feat_pair_terms,
    input  wire                        s_feat_pair_dst_first,
    input  wire                        s_feat_pair_dst_last,
    input  wire                        s_feat_pair_run_last,

    output wire [          1:0] half_free,
    input  wire                 s_ivopen_valid,
    input  wire                 s_ivopen_half,
    input  wire [`BW_WUI_W-1:0] s_ivopen_info,

    output wire                 m_iv_valid,
    input  wire                 m_iv_ready,
    output wire                 m_iv_half,
    output wire [`BW_WUI_W-1:0] m_iv_info,

    input  wire                                s_cr_valid,
    output wire                                s_cr_ready,
    input  wire                                s_cr_half,
    input  wire [              `BW_VOFF_W-1:0] s_cr_vertex,
    input  wire [      `BW_PIPE_GROUP_W-1:0] s_cr_group,
    output wire                                m_cr_valid,
    output wire [`BW_PIPE_ELEMS*`BW_ACC_W-1:0] m_cr_data,
    output wire [               `BW_VTX_W-1:0] m_cr_count,

    input wire s_release_valid,
    input wire s_release_half,

    output wire                    m_retire_valid,
    output wire [   `BW_CTX_W-1:0] m_retire_ctx,
    output wire [`BW_CHARGE_W-1:0] m_retire_est,
    output wire                    m_retire_bound,
    output wire [`BW_CHARGE_W-1:0] m_retire_cycles,

    output wire [`BW_NCTX-1:0] agg_idle,
    output wire [`BW_NCTX-1:0] pipe_idle
);

  wire                           pw_valid;
  wire                           pw_ready;
  wire                           pw_half;
  wire [          `BW_CTX_W-1:0] pw_ctx;
  wire [         `BW_VOFF_W-1:0] pw_vertex;
  wire [         `BW_VOFF_W-1:0] pw_first;
  wire [      `BW_LANES/16-1:0] pw_mask;
  wire [`BW_LANES*`BW_ACC_W-1:0] pw_data;
  wire                           pw_final;
  wire [          `BW_VTX_W-1:0] pw_count;
  wire                           pw_pair;
  wire [         `BW_VOFF_W-1:0] pw_pair_vertex;
  wire                           pw_pair_final;
  wire [          `BW_VTX_W-1:0] pw_pair_count;
  wire                           pr_pair;
  wire [         `BW_VOFF_W-1:0] pr_pair_vertex;
  wire                           pr_valid;
  wire                           pr_ready;
  wire                           pr_half;
  wire [          `BW_CTX_W-1:0] pr_ctx;
  wire [         `BW_VOFF_W-1:0] pr_vertex;
  wire [         `BW_VOFF_W-1:0] pr_first;
  wire                           pr_rvalid;
  wire [`BW_LANES*`BW_ACC_W-1:0] pr_rdata;
  wire                           pipe_pw_ready;
  wire                           wudone_valid;
  wire [          `BW_WUI_W-1:0] wudone_info;

  assign pw_ready = pipe_pw_ready && !pw_hold;

  bw_agg u_agg (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_kill         (ctx_kill),
      .s_feat_valid     (s_feat_valid),
      .s_feat_ready     (s_feat_ready),
      .s_feat_marker    (s_feat_marker),
      .s_feat_data      (s_feat_data),
      .s_feat_terms     (s_feat_terms),
      .s_feat_chunk     (s_feat_chunk),
      .s_feat_chunk_last(s_feat_chunk_last),
      .s_feat_src       (s_feat_src),
      .s_feat_dst       (s_feat_dst),
      .s_feat_coef      (s_feat_coef),
      .s_feat_self      (s_feat_self),
      .s_feat_run_first (s_feat_run_first),
      .s_feat_run_last  (s_feat_run_last),
      .s_feat_dst_first (s_feat_dst_first),
      .s_feat_dst_last  (s_feat_dst_last),
      .s_feat_info      (s_feat_info),
      .s_feat_pair      (s_feat_pair),
      .s_feat_pair_dst  (s_feat_pair_dst),
      .s_feat_pair_terms(s_feat_pair_terms),
      .s_feat_pair_dst_first(s_feat_pair_dst_first),
      .s_feat_pair_dst_last(s_feat_pair_dst_last),
      .s_feat_pair_run_last(s_feat_pair_run_last),
      .m_pw_valid       (pw_valid),
      .m_pw_ready       (pw_ready),
      .m_pw_half        (pw_half),
      .m_pw_ctx         (pw_ctx),
      .m_pw_vertex      (pw_vertex),
      .m_pw_first       (pw_first),
      .m_pw_mask        (pw_mask),
      .m_pw_data        (pw_data),
      .m_pw_final       (pw_final),
      .m_pw_count       (pw_count),
      .m_pw_pair        (pw_pair),
      .m_pw_pair_vertex (pw_pair_vertex),
      .m_pw_pair_final  (pw_pair_final),
      .m_pw_pair_count  (pw_pair_count),
      .m_pr_valid       (pr_valid),
      .m_pr_ready       (pr_ready),
      .m_pr_half        (pr_half),
      .m_pr_ctx         (pr_ctx),
      .m_pr_vertex      (pr_vertex),
      .m_pr_first       (pr_first),
      .m_pr_pair        (pr_pair),
      .m_pr_pair_vertex (pr_pair_vertex),
      .s_pr_valid       (pr_rvalid),
      .s_pr_data        (pr_rdata),
      .m_wudone_valid   (wudone_valid),
      .m_wudone_info    (wudone_info),
      .m_retire_valid   (m_retire_valid),
      .m_retire_ctx     (m_retire_ctx),
      .m_retire_est     (m_retire_est),
      .m_retire_bound   (m_retire_bound),
      .m_retire_cycles  (m_retire_cycles),
      .idle             (agg_idle)
  );

  // The bench reads through the first combination lane only
  wire [1:0]                            cr_ready;
  wire [1:0]                            cr_valid;
  wire [2*`BW_PIPE_ELEMS*`BW_ACC_W-1:0] cr_data;
  wire [2*`BW_VTX_W-1:0]                cr_count;

  assign s_cr_ready = cr_ready[0];
  assign m_cr_valid = cr_valid[0];
  assign m_cr_data  = cr_data[`BW_PIPE_ELEMS*`BW_ACC_W-1:0];
  assign m_cr_count = cr_count[`BW_VTX_W-1:0];

  bw_pipe u_pipe (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_kill       (ctx_kill),
      .half_free      (half_free),
      .s_ivopen_valid (s_ivopen_valid),
      .s_ivopen_half  (s_ivopen_half),
      .s_ivopen_info  (s_ivopen_info),
      .s_pw_valid     (pw_valid && !pw_hold),
      .s_pw_ready     (pipe_pw_ready),
      .s_pw_half      (pw_half),
      .s_pw_ctx       (pw_ctx),
      .s_pw_vertex    (pw_vertex),
      .s_pw_first     (pw_first),
      .s_pw_mask      (pw_mask),
      .s_pw_data      (pw_data),
      .s_pw_final     (pw_final),
      .s_pw_count     (pw_count),
      .s_pw_pair      (pw_pair),
      .s_pw_pair_vertex(pw_pair_vertex),
      .s_pw_pair_final(pw_pair_final),
      .s_pw_pair_count(pw_pair_count),
      .s_pr_valid     (pr_valid),
      .s_pr_ready     (pr_ready),
      .s_pr_half      (pr_half),
      .s_pr_ctx       (pr_ctx),
      .s_pr_vertex    (pr_vertex),
      .s_pr_first     (pr_first),
      .s_pr_pair      (pr_pair),
      .s_pr_pair_vertex(pr_pair_vertex),
      .m_pr_valid     (pr_rvalid),
      .m_pr_data      (pr_rdata),
      .s_wudone_valid (wudone_valid),
      .s_wudone_info  (wudone_info),
      .m_iv_valid     (m_iv_valid),
      .m_iv_ready     (m_iv_ready),
      .m_iv_half      (m_iv_half),
      .m_iv_info      (m_iv_info),
      .s_cr_valid     ({1'b0, s_cr_valid}),
      .s_cr_ready     (cr_ready),
      .s_cr_half      ({1'b0, s_cr_half}),
      .s_cr_vertex    ({{`BW_VOFF_W{1'b0}}, s_cr_vertex}),
      .s_cr_group     ({{`BW_PIPE_GROUP_W{1'b0}}, s_cr_group}),
      .s_cr_hidden    (2'b00),
      .m_cr_valid     (cr_valid),
      .m_cr_data      (cr_data),
      .m_cr_count     (cr_count),
      .s_release_valid(s_release_valid),
      .s_release_half (s_release_half),
      .s_hw_valid     (1'b0),
      .s_hw_ready     (),
      .s_hw_half      (1'b0),
      .s_hw_ctx       ({`BW_CTX_W{1'b0}}),
      .s_hw_vertex    ({`BW_VOFF_W{1'b0}}),
      .s_hw_first     ({`BW_VOFF_W{1'b0}}),
      .s_hw_mask      ({(`BW_TILE_OUT / 16) {1'b0}}),
      .s_hw_data      ({(`BW_TILE_OUT*`BW_ACC_W){1'b0}}),
      .idle           (pipe_idle)
  );

endmodule
