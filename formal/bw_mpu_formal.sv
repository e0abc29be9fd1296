// Memory protection unit proof harness
`include "bw_defs.vh"

module bw_mpu_formal (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [`BW_NCTX-1:0]                     ctx_kill,

    input  logic [`BW_NRD-1:0]                      s_rd_valid,
    input  logic [`BW_NRD*`BW_CTX_W-1:0]            s_rd_ctx,
    input  logic [`BW_NRD*2-1:0]                    s_rd_win,
    input  logic [`BW_NRD*`BW_OFF_W-1:0]            s_rd_offset,
    input  logic [`BW_NRD-1:0]                      s_rd_two,
    input  logic [`BW_NRD*`BW_TAG_W-1:0]            s_rd_tag,
    input  logic [`BW_NWR-1:0]                      s_wr_valid,
    input  logic [`BW_NWR*`BW_CTX_W-1:0]            s_wr_ctx,
    input  logic [`BW_NWR*`BW_OFF_W-1:0]            s_wr_offset,
    input  logic [`BW_NWR*`BW_WRLEN_W-1:0]          s_wr_len,
    input  logic [`BW_NWR*`BW_TAG_W-1:0]            s_wr_tag,
    input  logic [`BW_NWR-1:0]                      s_wd_valid,
    input  logic [`BW_NWR*`BW_DATA_W-1:0]           s_wd_data,
    input  logic [`BW_NWR*`BW_STRB_W-1:0]           s_wd_strb,
    input  logic [`BW_NWR-1:0]                      s_wd_last,
    input  logic [`BW_NRD-1:0]                      m_rd_ready,
    input  logic [`BW_NWR-1:0]                      m_wr_ready,
    input  logic [`BW_NWR-1:0]                      m_wd_ready,
    input  logic [`BW_NCTX*`BW_QOS_W-1:0]           cfg_qos,
    input  logic [`BW_NCTX*`BW_USER_W-1:0]          cfg_stream,
    input  logic [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    input  logic [`BW_NCTX*`BW_NWIN*`BW_WLEN_W-1:0] cfg_win_len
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
  localparam COUNT_W = 6;

  // Proof sizes: window bases, lengths and offsets are kept small
  localparam BASE_BITS   = 8;
  localparam LEN_BITS    = 8;
  localparam OFFSET_BITS = 16;


  logic [NRD-1:0]              s_rd_ready;
  logic [NWR-1:0]              s_wr_ready;
  logic [NWR-1:0]              s_wd_ready;
  logic [NRD-1:0]              m_rd_valid;
  logic [NRD*CTX_W-1:0]        m_rd_ctx;
  logic [NRD*ADDR_W-1:0]       m_rd_addr;
  logic [NRD-1:0]              m_rd_two;
  logic [NRD*TAG_W-1:0]        m_rd_tag;
  logic [NRD*QOS_W-1:0]        m_rd_qos;
  logic [NRD*USER_W-1:0]       m_rd_stream;
  logic [NWR-1:0]              m_wr_valid;
  logic [NWR*CTX_W-1:0]        m_wr_ctx;
  logic [NWR*ADDR_W-1:0]       m_wr_addr;
  logic [NWR*LEN_W-1:0]        m_wr_len;
  logic [NWR*TAG_W-1:0]        m_wr_tag;
  logic [NWR*QOS_W-1:0]        m_wr_qos;
  logic [NWR*USER_W-1:0]       m_wr_stream;
  logic [NWR-1:0]              m_wd_valid;
  logic [NWR*`BW_DATA_W-1:0]   m_wd_data;
  logic [NWR*`BW_STRB_W-1:0]   m_wd_strb;
  logic [NWR-1:0]              m_wd_last;
  logic                        fault_valid;
  logic [CTX_W-1:0]            fault_ctx;
  logic [`BW_FAULT_W-1:0]      fault_code;
  logic [ADDR_W-1:0]           fault_addr;
  logic [NCTX-1:0]             idle;

  bw_mpu dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctx_kill     (ctx_kill),
    .cfg_qos      (cfg_qos),
    .cfg_stream   (cfg_stream),
    .cfg_win_base (cfg_win_base),
    .cfg_win_len  (cfg_win_len),
    .s_rd_valid   (s_rd_valid),
    .s_rd_ready   (s_rd_ready),
    .s_rd_ctx     (s_rd_ctx),
    .s_rd_win     (s_rd_win),
    .s_rd_offset  (s_rd_offset),
    .s_rd_two     (s_rd_two),
    .s_rd_tag     (s_rd_tag),
    .s_wr_valid   (s_wr_valid),
    .s_wr_ready   (s_wr_ready),
    .s_wr_ctx     (s_wr_ctx),
    .s_wr_offset  (s_wr_offset),
    .s_wr_len     (s_wr_len),
    .s_wr_tag     (s_wr_tag),
    .s_wd_valid   (s_wd_valid),
    .s_wd_ready   (s_wd_ready),
    .s_wd_data    (s_wd_data),
    .s_wd_strb    (s_wd_strb),
    .s_wd_last    (s_wd_last),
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
    .m_wd_data    (m_wd_data),
    .m_wd_strb    (m_wd_strb),
    .m_wd_last    (m_wd_last),
    .fault_valid  (fault_valid),
    .fault_ctx    (fault_ctx),
    .fault_code   (fault_code),
    .fault_addr   (fault_addr),
    .idle         (idle)
  );

  // Start in reset
  logic past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end
  end

  // Configuration is fixed for the whole trace, as it is while a context is open
  logic [NCTX*(QOS_W+USER_W+NWIN*(GRAN_W+WLEN_W))-1:0] config_past;
  wire  [NCTX*(QOS_W+USER_W+NWIN*(GRAN_W+WLEN_W))-1:0] config_now =
      {cfg_qos, cfg_stream, cfg_win_base, cfg_win_len};

  always_ff @(posedge clk) begin
    config_past <= config_now;
  end

  always_comb begin
    if (past_valid) begin
      assume (config_now == config_past);
    end
  end

  // Keep windows and offsets at the proof sizes, so no window wraps
  genvar index;
  generate
    for (index = 0; index < NCTX * NWIN; index = index + 1) begin : g_window
      always_comb begin
        assume (cfg_win_base[index*GRAN_W + BASE_BITS +: GRAN_W - BASE_BITS] == '0);
        assume (cfg_win_len[index*WLEN_W + LEN_BITS +: WLEN_W - LEN_BITS] == '0);
      end
    end
    for (index = 0; index < NRD; index = index + 1) begin : g_read_offset
      always_comb begin
        assume (s_rd_offset[index*`BW_OFF_W + OFFSET_BITS +: `BW_OFF_W - OFFSET_BITS] == '0);
      end
    end
    for (index = 0; index < NWR; index = index + 1) begin : g_write_offset
      always_comb begin
        assume (s_wr_offset[index*`BW_OFF_W + OFFSET_BITS +: `BW_OFF_W - OFFSET_BITS] == '0);
      end
    end
  endgenerate

  // Last cycle's handshakes
  logic             past_reset;
  logic [NCTX-1:0]  kill_past;

  always_ff @(posedge clk) begin
    past_reset <= !rst_n;
    kill_past  <= ctx_kill;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_quiet: assert (m_rd_valid == '0 && m_wr_valid == '0 && m_wd_valid == '0 &&
                           s_rd_ready == '0 && s_wr_ready == '0 && s_wd_ready == '0);
    end
    if (past_valid && rst_n) begin
      fault_is_window: assert (!fault_valid || fault_code == `BW_FAULT_WINDOW);
      fault_of_live: assert (!fault_valid || past_reset || !kill_past[fault_ctx]);
    end
  end

  generate
    for (index = 0; index < NRD; index = index + 1) begin : g_read
      localparam PAY_W = CTX_W + ADDR_W + 1 + TAG_W + QOS_W + USER_W;

      wire [CTX_W-1:0] ctx     = m_rd_ctx[index*CTX_W +: CTX_W];
      wire [PAY_W-1:0] payload = {ctx, m_rd_addr[index*ADDR_W +: ADDR_W], m_rd_two[index],
                                  m_rd_tag[index*TAG_W +: TAG_W], m_rd_qos[index*QOS_W +: QOS_W],
                                  m_rd_stream[index*USER_W +: USER_W]};
      logic             waiting;
      logic [PAY_W-1:0] payload_past;

      always_ff @(posedge clk) begin
        waiting      <= rst_n && m_rd_valid[index] && !m_rd_ready[index];
        payload_past <= payload;
      end

      always @(posedge clk) begin
        if (past_valid && rst_n) begin
          read_not_killed: assert (!m_rd_valid[index] || waiting || !ctx_kill[ctx]);
          read_held: assert (!waiting || (m_rd_valid[index] && payload == payload_past));
        end
      end
    end

    for (index = 0; index < NWR; index = index + 1) begin : g_write
      localparam PAY_W = CTX_W + ADDR_W + LEN_W + TAG_W + QOS_W + USER_W;

      wire [CTX_W-1:0] ctx     = m_wr_ctx[index*CTX_W +: CTX_W];
      wire [LEN_W-1:0] len     = m_wr_len[index*LEN_W +: LEN_W];
      wire [PAY_W-1:0] payload = {ctx, m_wr_addr[index*ADDR_W +: ADDR_W], len,
                                  m_wr_tag[index*TAG_W +: TAG_W], m_wr_qos[index*QOS_W +: QOS_W],
                                  m_wr_stream[index*USER_W +: USER_W]};
      logic               waiting;
      logic [PAY_W-1:0]   payload_past;
      logic [COUNT_W-1:0] bursts_out;
      logic [COUNT_W-1:0] bursts_done;

      // Count bursts passed and bursts whose data has gone out
      always_ff @(posedge clk) begin
        waiting      <= rst_n && m_wr_valid[index] && !m_wr_ready[index];
        payload_past <= payload;
        if (!rst_n) begin
          bursts_out  <= '0;
          bursts_done <= '0;
        end else begin
          bursts_out  <= bursts_out + COUNT_W'(m_wr_valid[index] && m_wr_ready[index]);
          bursts_done <= bursts_done +
                         COUNT_W'(m_wd_valid[index] && m_wd_ready[index] && m_wd_last[index]);
        end
      end

      always @(posedge clk) begin
        if (past_valid && rst_n) begin
          write_not_killed: assert (!m_wr_valid[index] || waiting || !ctx_kill[ctx]);
          write_held: assert (!waiting || (m_wr_valid[index] && payload == payload_past));
          data_after_burst: assert (!m_wd_valid[index] || bursts_done != bursts_out);
        end
      end
    end
  endgenerate

endmodule
