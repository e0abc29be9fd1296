// Window check stage proof harness
`include "bw_defs.vh"

module bw_mpu_lane_formal (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic [`BW_NCTX-1:0]                     ctx_kill,
    input  logic [`BW_NCTX*`BW_QOS_W-1:0]           cfg_qos,
    input  logic [`BW_NCTX*`BW_USER_W-1:0]          cfg_stream,
    input  logic [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    input  logic [`BW_NCTX*`BW_NWIN*`BW_WLEN_W-1:0] cfg_win_len,
    input  logic                                    s_valid,
    input  logic [`BW_CTX_W-1:0]                    s_ctx,
    input  logic [1:0]                              s_win,
    input  logic [`BW_OFF_W-1:0]                    s_offset,
    input  logic [4:0]                              s_beats,
    input  logic                                    hold,
    input  logic                                    m_ready,
    input  logic                                    fault_grant
);

  localparam NCTX      = `BW_NCTX;
  localparam NWIN      = `BW_NWIN;
  localparam CTX_W     = `BW_CTX_W;
  localparam ADDR_W    = `BW_ADDR_W;
  localparam GRAN_W    = `BW_GRAN_W;
  localparam WLEN_W    = `BW_WLEN_W;
  localparam QOS_W     = `BW_QOS_W;
  localparam USER_W    = `BW_USER_W;
  localparam PAYLOAD_W = 8;
  localparam COUNT_W   = 6;

  // Proof sizes: window bases, lengths and the low offset bits are kept small
  localparam BASE_BITS   = 8;
  localparam LEN_BITS    = 8;
  localparam OFFSET_BITS = 16;

  logic                 s_ready;
  logic                 m_valid;
  logic [CTX_W-1:0]     m_ctx;
  logic [ADDR_W-1:0]    m_addr;
  logic [PAYLOAD_W-1:0] m_payload;
  logic [QOS_W-1:0]     m_qos;
  logic [USER_W-1:0]    m_stream;
  logic                 fault_request;
  logic                 leave;
  logic                 leave_pass;
  logic [NCTX-1:0]      held;

  // The payload carries the window and beat count, so the output can be checked against them
  logic [PAYLOAD_W-1:0] payload_in;
  assign payload_in = {1'b0, s_win, s_beats};

  bw_mpu_lane #(
    .PAYLOAD_W (PAYLOAD_W)
  ) dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx_kill      (ctx_kill),
    .cfg_qos       (cfg_qos),
    .cfg_stream    (cfg_stream),
    .cfg_win_base  (cfg_win_base),
    .cfg_win_len   (cfg_win_len),
    .s_valid       (s_valid),
    .s_ready       (s_ready),
    .s_ctx         (s_ctx),
    .s_win         (s_win),
    .s_offset      (s_offset),
    .s_beats       (s_beats),
    .s_payload     (payload_in),
    .hold          (hold),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_ctx         (m_ctx),
    .m_addr        (m_addr),
    .m_payload     (m_payload),
    .m_qos         (m_qos),
    .m_stream      (m_stream),
    .fault_request (fault_request),
    .fault_grant   (fault_grant),
    .leave         (leave),
    .leave_pass    (leave_pass),
    .held          (held)
  );

  // Start in reset
  logic past_valid = 1'b0;
  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  // Configuration is fixed for the whole trace, as it is while a context is open
  logic [NCTX*(QOS_W+USER_W+NWIN*(GRAN_W+WLEN_W))-1:0] config_past;
  wire  [NCTX*(QOS_W+USER_W+NWIN*(GRAN_W+WLEN_W))-1:0] config_now =
      {cfg_qos, cfg_stream, cfg_win_base, cfg_win_len};

  always_ff @(posedge clk) begin
    config_past <= config_now;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n);
    end else begin
      assume (config_now == config_past);
    end
    assume (s_beats >= 5'd1 && s_beats <= 5'd16);
    // Bits from 32 up are free, so an offset past 4 GB must fault in a small window
    assume (s_offset[31:OFFSET_BITS] == '0);
  end

  genvar index;
  generate
    for (index = 0; index < NCTX * NWIN; index = index + 1) begin : g_window
      always_comb begin
        assume (cfg_win_base[index*GRAN_W + BASE_BITS +: GRAN_W - BASE_BITS] == '0);
        assume (cfg_win_len[index*WLEN_W + LEN_BITS +: WLEN_W - LEN_BITS] == '0);
      end
    end
  endgenerate

  // Whether an access lies in one window of a context, in granules
  function automatic logic in_window(input logic [CTX_W-1:0] ctx, input logic [1:0] win,
                                     input logic [ADDR_W-1:0] addr, input logic [4:0] beats);
    logic [GRAN_W-1:0] base;
    logic [WLEN_W-1:0] len;
    begin
      base = '0;
      len  = '0;
      for (int slot = 0; slot < NCTX * NWIN; slot++) begin
        if ({ctx, win} == slot[CTX_W+1:0]) begin
          base = cfg_win_base[slot*GRAN_W +: GRAN_W];
          len  = cfg_win_len[slot*WLEN_W +: WLEN_W];
        end
      end
      in_window = ({1'b0, addr[ADDR_W-1:6]} >= {1'b0, base}) &&
                  ({1'b0, addr[ADDR_W-1:6]} + {{(ADDR_W-5){1'b0}}, beats} <=
                   {1'b0, base} + {{(ADDR_W-5-WLEN_W){1'b0}}, len});
    end
  endfunction

  // Last cycle's state and request counts
  localparam PAY_W = CTX_W + ADDR_W + PAYLOAD_W + QOS_W + USER_W;

  wire [PAY_W-1:0]     payload = {m_ctx, m_addr, m_payload, m_qos, m_stream};
  logic                waiting;
  logic [PAY_W-1:0]    payload_past;
  logic [COUNT_W-1:0]  count_in;
  logic [COUNT_W-1:0]  count_left;

  always_ff @(posedge clk) begin
    waiting      <= rst_n && m_valid && !m_ready;
    payload_past <= payload;
    if (!rst_n) begin
      count_in   <= '0;
      count_left <= '0;
    end else begin
      count_in   <= count_in + COUNT_W'(s_valid && s_ready);
      count_left <= count_left + COUNT_W'(leave);
    end
  end

  // Properties
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_quiet: assert (!m_valid && !s_ready);
    end
    if (past_valid && rst_n) begin
      in_its_window: assert (!m_valid || in_window(m_ctx, m_payload[6:5], m_addr, m_payload[4:0]));
      not_killed: assert (!m_valid || waiting || !ctx_kill[m_ctx]);
      held_until_taken: assert (!waiting || (m_valid && payload == payload_past));
      fault_only_live: assert (!fault_request || !ctx_kill[m_ctx]);
      one_way_out: assert (!(m_valid && fault_request));
      no_leave_on_hold: assert (!hold || waiting || !leave);
      nothing_made: assert (count_left <= count_in);
      at_most_four_held: assert (count_in - count_left <= 4);
      tags_of_context: assert (!m_valid || (m_qos == cfg_qos[m_ctx*QOS_W +: QOS_W] &&
                                            m_stream == cfg_stream[m_ctx*USER_W +: USER_W]));
    end
  end

endmodule
