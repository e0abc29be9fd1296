// Memory protection unit checkers
`include "bw_defs.vh"

module bw_mpu_checker (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [`BW_NCTX-1:0]                     ctx_kill,
    input logic [`BW_NCTX*`BW_QOS_W-1:0]           cfg_qos,
    input logic [`BW_NCTX*`BW_USER_W-1:0]          cfg_stream,
    input logic [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    input logic [`BW_NCTX*`BW_NWIN*`BW_WLEN_W-1:0] cfg_win_len,
    input logic [`BW_NRD-1:0]                      s_rd_ready,
    input logic [`BW_NWR-1:0]                      s_wr_ready,
    input logic [`BW_NWR-1:0]                      s_wd_ready,
    input logic [`BW_NRD-1:0]                      m_rd_valid,
    input logic [`BW_NRD-1:0]                      m_rd_ready,
    input logic [`BW_NRD*`BW_CTX_W-1:0]            m_rd_ctx,
    input logic [`BW_NRD*`BW_ADDR_W-1:0]           m_rd_addr,
    input logic [`BW_NRD-1:0]                      m_rd_two,
    input logic [`BW_NRD*`BW_TAG_W-1:0]            m_rd_tag,
    input logic [`BW_NRD*`BW_QOS_W-1:0]            m_rd_qos,
    input logic [`BW_NRD*`BW_USER_W-1:0]           m_rd_stream,
    input logic [`BW_NWR-1:0]                      m_wr_valid,
    input logic [`BW_NWR-1:0]                      m_wr_ready,
    input logic [`BW_NWR*`BW_CTX_W-1:0]            m_wr_ctx,
    input logic [`BW_NWR*`BW_ADDR_W-1:0]           m_wr_addr,
    input logic [`BW_NWR*`BW_WRLEN_W-1:0]          m_wr_len,
    input logic [`BW_NWR*`BW_TAG_W-1:0]            m_wr_tag,
    input logic [`BW_NWR*`BW_QOS_W-1:0]            m_wr_qos,
    input logic [`BW_NWR*`BW_USER_W-1:0]           m_wr_stream,
    input logic [`BW_NWR-1:0]                      m_wd_valid,
    input logic [`BW_NWR-1:0]                      m_wd_ready,
    input logic [`BW_NWR-1:0]                      m_wd_last,
    input logic                                    fault_valid,
    input logic [`BW_CTX_W-1:0]                    fault_ctx,
    input logic [`BW_FAULT_W-1:0]                  fault_code
);

  localparam NCTX   = `BW_NCTX;
  localparam NWIN   = `BW_NWIN;
  localparam NRD    = `BW_NRD;
  localparam NWR    = `BW_NWR;
  localparam CTX_W  = `BW_CTX_W;
  localparam ADDR_W = `BW_ADDR_W;
  localparam GRAN_W = `BW_GRAN_W;
  localparam WLEN_W = `BW_WLEN_W;
  localparam TAG_W  = `BW_TAG_W;
  localparam LEN_W  = `BW_WRLEN_W;
  localparam QOS_W  = `BW_QOS_W;
  localparam USER_W = `BW_USER_W;

  int failures = 0;

  // Whether every beat of an access lies in one window of its context
  function automatic logic in_window(input logic [CTX_W-1:0] ctx, input logic [1:0] win,
                                     input logic [ADDR_W-1:0] addr, input logic [4:0] beats);
    logic [GRAN_W-1:0] base;
    logic [WLEN_W-1:0] len;
    logic [ADDR_W-1:0] start;
    logic [ADDR_W-1:0] offset;
    begin
      base   = cfg_win_base[({ctx, win})*GRAN_W +: GRAN_W];
      len    = cfg_win_len[({ctx, win})*WLEN_W +: WLEN_W];
      start  = {base, 6'd0};
      offset = addr - start;
      return (addr >= start) &&
             ({1'b0, offset[ADDR_W-1:6]} + {{(ADDR_W-5){1'b0}}, beats} <=
              {{(ADDR_W-WLEN_W-5){1'b0}}, len});
    end
  endfunction

  function automatic logic in_any_window(input logic [CTX_W-1:0] ctx,
                                         input logic [ADDR_W-1:0] addr, input logic [4:0] beats);
    return in_window(ctx, 2'd0, addr, beats) || in_window(ctx, 2'd1, addr, beats) ||
           in_window(ctx, 2'd2, addr, beats) || in_window(ctx, 2'd3, addr, beats);
  endfunction

  // Reset
  reset_quiet: assert property (@(posedge clk)
    !rst_n |-> m_rd_valid == '0 && m_wr_valid == '0 && m_wd_valid == '0 &&
               s_rd_ready == '0 && s_wr_ready == '0 && s_wd_ready == '0)
  else begin
    failures++;
    $error("bw_mpu: valid or ready high in reset");
  end

  // Faults
  fault_is_window: assert property (@(posedge clk) disable iff (!rst_n)
    fault_valid |-> fault_code == `BW_FAULT_WINDOW)
  else begin
    failures++;
    $error("bw_mpu: fault code %0h", fault_code);
  end

  logic [NCTX-1:0] kill_past;
  logic            reset_past;

  always @(posedge clk) begin
    kill_past  <= ctx_kill;
    reset_past <= !rst_n;
  end

  fault_of_live: assert property (@(posedge clk) disable iff (!rst_n)
    fault_valid && !reset_past |-> !kill_past[fault_ctx])
  else begin
    failures++;
    $error("bw_mpu: fault reported for killed context %0d", fault_ctx);
  end

  genvar lane;
  generate
    for (lane = 0; lane < NRD; lane = lane + 1) begin : g_read
      wire [CTX_W-1:0] ctx = m_rd_ctx[lane*CTX_W +: CTX_W];
      wire [CTX_W+ADDR_W+1+TAG_W+QOS_W+USER_W-1:0] payload =
          {ctx, m_rd_addr[lane*ADDR_W +: ADDR_W], m_rd_two[lane], m_rd_tag[lane*TAG_W +: TAG_W],
           m_rd_qos[lane*QOS_W +: QOS_W], m_rd_stream[lane*USER_W +: USER_W]};

      // Remember a request shown and not taken, with explicit registers so the check does not
      // depend on when the simulator samples inputs driven by the testbench
      logic                     waiting = 1'b0;
      logic [$bits(payload)-1:0] payload_past;

      always @(posedge clk) begin
        waiting      <= rst_n && m_rd_valid[lane] && !m_rd_ready[lane];
        payload_past <= payload;
      end

      read_in_window: assert property (@(posedge clk) disable iff (!rst_n)
        m_rd_valid[lane] |-> in_any_window(ctx, m_rd_addr[lane*ADDR_W +: ADDR_W],
                                           m_rd_two[lane] ? 5'd2 : 5'd1))
      else begin
        failures++;
        $error("bw_mpu: read lane %0d address %0h outside the windows of context %0d",
               lane, m_rd_addr[lane*ADDR_W +: ADDR_W], ctx);
      end

      read_tags: assert property (@(posedge clk) disable iff (!rst_n)
        m_rd_valid[lane] |-> m_rd_qos[lane*QOS_W +: QOS_W] == cfg_qos[ctx*QOS_W +: QOS_W] &&
                             m_rd_stream[lane*USER_W +: USER_W] == cfg_stream[ctx*USER_W +: USER_W])
      else begin
        failures++;
        $error("bw_mpu: read lane %0d QoS or StreamID not of context %0d", lane, ctx);
      end

      read_not_killed: assert property (@(posedge clk) disable iff (!rst_n)
        m_rd_valid[lane] && ctx_kill[ctx] |-> waiting)
      else begin
        failures++;
        $error("bw_mpu: read lane %0d shows a new request of killed context %0d", lane, ctx);
      end

      read_held: assert property (@(posedge clk) disable iff (!rst_n)
        waiting |-> m_rd_valid[lane] && payload == payload_past)
      else begin
        failures++;
        $error("bw_mpu: read lane %0d request changed before it was taken", lane);
      end
    end

    for (lane = 0; lane < NWR; lane = lane + 1) begin : g_write
      wire [CTX_W-1:0] ctx = m_wr_ctx[lane*CTX_W +: CTX_W];
      wire [LEN_W-1:0] len = m_wr_len[lane*LEN_W +: LEN_W];
      wire [CTX_W+ADDR_W+LEN_W+TAG_W+QOS_W+USER_W-1:0] payload =
          {ctx, m_wr_addr[lane*ADDR_W +: ADDR_W], len, m_wr_tag[lane*TAG_W +: TAG_W],
           m_wr_qos[lane*QOS_W +: QOS_W], m_wr_stream[lane*USER_W +: USER_W]};

      logic                     waiting = 1'b0;
      logic [$bits(payload)-1:0] payload_past;

      always @(posedge clk) begin
        waiting      <= rst_n && m_wr_valid[lane] && !m_wr_ready[lane];
        payload_past <= payload;
      end

      int unsigned bursts_out = 0;
      int unsigned bursts_done = 0;

      // Count bursts passed and bursts whose data has gone out
      always @(posedge clk) begin
        if (!rst_n) begin
          bursts_out  <= 0;
          bursts_done <= 0;
        end else begin
          bursts_out  <= bursts_out + (m_wr_valid[lane] && m_wr_ready[lane]);
          bursts_done <= bursts_done + (m_wd_valid[lane] && m_wd_ready[lane] && m_wd_last[lane]);
        end
      end

      write_in_window: assert property (@(posedge clk) disable iff (!rst_n)
        m_wr_valid[lane] |-> in_window(ctx, `BW_WIN_FEAT_OUT, m_wr_addr[lane*ADDR_W +: ADDR_W],
                                       {1'b0, len} + 5'd1))
      else begin
        failures++;
        $error("bw_mpu: write lane %0d address %0h outside feat_out of context %0d",
               lane, m_wr_addr[lane*ADDR_W +: ADDR_W], ctx);
      end

      write_tags: assert property (@(posedge clk) disable iff (!rst_n)
        m_wr_valid[lane] |-> m_wr_qos[lane*QOS_W +: QOS_W] == cfg_qos[ctx*QOS_W +: QOS_W] &&
                             m_wr_stream[lane*USER_W +: USER_W] == cfg_stream[ctx*USER_W +: USER_W])
      else begin
        failures++;
        $error("bw_mpu: write lane %0d QoS or StreamID not of context %0d", lane, ctx);
      end

      write_not_killed: assert property (@(posedge clk) disable iff (!rst_n)
        m_wr_valid[lane] && ctx_kill[ctx] |-> waiting)
      else begin
        failures++;
        $error("bw_mpu: write lane %0d shows a new request of killed context %0d", lane, ctx);
      end

      write_held: assert property (@(posedge clk) disable iff (!rst_n)
        waiting |-> m_wr_valid[lane] && payload == payload_past)
      else begin
        failures++;
        $error("bw_mpu: write lane %0d request changed before it was taken", lane);
      end

      data_after_burst: assert property (@(posedge clk) disable iff (!rst_n)
        m_wd_valid[lane] |-> bursts_done != bursts_out)
      else begin
        failures++;
        $error("bw_mpu: write lane %0d data beat with no burst passed", lane);
      end
    end
  endgenerate

endmodule

module bw_mpu_lane_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`BW_NCTX-1:0]   ctx_kill,
    input logic                  s_valid,
    input logic                  s_ready,
    input logic                  hold,
    input logic                  m_valid,
    input logic                  m_ready,
    input logic [`BW_CTX_W-1:0]  m_ctx,
    input logic                  fault_request,
    input logic                  leave
);

  int failures = 0;
  int unsigned count_in = 0;
  int unsigned count_left = 0;
  logic waiting = 1'b0;

  always @(posedge clk) begin
    waiting <= rst_n && m_valid && !m_ready;
  end

  // Count requests in and out of the stage
  always @(posedge clk) begin
    if (!rst_n) begin
      count_in   <= 0;
      count_left <= 0;
    end else begin
      count_in   <= count_in + (s_valid && s_ready);
      count_left <= count_left + leave;
    end
  end

  one_way_out: assert property (@(posedge clk) disable iff (!rst_n)
    !(m_valid && fault_request))
  else begin
    failures++;
    $error("bw_mpu_lane: head shown and reported at once");
  end

  fault_only_live: assert property (@(posedge clk) disable iff (!rst_n)
    fault_request |-> !ctx_kill[m_ctx])
  else begin
    failures++;
    $error("bw_mpu_lane: fault requested for killed context %0d", m_ctx);
  end

  no_leave_on_hold: assert property (@(posedge clk) disable iff (!rst_n)
    hold && leave |-> waiting)
  else begin
    failures++;
    $error("bw_mpu_lane: head left while the data queue was full");
  end

  nothing_made: assert property (@(posedge clk) disable iff (!rst_n)
    count_left <= count_in)
  else begin
    failures++;
    $error("bw_mpu_lane: more requests left than came in");
  end

  at_most_four_held: assert property (@(posedge clk) disable iff (!rst_n)
    count_in - count_left <= 4)
  else begin
    failures++;
    $error("bw_mpu_lane: more than four requests held");
  end

endmodule

bind bw_mpu bw_mpu_checker u_mpu_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .ctx_kill     (ctx_kill),
  .cfg_qos      (cfg_qos),
  .cfg_stream   (cfg_stream),
  .cfg_win_base (cfg_win_base),
  .cfg_win_len  (cfg_win_len),
  .s_rd_ready   (s_rd_ready),
  .s_wr_ready   (s_wr_ready),
  .s_wd_ready   (s_wd_ready),
  .m_rd_valid   (m_rd_valid),
  .m_rd_ready   (m_rd_ready),
  .m_rd_ctx     (m_rd_ctx),
  .m_rd_addr    (m_rd_addr),
  .m_rd_two     (m_rd_two),
  .m_rd_tag     (m_rd_tag),
  .m_rd_qos     (m_rd_qos),
  .m_rd_stream  (m_rd_stream),
  .m_wr_valid   (m_wr_valid),
  .m_wr_ready   (m_wr_ready),
  .m_wr_ctx     (m_wr_ctx),
  .m_wr_addr    (m_wr_addr),
  .m_wr_len     (m_wr_len),
  .m_wr_tag     (m_wr_tag),
  .m_wr_qos     (m_wr_qos),
  .m_wr_stream  (m_wr_stream),
  .m_wd_valid   (m_wd_valid),
  .m_wd_ready   (m_wd_ready),
  .m_wd_last    (m_wd_last),
  .fault_valid  (fault_valid),
  .fault_ctx    (fault_ctx),
  .fault_code   (fault_code)
);

bind bw_mpu_lane bw_mpu_lane_checker u_lane_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .ctx_kill      (ctx_kill),
  .s_valid       (s_valid),
  .s_ready       (s_ready),
  .hold          (hold),
  .m_valid       (m_valid),
  .m_ready       (m_ready),
  .m_ctx         (m_ctx),
  .fault_request (fault_request),
  .leave         (leave)
);
