// Combination engine checker
`include "bw_defs.vh"

module bw_comb_checker (
  input logic                      clk,
  input logic                      rst_n,
  input logic [7:0]                ctx_kill,

  input logic                      s_iv_valid,
  input logic                      s_iv_ready,
  input logic                      s_iv_half,
  input logic [2:0]                s_iv_ctx,

  input logic                      m_cr_valid,
  input logic                      m_cr_ready,
  input logic                      m_cr_half,
  input logic [9:0]                m_cr_vertex,
  input logic [4:0]                m_cr_group,
  input logic                      s_cr_valid,

  input logic                      m_release_valid,
  input logic                      m_release_half,

  input logic                      m_rd_valid,
  input logic                      m_rd_ready,
  input logic [2:0]                m_rd_ctx,
  input logic [1:0]                m_rd_win,
  input logic [31:0]               m_rd_offset,
  input logic                      m_rd_two,
  input logic [15:0]               m_rd_tag,

  input logic                      m_tile_valid,
  input logic                      m_tile_ready,
  input logic [23:0]               m_tile_vertex,
  input logic [10:0]               m_tile_col,
  input logic                      m_tile_iv_last,
  input logic [2:0]                m_tile_ctx,
  input logic [`BW_WUI_W-1:0]      m_tile_info,
  input logic                      m_tile_pass,

  // Weight-buffer ownership
  input logic [1:0]                tag_valid,
  input logic [2:0]                tag_ctx0,
  input logic [2:0]                tag_ctx1,
  input logic [3:0]                half_users0,
  input logic [3:0]                half_users1,
  input logic                      wbuf_we,
  input logic                      wbuf_half,
  input logic                      comp_issue,
  input logic                      comp_half,
  input logic [2:0]                comp_ctx,
  input logic                      fetch_busy,
  input logic                      plan_half
);

  int failures = 0;

  // Kill levels and the offered context of the previous cycle
  logic [7:0] kill_seen;
  logic [2:0] iv_ctx_seen;

  always_ff @(posedge clk) begin
    kill_seen   <= ctx_kill;
    iv_ctx_seen <= s_iv_ctx;
  end

  // Handshakes hold until taken
  iv_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_iv_valid && !s_iv_ready |=> s_iv_valid || ctx_kill[iv_ctx_seen])
  else begin
    failures++;
    $error("bw_comb: interval offer withdrawn");
  end

  cr_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_cr_valid && !m_cr_ready |=> m_cr_valid && $stable({m_cr_half, m_cr_vertex, m_cr_group}))
  else begin
    failures++;
    $error("bw_comb: row read changed before it was taken");
  end

  rd_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_rd_valid && !m_rd_ready && !ctx_kill[m_rd_ctx] |=>
      m_rd_valid && $stable({m_rd_ctx, m_rd_win, m_rd_offset, m_rd_two, m_rd_tag}))
  else begin
    failures++;
    $error("bw_comb: weight read changed before it was taken");
  end

  tile_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_tile_valid && !m_tile_ready |=>
      m_tile_valid && $stable({m_tile_vertex, m_tile_col, m_tile_iv_last, m_tile_ctx}))
  else begin
    failures++;
    $error("bw_comb: tile beat changed before it was taken");
  end

  no_handshake_in_reset: assert property (@(posedge clk)
    !rst_n |-> !s_iv_ready && !m_cr_valid && !m_release_valid && !m_rd_valid && !m_tile_valid)
  else begin
    failures++;
    $error("bw_comb: handshake active in reset");
  end

  // Reads name the weights window and respect the 128-byte rule
  rd_shape: assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid |-> m_rd_win == 2'd2 && m_rd_offset[5:0] == 6'd0 && (!m_rd_two || m_rd_offset[6] == 1'b0))
  else begin
    failures++;
    $error("bw_comb: weight read at %h (two %0d) breaks the read rules", m_rd_offset, m_rd_two);
  end

  // Every answer from bw_pipe matches an accepted request
  int rows_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rows_waiting <= 0;
    end else begin
      rows_waiting <= rows_waiting + (m_cr_valid && m_cr_ready) - s_cr_valid;
    end
  end

  answer_expected: assert property (@(posedge clk) disable iff (!rst_n)
    s_cr_valid |-> rows_waiting > 0)
  else begin
    failures++;
    $error("bw_comb: row answer without a request");
  end

  // A half is read and released only while this unit holds it, and released once
  logic [1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 2'b00;
    end else begin
      if (s_iv_valid && s_iv_ready) begin
        held[s_iv_half] <= 1'b1;
      end
      if (m_release_valid) begin
        held[m_release_half] <= 1'b0;
      end
    end
  end

  take_free_half: assert property (@(posedge clk) disable iff (!rst_n)
    s_iv_valid && s_iv_ready |-> !held[s_iv_half])
  else begin
    failures++;
    $error("bw_comb: took half %0d while still holding it", s_iv_half);
  end

  read_held_half: assert property (@(posedge clk) disable iff (!rst_n)
    m_cr_valid |-> held[m_cr_half])
  else begin
    failures++;
    $error("bw_comb: row read of half %0d that is not held", m_cr_half);
  end

  release_held_half: assert property (@(posedge clk) disable iff (!rst_n)
    m_release_valid |-> held[m_release_half])
  else begin
    failures++;
    $error("bw_comb: release of half %0d that is not held", m_release_half);
  end

  // The array reads a weight half only while it holds valid weights of its own context
  logic [2:0] tag_ctx [0:1];
  logic [3:0] users [0:1];

  assign tag_ctx[0] = tag_ctx0;
  assign tag_ctx[1] = tag_ctx1;
  assign users[0]   = half_users0;
  assign users[1]   = half_users1;

  read_own_weights: assert property (@(posedge clk) disable iff (!rst_n)
    comp_issue |-> tag_valid[comp_half] && tag_ctx[comp_half] == comp_ctx && users[comp_half] != 0)
  else begin
    failures++;
    $error("bw_comb: array read weight half %0d not owned by context %0d", comp_half, comp_ctx);
  end

  no_shared_port: assert property (@(posedge clk) disable iff (!rst_n)
    comp_issue && wbuf_we |-> comp_half != wbuf_half)
  else begin
    failures++;
    $error("bw_comb: load and array use weight half %0d in the same cycle", comp_half);
  end

  load_unused_half: assert property (@(posedge clk) disable iff (!rst_n)
    fetch_busy |-> users[plan_half] == 0 && !tag_valid[plan_half])
  else begin
    failures++;
    $error("bw_comb: loading weight half %0d while it is in use", plan_half);
  end

  // Beats stay inside their interval and tiles start on 64 columns
  logic [23:0] tile_base;
  logic [23:0] tile_end;
  logic [10:0] tile_flen_out;
  logic [511:0] tile_desc2;

  assign tile_base     = m_tile_info[`BW_WUI_IV_BASE];
  assign tile_end      = m_tile_info[`BW_WUI_END_VERTEX];
  assign tile_desc2    = m_tile_info[`BW_WUI_DESC2];
  assign tile_flen_out = m_tile_pass ? tile_desc2[`BW_D_FLEN_OUT] : m_tile_info[`BW_D_FLEN_OUT];

  tile_in_interval: assert property (@(posedge clk) disable iff (!rst_n)
    m_tile_valid |-> m_tile_vertex >= tile_base && m_tile_vertex < tile_end &&
                     m_tile_col[5:0] == 6'd0 && m_tile_col < tile_flen_out)
  else begin
    failures++;
    $error("bw_comb: tile beat of vertex %0d, column %0d outside its interval", m_tile_vertex, m_tile_col);
  end

  // Nothing leaves for a killed context once the kill is seen
  no_killed_tile: assert property (@(posedge clk) disable iff (!rst_n)
    m_tile_valid && ctx_kill[m_tile_ctx] |-> $past(m_tile_valid && !m_tile_ready))
  else begin
    failures++;
    $error("bw_comb: new tile beat of killed context %0d", m_tile_ctx);
  end

  no_killed_read: assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid && m_rd_ready |-> !(ctx_kill[m_rd_ctx] && kill_seen[m_rd_ctx]))
  else begin
    failures++;
    $error("bw_comb: weight read of killed context %0d", m_rd_ctx);
  end

endmodule

bind bw_comb bw_comb_checker u_comb_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .ctx_kill        (ctx_kill),
  .s_iv_valid      (s_iv_valid),
  .s_iv_ready      (s_iv_ready),
  .s_iv_half       (s_iv_half),
  .s_iv_ctx        (s_iv_info[514:512]),
  .m_cr_valid      (m_cr_valid),
  .m_cr_ready      (m_cr_ready),
  .m_cr_half       (m_cr_half),
  .m_cr_vertex     (m_cr_vertex),
  .m_cr_group      (m_cr_group),
  .s_cr_valid      (s_cr_valid),
  .m_release_valid (m_release_valid),
  .m_release_half  (m_release_half),
  .m_rd_valid      (m_rd_valid),
  .m_rd_ready      (m_rd_ready),
  .m_rd_ctx        (m_rd_ctx),
  .m_rd_win        (m_rd_win),
  .m_rd_offset     (m_rd_offset),
  .m_rd_two        (m_rd_two),
  .m_rd_tag        (m_rd_tag),
  .m_tile_valid    (m_tile_valid),
  .m_tile_ready    (m_tile_ready),
  .m_tile_vertex   (m_tile_vertex),
  .m_tile_col      (m_tile_col),
  .m_tile_iv_last  (m_tile_iv_last),
  .m_tile_ctx      (m_tile_info[514:512]),
  .m_tile_info     (m_tile_info),
  .m_tile_pass     (m_tile_pass),
  .tag_valid       (tag_valid_reg),
  .tag_ctx0        (tag_ctx_reg[0]),
  .tag_ctx1        (tag_ctx_reg[1]),
  .half_users0     (half_users_reg[0]),
  .half_users1     (half_users_reg[1]),
  .wbuf_we         (wbuf_we),
  .wbuf_half       (wbuf_half),
  .comp_issue      (comp_weight_read),
  .comp_half       (comp_half),
  .comp_ctx        (comp_ctx),
  .fetch_busy      (fetch_busy),
  .plan_half       (plan_half_reg)
);
