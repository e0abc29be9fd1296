// Hand-off buffer checker
`include "bw_defs.vh"

module bw_pipe_checker (
    input logic                 clk,
    input logic                 rst_n,
    input logic [ `BW_NCTX-1:0] ctx_kill,
    input logic [          1:0] half_free,
    input logic                 s_ivopen_valid,
    input logic                 s_ivopen_half,
    input logic [`BW_WUI_W-1:0] s_ivopen_info,
    input logic                 s_pw_valid,
    input logic                 s_pw_ready,
    input logic                 s_pw_half,
    input logic [`BW_CTX_W-1:0] s_pw_ctx,
    input logic                 s_pr_valid,
    input logic                 s_pr_ready,
    input logic                 s_pr_half,
    input logic [`BW_CTX_W-1:0] s_pr_ctx,
    input logic                 m_pr_valid,
    input logic                 s_wudone_valid,
    input logic [`BW_WUI_W-1:0] s_wudone_info,
    input logic                 m_iv_valid,
    input logic                 m_iv_ready,
    input logic                 m_iv_half,
    input logic [`BW_WUI_W-1:0] m_iv_info,
    input logic [1:0]           s_cr_valid,
    input logic [1:0]           s_cr_ready,
    input logic [1:0]           s_cr_half,
    input logic [1:0]           m_cr_valid,
    input logic                 s_release_valid,
    input logic                 s_release_half,
    input logic                 s_hw_valid,
    input logic                 s_hw_ready,
    input logic                 s_hw_half,
    input logic [`BW_CTX_W-1:0] s_hw_ctx,
    input logic [ `BW_NCTX-1:0] idle
);

  typedef enum logic [1:0] {
    FREE,
    AGGREGATING,
    READY,
    COMBINING
  } half_state_t;

  int failures = 0;

  logic [`BW_NCTX-1:0] kill_past;

  always_ff @(posedge clk) begin
    kill_past <= rst_n ? ctx_kill : '0;
  end

  half_state_t                 state                                                       [2];
  logic        [`BW_CTX_W-1:0] owner_ctx                                                   [2];
  logic        [          7:0] owner_seq                                                   [2];
  int unsigned                 opened                                                      [2];
  int unsigned                 open_count;
  int                          partial_pending;
  int                          comb_pending [2];

  wire         [`BW_CTX_W-1:0] open_ctx = s_ivopen_info[`BW_WUI_CTX];
  wire         [`BW_CTX_W-1:0] done_ctx = s_wudone_info[`BW_WUI_CTX];
  wire         [          7:0] done_seq = s_wudone_info[`BW_WUI_LAYER_SEQ];
  wire                         done_half = s_wudone_info[`BW_WUI_HALF];
  wire                         iv_take = m_iv_valid && m_iv_ready;

  // The older open half, or the only one
  wire                         open0 = state[0] == AGGREGATING || state[0] == READY;
  wire                         open1 = state[1] == AGGREGATING || state[1] == READY;
  wire                         oldest = (open0 && open1) ? (opened[1] < opened[0]) : open1;

  // Mirror the half states from the ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state[0]        <= FREE;
      state[1]        <= FREE;
      open_count      <= 0;
      partial_pending <= 0;
      comb_pending[0] <= 0;
      comb_pending[1] <= 0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (s_ivopen_valid && s_ivopen_half == h && state[h] == FREE && !ctx_kill[open_ctx]) begin
          state[h]     <= AGGREGATING;
          owner_ctx[h] <= open_ctx;
          owner_seq[h] <= s_ivopen_info[`BW_WUI_LAYER_SEQ];
          opened[h]    <= open_count;
        end
        if (s_wudone_valid && s_wudone_info[`BW_WUI_IV_CLOSE] && done_half == h &&
            state[h] == AGGREGATING && !ctx_kill[owner_ctx[h]]) begin
          state[h] <= READY;
        end
        if (iv_take && m_iv_half == h) begin
          state[h] <= COMBINING;
        end
        if (s_release_valid && s_release_half == h) begin
          state[h] <= FREE;
        end
        if ((state[h] == AGGREGATING || state[h] == READY) && ctx_kill[owner_ctx[h]] &&
            !(iv_take && m_iv_half == h)) begin
          state[h] <= FREE;
        end
      end
      if (s_ivopen_valid) begin
        open_count <= open_count + 1;
      end
      partial_pending <= partial_pending + int'(s_pr_valid && s_pr_ready) - int'(m_pr_valid);
      for (int lane = 0; lane < 2; lane++) begin
        comb_pending[lane] <= comb_pending[lane] + int'(s_cr_valid[lane] && s_cr_ready[lane]) -
                              int'(m_cr_valid[lane]);
      end
    end
  end

  // Owner and state of every access
  open_free_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_ivopen_valid |-> state[s_ivopen_half] == FREE && half_free[s_ivopen_half])
  else begin
    failures++;
    $error("bw_pipe: interval opened on half %0d in state %0d", s_ivopen_half,
           state[s_ivopen_half]);
  end

  write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_pw_valid && s_pw_ready && !ctx_kill[s_pw_ctx] |->
      state[s_pw_half] == AGGREGATING && owner_ctx[s_pw_half] == s_pw_ctx)
  else begin
    failures++;
    $error("bw_pipe: row write by context %0d to half %0d in state %0d owned by %0d", s_pw_ctx,
           s_pw_half, state[s_pw_half], owner_ctx[s_pw_half]);
  end

  partial_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_pr_valid && s_pr_ready && !ctx_kill[s_pr_ctx] |->
      state[s_pr_half] == AGGREGATING && owner_ctx[s_pr_half] == s_pr_ctx)
  else begin
    failures++;
    $error("bw_pipe: partial read by context %0d of half %0d in state %0d owned by %0d", s_pr_ctx,
           s_pr_half, state[s_pr_half], owner_ctx[s_pr_half]);
  end

  done_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_wudone_valid && !ctx_kill[done_ctx] |->
      state[done_half] == AGGREGATING && owner_ctx[done_half] == done_ctx &&
      owner_seq[done_half] == done_seq)
  else begin
    failures++;
    $error("bw_pipe: work unit of context %0d done on half %0d in state %0d owned by %0d",
           done_ctx, done_half, state[done_half], owner_ctx[done_half]);
  end

  hidden_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_hw_valid && s_hw_ready && !ctx_kill[s_hw_ctx] |->
      state[s_hw_half] == COMBINING && owner_ctx[s_hw_half] == s_hw_ctx)
  else begin
    failures++;
    $error("bw_pipe: hidden write by context %0d to half %0d in state %0d owned by %0d", s_hw_ctx,
           s_hw_half, state[s_hw_half], owner_ctx[s_hw_half]);
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_comb_read
    comb_read_state :
    assert property (@(posedge clk) disable iff (!rst_n)
      s_cr_valid[lane] && s_cr_ready[lane] |-> state[s_cr_half[lane]] == COMBINING)
    else begin
      failures++;
      $error("bw_pipe: combination read of half %0d in state %0d", s_cr_half[lane], state[s_cr_half[lane]]);
    end

    comb_answered :
    assert property (@(posedge clk) disable iff (!rst_n) m_cr_valid[lane] |-> comb_pending[lane] > 0)
    else begin
      failures++;
      $error("bw_pipe: combination row answered without a request on lane %0d", lane);
    end
  end

  // The two lanes never read one half in the same cycle
  comb_lanes_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_cr_valid == 2'b11 |-> s_cr_half[0] != s_cr_half[1])
  else begin
    failures++;
    $error("bw_pipe: both combination lanes read half %0d", s_cr_half[0]);
  end

  release_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_release_valid |-> state[s_release_half] == COMBINING)
  else begin
    failures++;
    $error("bw_pipe: release of half %0d in state %0d", s_release_half, state[s_release_half]);
  end

  // Halves are handed over ready and in the order they opened
  handover_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_iv_valid |-> state[m_iv_half] == READY && m_iv_half == oldest &&
                   m_iv_info[`BW_WUI_CTX] == owner_ctx[m_iv_half])
  else begin
    failures++;
    $error("bw_pipe: half %0d offered out of open order or not ready", m_iv_half);
  end

  // Owner of the half offered in the previous cycle. A withdrawn offer of a killed owner can
  // be followed at once by the offer of the other half, which is then the oldest.
  logic [`BW_CTX_W-1:0] offer_owner_past;
  always_ff @(posedge clk) begin
    offer_owner_past <= owner_ctx[m_iv_half];
  end

  handover_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctx_kill[owner_ctx[m_iv_half]] ||
                                               kill_past[offer_owner_past])
    m_iv_valid && !m_iv_ready |=> m_iv_valid && $stable(
      m_iv_half
  ))
  else begin
    failures++;
    $error("bw_pipe: interval offer withdrawn before it was taken");
  end

  free_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    half_free[0] == (state[0] == FREE) && half_free[1] == (state[1] == FREE))
  else begin
    failures++;
    $error("bw_pipe: half_free %b disagrees with the half states", half_free);
  end

  // Answers follow requests
  partial_answered :
  assert property (@(posedge clk) disable iff (!rst_n) m_pr_valid |-> partial_pending > 0)
  else begin
    failures++;
    $error("bw_pipe: partial row answered without a request");
  end


  // Idle only with no half of the context
  idle_means_free0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    state[0] != FREE && !kill_past[owner_ctx[0]] |-> !idle[owner_ctx[0]])
  else begin
    failures++;
    $error("bw_pipe: idle while half 0 is owned");
  end

  idle_means_free1 :
  assert property (@(posedge clk) disable iff (!rst_n)
    state[1] != FREE && !kill_past[owner_ctx[1]] |-> !idle[owner_ctx[1]])
  else begin
    failures++;
    $error("bw_pipe: idle while half 1 is owned");
  end

endmodule

bind bw_pipe bw_pipe_checker u_pipe_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctx_kill       (ctx_kill),
    .half_free      (half_free),
    .s_ivopen_valid (s_ivopen_valid),
    .s_ivopen_half  (s_ivopen_half),
    .s_ivopen_info  (s_ivopen_info),
    .s_pw_valid     (s_pw_valid),
    .s_pw_ready     (s_pw_ready),
    .s_pw_half      (s_pw_half),
    .s_pw_ctx       (s_pw_ctx),
    .s_pr_valid     (s_pr_valid),
    .s_pr_ready     (s_pr_ready),
    .s_pr_half      (s_pr_half),
    .s_pr_ctx       (s_pr_ctx),
    .m_pr_valid     (m_pr_valid),
    .s_wudone_valid (s_wudone_valid),
    .s_wudone_info  (s_wudone_info),
    .m_iv_valid     (m_iv_valid),
    .m_iv_ready     (m_iv_ready),
    .m_iv_half      (m_iv_half),
    .m_iv_info      (m_iv_info),
    .s_cr_valid     (s_cr_valid),
    .s_cr_ready     (s_cr_ready),
    .s_cr_half      (s_cr_half),
    .m_cr_valid     (m_cr_valid),
    .s_release_valid(s_release_valid),
    .s_release_half (s_release_half),
    .s_hw_valid     (s_hw_valid),
    .s_hw_ready     (s_hw_ready),
    .s_hw_half      (s_hw_half),
    .s_hw_ctx       (s_hw_ctx),
    .idle           (idle)
);
