// Aggregation engine checker
`include "bw_defs.vh"

module bw_agg_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic [  `BW_NCTX-1:0] ctx_kill,
    input logic                  s_feat_valid,
    input logic                  s_feat_ready,
    input logic                  s_feat_marker,
    input logic [           2:0] s_feat_terms,
    input logic [ `BW_WUI_W-1:0] s_feat_info,
    input logic [`BW_VOFF_W-1:0] s_feat_dst,
    input logic                  s_feat_run_first,
    input logic                  s_feat_run_last,
    input logic                  s_feat_pair,
    input logic [`BW_VOFF_W-1:0] s_feat_pair_dst,
    input logic                  s_feat_pair_run_last,
    input logic                  m_pw_valid,
    input logic                  m_pw_ready,
    input logic                  m_pw_half,
    input logic [ `BW_CTX_W-1:0] m_pw_ctx,
    input logic [`BW_VOFF_W-1:0] m_pw_vertex,
    input logic [`BW_VOFF_W-1:0] m_pw_first,
    input logic [`BW_LANES/16-1:0] m_pw_mask,
    input logic                  m_pw_final,
    input logic [ `BW_VTX_W-1:0] m_pw_count,
    input logic                  m_pr_valid,
    input logic                  m_pr_ready,
    input logic                  m_pr_half,
    input logic [ `BW_CTX_W-1:0] m_pr_ctx,
    input logic [`BW_VOFF_W-1:0] m_pr_vertex,
    input logic [`BW_VOFF_W-1:0] m_pr_first,
    input logic                  s_pr_valid,
    input logic                  m_wudone_valid,
    input logic [ `BW_WUI_W-1:0] m_wudone_info,
    input logic                  m_retire_valid,
    input logic [ `BW_CTX_W-1:0] m_retire_ctx,
    input logic [  `BW_NCTX-1:0] idle,
    input logic                  float_mode,
    input logic                  s1_valid,
    input logic [           1:0] s1_kind,
    input logic [`BW_AGG_CHUNK_W-1:0] s1_word,
    input logic                  s2_valid,
    input logic [`BW_AGG_CHUNK_W-1:0] s2_word,
    input logic                  s3_valid,
    input logic [`BW_AGG_CHUNK_W-1:0] s3_word,
    input logic                  accept_item,
    input logic                  accept_marker,
    input logic [ `BW_WUI_W-1:0] item_info
);

  int failures = 0;

  logic [`BW_NCTX-1:0] kill_past;

  always_ff @(posedge clk) begin
    kill_past <= rst_n ? ctx_kill : '0;
  end

  logic                 unit_open;
  logic [`BW_CTX_W-1:0] unit_ctx;
  logic                 unit_half;
  logic                 unit_hub;
  int                   reads_outstanding;

  wire                  unit_take = accept_item || accept_marker;
  wire  [`BW_CTX_W-1:0] feat_ctx = s_feat_info[`BW_WUI_CTX];
  wire  [`BW_CTX_W-1:0] item_ctx = item_info[`BW_WUI_CTX];
  wire  [`BW_CTX_W-1:0] done_ctx = m_wudone_info[`BW_WUI_CTX];

  // Track the work unit in the engine from the items it accepts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unit_open         <= 1'b0;
      reads_outstanding <= 0;
    end else begin
      if (unit_open && ctx_kill[unit_ctx]) begin
        unit_open <= 1'b0;
      end
      if (unit_take) begin
        unit_open <= accept_item;
        unit_ctx  <= item_ctx;
        unit_half <= item_info[`BW_WUI_HALF];
        unit_hub  <= item_info[`BW_WUI_HUB];
      end
      reads_outstanding <= reads_outstanding + int'(m_pr_valid && m_pr_ready) - int'(s_pr_valid);
    end
  end

  // Handshakes hold until taken, except after a kill of their context
  pw_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctx_kill[m_pw_ctx])
    m_pw_valid && !m_pw_ready |=> m_pw_valid && $stable(
      {m_pw_half, m_pw_ctx, m_pw_vertex, m_pw_first, m_pw_mask, m_pw_final, m_pw_count}
  ))
  else begin
    failures++;
    $error("bw_agg: row write changed before it was taken");
  end

  pr_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctx_kill[m_pr_ctx])
    m_pr_valid && !m_pr_ready |=> m_pr_valid && $stable(
      {m_pr_half, m_pr_ctx, m_pr_vertex, m_pr_first}
  ))
  else begin
    failures++;
    $error("bw_agg: partial read changed before it was taken");
  end

  // Owner tag of every half access
  pw_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pw_valid |-> unit_open && m_pw_ctx == unit_ctx && m_pw_half == unit_half)
  else begin
    failures++;
    $error("bw_agg: row write for context %0d half %0d outside its work unit", m_pw_ctx, m_pw_half);
  end

  // A partial read runs ahead for the item entering the engine, within the running context
  pr_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pr_valid |-> s_feat_valid && m_pr_ctx == feat_ctx && m_pr_half == s_feat_info[`BW_WUI_HALF] &&
                   (!unit_open || m_pr_ctx == unit_ctx))
  else begin
    failures++;
    $error("bw_agg: partial read for context %0d half %0d outside its work unit", m_pr_ctx,
           m_pr_half);
  end

  no_write_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) m_pw_valid |-> !kill_past[m_pw_ctx])
  else begin
    failures++;
    $error("bw_agg: row write offered for a killed context");
  end

  no_read_after_kill :
  assert property (@(posedge clk) disable iff (!rst_n) m_pr_valid |-> !ctx_kill[m_pr_ctx])
  else begin
    failures++;
    $error("bw_agg: partial read offered for a killed context");
  end

  // Accesses start on a granule
  write_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_pw_valid |-> m_pw_first[3:0] == 4'd0 && m_pw_mask != '0)
  else begin
    failures++;
    $error("bw_agg: row write not on a granule or with an empty mask");
  end

  read_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_pr_valid |-> m_pr_first[3:0] == 4'd0)
  else begin
    failures++;
    $error("bw_agg: partial read not on a granule");
  end

  // A hub writes only its finished row
  hub_final_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_pw_valid && unit_hub |-> m_pw_final)
  else begin
    failures++;
    $error("bw_agg: hub row written before its last piece");
  end

  // Answers follow requests
  answers_requested :
  assert property (@(posedge clk) disable iff (!rst_n) s_pr_valid |-> reads_outstanding > 0)
  else begin
    failures++;
    $error("bw_agg: partial row answered without a request");
  end

  // Completion comes after the last write and never for a killed context
  done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_wudone_valid |-> !m_pw_valid && !kill_past[done_ctx])
  else begin
    failures++;
    $error("bw_agg: work-unit completion with a write pending or after a kill");
  end

  retire_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_retire_valid == m_wudone_valid && (!m_retire_valid || m_retire_ctx == done_ctx))
  else begin
    failures++;
    $error("bw_agg: retire report without its completion");
  end

  // Idle only with nothing of the context held
  idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    unit_open && !ctx_kill[unit_ctx] && !kill_past[unit_ctx] |-> !idle[unit_ctx])
  else begin
    failures++;
    $error("bw_agg: idle[%0d] while its work unit runs", unit_ctx);
  end

  // A BF16 item that continues an accumulator word is three items behind the last term of that word
  float_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    float_mode && s1_valid && s1_kind == 2'd3 |->
      !(s2_valid && s2_word == s1_word) && !(s3_valid && s3_word == s1_word))
  else begin
    failures++;
    $error("bw_agg: BF16 word %0d continued before its previous sum was ready", s1_word);
  end

  // Beat shape: four terms for INT8 rows up to half a chunk, two up to a chunk, else one
  wire [`BW_FLEN_W-1:0] feat_flen = s_feat_info[`BW_D_FLEN_IN];
  wire [2:0] terms_limit = s_feat_info[`BW_D_FMT] || feat_flen > `BW_LANES ? 3'd1 :
                           feat_flen > `BW_LANES / 2 ? 3'd2 : 3'd4;
  beat_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_feat_valid && !s_feat_marker |-> s_feat_terms >= 3'd1 && s_feat_terms <= terms_limit)
  else begin
    failures++;
    $error("bw_agg: beat of %0d terms for flen %0d", s_feat_terms, feat_flen);
  end

  // A work unit keeps one context
  one_context :
  assert property (@(posedge clk) disable iff (!rst_n)
    unit_take && unit_open |-> item_ctx == unit_ctx)
  else begin
    failures++;
    $error("bw_agg: item of context %0d inside a work unit of context %0d", item_ctx, unit_ctx);
  end

  // A pair beat ends its first run and holds two destinations of unlike parity in an INT8 row
  // of a power of two of granules up to half a chunk (1 to 8 at 256 lanes), outside hubs
  wire [`BW_FLEN_W-1:0] pair_granules = (s_feat_info[`BW_D_FLEN_IN] + 11'd15) >> 4;

  pair_beat_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_feat_valid && s_feat_pair |->
      !s_feat_marker && s_feat_run_last && (s_feat_dst[0] != s_feat_pair_dst[0]) &&
      !s_feat_info[`BW_D_FMT] && !s_feat_info[`BW_WUI_HUB] &&
      pair_granules != 0 && pair_granules <= `BW_LANES / 32 && (pair_granules & (pair_granules - 1)) == 0)
  else begin
    failures++;
    $error("bw_agg: pair beat of destinations %0d and %0d breaks the pair rule", s_feat_dst,
           s_feat_pair_dst);
  end

  // A pair's second run that goes on is continued by the next item of its context
  logic                  continue_open;
  logic [ `BW_CTX_W-1:0] continue_ctx;
  logic [`BW_VOFF_W-1:0] continue_dst;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      continue_open <= 1'b0;
    end else if (continue_open && ctx_kill[continue_ctx]) begin
      continue_open <= 1'b0;
    end else if (s_feat_valid && s_feat_ready && !ctx_kill[feat_ctx]) begin
      continue_open <= !s_feat_marker && s_feat_pair && !s_feat_pair_run_last;
      continue_ctx  <= feat_ctx;
      continue_dst  <= s_feat_pair_dst;
    end
  end

  pair_run_continued :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_feat_valid && continue_open && !ctx_kill[continue_ctx] |->
      !s_feat_marker && feat_ctx == continue_ctx && s_feat_dst == continue_dst && !s_feat_run_first)
  else begin
    failures++;
    $error("bw_agg: item of destination %0d does not continue the pair run of destination %0d",
           s_feat_dst, continue_dst);
  end

endmodule

bind bw_agg bw_agg_checker u_agg_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx_kill      (ctx_kill),
    .s_feat_valid  (feed_valid),
    .s_feat_ready  (feed_ready),
    .s_feat_marker (feed_marker),
    .s_feat_terms  (feed_terms),
    .s_feat_info   (feed_info),
    .s_feat_dst    (feed_dst),
    .s_feat_run_first(feed_run_first),
    .s_feat_run_last(feed_run_last),
    .s_feat_pair   (feed_pair),
    .s_feat_pair_dst(feed_pair_dst),
    .s_feat_pair_run_last(feed_pair_run_last),
    .m_pw_valid    (m_pw_valid),
    .m_pw_ready    (m_pw_ready),
    .m_pw_half     (m_pw_half),
    .m_pw_ctx      (m_pw_ctx),
    .m_pw_vertex   (m_pw_vertex),
    .m_pw_first    (m_pw_first),
    .m_pw_mask     (m_pw_mask),
    .m_pw_final    (m_pw_final),
    .m_pw_count    (m_pw_count),
    .m_pr_valid    (m_pr_valid),
    .m_pr_ready    (m_pr_ready),
    .m_pr_half     (m_pr_half),
    .m_pr_ctx      (m_pr_ctx),
    .m_pr_vertex   (m_pr_vertex),
    .m_pr_first    (m_pr_first),
    .s_pr_valid    (s_pr_valid),
    .m_wudone_valid(m_wudone_valid),
    .m_wudone_info (m_wudone_info),
    .m_retire_valid(m_retire_valid),
    .m_retire_ctx  (m_retire_ctx),
    .idle          (idle),
    .float_mode    (float_mode),
    .s1_valid      (s1_valid),
    .s1_kind       (s1_kind),
    .s1_word       (s1_chunk),
    .s2_valid      (s2_valid),
    .s2_word       (s2_chunk),
    .s3_valid      (s3_valid),
    .s3_word       (s3_chunk),
    .accept_item   (accept_item),
    .accept_marker (accept_marker),
    .item_info     (item_info)
);

module bw_agg_queue_checker #(
    parameter DEPTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic             m_valid,
    input logic             m_ready,
    input logic [DEPTH-1:0] held
);

  int failures = 0;

  // Occupancy follows pushes and pops
  ready_when_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == ($countones(held) < DEPTH))
  else begin
    failures++;
    $error("bw_agg_queue: s_ready disagrees with %0d held slots", $countones(held));
  end

  valid_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid == (held != '0))
  else begin
    failures++;
    $error("bw_agg_queue: m_valid disagrees with the held slots");
  end

  count_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      rst_n
  ) |-> $countones(
      held
  ) == $countones(
      $past(held)
  ) + int'($past(
      s_valid && s_ready
  )) - int'($past(
      m_valid && m_ready
  )))
  else begin
    failures++;
    $error("bw_agg_queue: held slots do not follow pushes and pops");
  end

endmodule

bind bw_agg_queue bw_agg_queue_checker #(
    .DEPTH(DEPTH)
) u_queue_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .held   (held)
);

module bw_agg_reorder_checker #(
    parameter ENTRIES = 32
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  `BW_NCTX-1:0]   ctx_kill,
    input logic                    m_valid,
    input logic                    m_ready,
    input logic                    m_marker,
    input logic [`BW_VOFF_W-1:0]   m_dst,
    input logic [`BW_AGG_CHUNK_W-1:0] m_chunk,
    input logic [ `BW_WUI_W-1:0]   m_info,
    input logic [           1:0]   m_track,
    input logic [           6:0]   occupancy,
    input logic [           1:0]   out_level,
    input logic [           2:0]   track_open,
    input logic [`BW_VOFF_W-1:0]   track_dst0,
    input logic [`BW_VOFF_W-1:0]   track_dst1,
    input logic [`BW_VOFF_W-1:0]   track_dst2
);

  int failures = 0;

  // Window and output buffer stay within their size
  window_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= ENTRIES && out_level <= 2'd3)
  else begin
    failures++;
    $error("bw_agg_reorder: %0d entries and %0d output items held", occupancy, out_level);
  end

  // Two open runs never belong to one destination
  open_runs_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(track_open[0] && track_open[1] && track_dst0 == track_dst1) &&
    !(track_open[0] && track_open[2] && track_dst0 == track_dst2) &&
    !(track_open[1] && track_open[2] && track_dst1 == track_dst2))
  else begin
    failures++;
    $error("bw_agg_reorder: two open runs of one destination");
  end

  // An interleaved item lies in accumulator words 0 to 5
  track_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_valid && m_track != 2'd0 |-> m_track <= 2'd2 && m_chunk <= 1 && !m_marker)
  else begin
    failures++;
    $error("bw_agg_reorder: item of chunk %0d on track %0d", m_chunk, m_track);
  end

  // The output holds until it is taken
  output_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctx_kill[m_info[`BW_WUI_CTX]])
    m_valid && !m_ready |=> m_valid && $stable({m_marker, m_dst, m_chunk, m_track}))
  else begin
    failures++;
    $error("bw_agg_reorder: output changed before it was taken");
  end

endmodule

bind bw_agg_reorder bw_agg_reorder_checker #(
    .ENTRIES(ENTRIES)
) u_reorder_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .ctx_kill  (ctx_kill),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .m_marker  (m_marker),
    .m_dst     (m_dst),
    .m_chunk   (m_chunk),
    .m_info    (m_info),
    .m_track   (m_track),
    .occupancy (7'(occupancy)),
    .out_level (out_level_reg),
    .track_open(track_open_reg),
    .track_dst0(track_dst_reg[0]),
    .track_dst1(track_dst_reg[1]),
    .track_dst2(track_dst_reg[2])
);
