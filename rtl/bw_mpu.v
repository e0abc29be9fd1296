// Memory protection unit
`include "bw_defs.vh"

module bw_mpu (
    input wire clk,
    input wire rst_n,

    input wire [                    `BW_NCTX-1:0] ctx_kill,
    input wire [          `BW_NCTX*`BW_QOS_W-1:0] cfg_qos,
    input wire [         `BW_NCTX*`BW_USER_W-1:0] cfg_stream,
    input wire [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    input wire [`BW_NCTX*`BW_NWIN*`BW_WLEN_W-1:0] cfg_win_len,

    // Read requests, one lane per requester
    input  wire [          `BW_NRD-1:0] s_rd_valid,
    output wire [          `BW_NRD-1:0] s_rd_ready,
    input  wire [`BW_NRD*`BW_CTX_W-1:0] s_rd_ctx,
    input  wire [        `BW_NRD*2-1:0] s_rd_win,
    input  wire [`BW_NRD*`BW_OFF_W-1:0] s_rd_offset,
    input  wire [          `BW_NRD-1:0] s_rd_two,
    input  wire [`BW_NRD*`BW_TAG_W-1:0] s_rd_tag,

    // Write requests, one lane per requester
    input  wire [            `BW_NWR-1:0] s_wr_valid,
    output wire [            `BW_NWR-1:0] s_wr_ready,
    input  wire [  `BW_NWR*`BW_CTX_W-1:0] s_wr_ctx,
    input  wire [  `BW_NWR*`BW_OFF_W-1:0] s_wr_offset,
    input  wire [`BW_NWR*`BW_WRLEN_W-1:0] s_wr_len,
    input  wire [  `BW_NWR*`BW_TAG_W-1:0] s_wr_tag,
    input  wire [            `BW_NWR-1:0] s_wd_valid,
    output wire [            `BW_NWR-1:0] s_wd_ready,
    input  wire [ `BW_NWR*`BW_DATA_W-1:0] s_wd_data,
    input  wire [ `BW_NWR*`BW_STRB_W-1:0] s_wd_strb,
    input  wire [            `BW_NWR-1:0] s_wd_last,

    // Checked reads to bw_marb
    output wire [           `BW_NRD-1:0] m_rd_valid,
    input  wire [           `BW_NRD-1:0] m_rd_ready,
    output wire [ `BW_NRD*`BW_CTX_W-1:0] m_rd_ctx,
    output wire [`BW_NRD*`BW_ADDR_W-1:0] m_rd_addr,
    output wire [           `BW_NRD-1:0] m_rd_two,
    output wire [ `BW_NRD*`BW_TAG_W-1:0] m_rd_tag,
    output wire [ `BW_NRD*`BW_QOS_W-1:0] m_rd_qos,
    output wire [`BW_NRD*`BW_USER_W-1:0] m_rd_stream,

    // Checked writes to bw_marb
    output wire [            `BW_NWR-1:0] m_wr_valid,
    input  wire [            `BW_NWR-1:0] m_wr_ready,
    output wire [  `BW_NWR*`BW_CTX_W-1:0] m_wr_ctx,
    output wire [ `BW_NWR*`BW_ADDR_W-1:0] m_wr_addr,
    output wire [`BW_NWR*`BW_WRLEN_W-1:0] m_wr_len,
    output wire [  `BW_NWR*`BW_TAG_W-1:0] m_wr_tag,
    output wire [  `BW_NWR*`BW_QOS_W-1:0] m_wr_qos,
    output wire [ `BW_NWR*`BW_USER_W-1:0] m_wr_stream,
    output wire [            `BW_NWR-1:0] m_wd_valid,
    input  wire [            `BW_NWR-1:0] m_wd_ready,
    output wire [ `BW_NWR*`BW_DATA_W-1:0] m_wd_data,
    output wire [ `BW_NWR*`BW_STRB_W-1:0] m_wd_strb,
    output wire [            `BW_NWR-1:0] m_wd_last,

    output wire                   fault_valid,
    output wire [  `BW_CTX_W-1:0] fault_ctx,
    output wire [`BW_FAULT_W-1:0] fault_code,
    output wire [ `BW_ADDR_W-1:0] fault_addr,
    output wire [ `BW_LANE_W-1:0] fault_lane,

    output wire [`BW_NCTX-1:0] idle
);

  // Size rules
  generate
    if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
      bw_size_rule_ctx_width_matches_contexts u_rule ();
    end
    if (`BW_NWIN != 4) begin : g_rule_four_windows_per_context
      bw_size_rule_four_windows_per_context u_rule ();
    end
  endgenerate

  localparam NCTX = `BW_NCTX;
  localparam CTX_W = `BW_CTX_W;
  localparam ADDR_W = `BW_ADDR_W;
  localparam OFF_W = `BW_OFF_W;
  localparam TAG_W = `BW_TAG_W;
  localparam QOS_W = `BW_QOS_W;
  localparam USER_W = `BW_USER_W;
  localparam LEN_W = `BW_WRLEN_W;
  localparam NRD = `BW_NRD;
  localparam NWR = `BW_NWR;
  localparam NLANE = NRD + NWR;
  localparam LANE_W = $clog2(NLANE);
  localparam RD_PAYLOAD_W = 1 + TAG_W;
  localparam WR_PAYLOAD_W = LEN_W + TAG_W;
  localparam DECISION_DEPTH = 4;
  localparam DECISION_W = 1 + CTX_W;
  localparam COUNT_W = $clog2(DECISION_DEPTH + 1);

  localparam [LANE_W-1:0] LAST_LANE = NLANE - 1;

  wire [       NLANE-1:0] fault_request;
  wire [       NLANE-1:0] fault_grant;
  wire [ NLANE*CTX_W-1:0] lane_ctx;
  wire [NLANE*ADDR_W-1:0] lane_addr;
  wire [  NLANE*NCTX-1:0] lane_held;
  wire [         NWR-1:0] wr_leave;
  wire [         NWR-1:0] wr_leave_pass;
  wire [         NWR-1:0] decision_ready;
  wire [    NWR*NCTX-1:0] decision_held;

  genvar lane;
  generate
    // Read lanes check the window they name
    for (lane = 0; lane < NRD; lane = lane + 1) begin : g_rd
      wire [RD_PAYLOAD_W-1:0] payload;
      wire                    unused_leave;
      wire                    unused_leave_pass;

      bw_mpu_lane #(
          .PAYLOAD_W(RD_PAYLOAD_W)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .ctx_kill     (ctx_kill),
          .cfg_qos      (cfg_qos),
          .cfg_stream   (cfg_stream),
          .cfg_win_base (cfg_win_base),
          .cfg_win_len  (cfg_win_len),
          .s_valid      (s_rd_valid[lane]),
          .s_ready      (s_rd_ready[lane]),
          .s_ctx        (s_rd_ctx[lane*CTX_W+:CTX_W]),
          .s_win        (s_rd_win[lane*2+:2]),
          .s_offset     (s_rd_offset[lane*OFF_W+:OFF_W]),
          .s_beats      (s_rd_two[lane] ? 5'd2 : 5'd1),
          .s_payload    ({s_rd_two[lane], s_rd_tag[lane*TAG_W+:TAG_W]}),
          .hold         (1'b0),
          .m_valid      (m_rd_valid[lane]),
          .m_ready      (m_rd_ready[lane]),
          .m_ctx        (lane_ctx[lane*CTX_W+:CTX_W]),
          .m_addr       (lane_addr[lane*ADDR_W+:ADDR_W]),
          .m_payload    (payload),
          .m_qos        (m_rd_qos[lane*QOS_W+:QOS_W]),
          .m_stream     (m_rd_stream[lane*USER_W+:USER_W]),
          .fault_request(fault_request[lane]),
          .fault_grant  (fault_grant[lane]),
          .leave        (unused_leave),
          .leave_pass   (unused_leave_pass),
          .held         (lane_held[lane*NCTX+:NCTX])
      );

      assign m_rd_ctx[lane*CTX_W+:CTX_W]    = lane_ctx[lane*CTX_W+:CTX_W];
      assign m_rd_addr[lane*ADDR_W+:ADDR_W] = lane_addr[lane*ADDR_W+:ADDR_W];
      assign m_rd_two[lane]                 = payload[TAG_W];
      assign m_rd_tag[lane*TAG_W+:TAG_W]    = payload[0+:TAG_W];
    end

    // Write lanes always use the feat_out window
    for (lane = 0; lane < NWR; lane = lane + 1) begin : g_wr
      localparam INDEX = NRD + lane;

      wire [WR_PAYLOAD_W-1:0] payload;
      wire [       LEN_W-1:0] len = s_wr_len[lane*LEN_W+:LEN_W];
      wire                    decision_valid;
      wire [  DECISION_W-1:0] decision;
      wire                    decision_pass = decision[CTX_W];
      wire [       CTX_W-1:0] decision_ctx = decision[CTX_W-1:0];
      wire                    beat_take;
      wire                    burst_done;
      wire [     COUNT_W-1:0] decision_level;

      bw_mpu_lane #(
          .PAYLOAD_W(WR_PAYLOAD_W)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .ctx_kill     (ctx_kill),
          .cfg_qos      (cfg_qos),
          .cfg_stream   (cfg_stream),
          .cfg_win_base (cfg_win_base),
          .cfg_win_len  (cfg_win_len),
          .s_valid      (s_wr_valid[lane]),
          .s_ready      (s_wr_ready[lane]),
          .s_ctx        (s_wr_ctx[lane*CTX_W+:CTX_W]),
          .s_win        (`BW_WIN_FEAT_OUT),
          .s_offset     (s_wr_offset[lane*OFF_W+:OFF_W]),
          .s_beats      ({1'b0, len} + 5'd1),
          .s_payload    ({len, s_wr_tag[lane*TAG_W+:TAG_W]}),
          .hold         (!decision_ready[lane]),
          .m_valid      (m_wr_valid[lane]),
          .m_ready      (m_wr_ready[lane]),
          .m_ctx        (lane_ctx[INDEX*CTX_W+:CTX_W]),
          .m_addr       (lane_addr[INDEX*ADDR_W+:ADDR_W]),
          .m_payload    (payload),
          .m_qos        (m_wr_qos[lane*QOS_W+:QOS_W]),
          .m_stream     (m_wr_stream[lane*USER_W+:USER_W]),
          .fault_request(fault_request[INDEX]),
          .fault_grant  (fault_grant[INDEX]),
          .leave        (wr_leave[lane]),
          .leave_pass   (wr_leave_pass[lane]),
          .held         (lane_held[INDEX*NCTX+:NCTX])
      );

      assign m_wr_ctx[lane*CTX_W +: CTX_W]    = lane_ctx[INDEX*CTX_W +: CTX_W];
      assign m_wr_addr[lane*ADDR_W +: ADDR_W] = lane_addr[INDEX*ADDR_W +: ADDR_W];
      assign m_wr_len[lane*LEN_W +: LEN_W]    = payload[TAG_W +: LEN_W];
      assign m_wr_tag[lane*TAG_W +: TAG_W]    = payload[0 +: TAG_W];

      // Remember, in request order, whether each burst's data goes on or is dropped
      bw_fifo #(
          .WIDTH(DECISION_W),
          .DEPTH(DECISION_DEPTH)
      ) u_decision (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(wr_leave[lane]),
          .s_ready(decision_ready[lane]),
          .s_data ({wr_leave_pass[lane], lane_ctx[INDEX*CTX_W+:CTX_W]}),
          .m_valid(decision_valid),
          .m_ready(burst_done),
          .m_data (decision),
          .level  (decision_level)
      );

      // Pass or drain data beats behind their decision
      assign m_wd_valid[lane] = rst_n && s_wd_valid[lane] && decision_valid && decision_pass;
      assign s_wd_ready[lane] = rst_n && decision_valid && (!decision_pass || m_wd_ready[lane]);
      assign m_wd_data[lane*`BW_DATA_W+:`BW_DATA_W] = s_wd_data[lane*`BW_DATA_W+:`BW_DATA_W];
      assign m_wd_strb[lane*`BW_STRB_W+:`BW_STRB_W] = s_wd_strb[lane*`BW_STRB_W+:`BW_STRB_W];
      assign m_wd_last[lane] = s_wd_last[lane];

      assign beat_take = s_wd_valid[lane] && s_wd_ready[lane];
      assign burst_done = beat_take && s_wd_last[lane];

      // Count each context's bursts still owed data
      genvar c;
      for (c = 0; c < NCTX; c = c + 1) begin : g_count
        reg [COUNT_W-1:0] count_reg;

        wire count_up = wr_leave[lane] && (lane_ctx[INDEX*CTX_W+:CTX_W] == c);
        wire count_down = burst_done && (decision_ctx == c);

        always @(posedge clk) begin
          if (!rst_n) begin
            count_reg <= {COUNT_W{1'b0}};
          end else if (count_up && !count_down) begin
            count_reg <= count_reg + 1'b1;
          end else if (count_down && !count_up) begin
            count_reg <= count_reg - 1'b1;
          end
        end

        assign decision_held[lane*NCTX+c] = (count_reg != {COUNT_W{1'b0}});
      end

      wire unused_level = &{1'b0, decision_level};
    end
  endgenerate

  // Grant one window fault per cycle, rotating over the lanes
  reg     [LANE_W-1:0] rr_reg;
  reg     [ NLANE-1:0] at_or_after;
  reg     [ NLANE-1:0] grant;
  reg     [LANE_W-1:0] pick;
  reg     [ CTX_W-1:0] pick_ctx;
  reg     [ADDR_W-1:0] pick_addr;
  integer              step;

  wire                 pick_valid = |fault_request;
  wire                 ahead_any = |(fault_request & at_or_after);

  always @* begin
    for (step = 0; step < NLANE; step = step + 1) begin
      at_or_after[step] = (step[LANE_W-1:0] >= rr_reg);
    end
  end

  always @* begin
    grant     = {NLANE{1'b0}};
    pick      = {LANE_W{1'b0}};
    pick_ctx  = {CTX_W{1'b0}};
    pick_addr = {ADDR_W{1'b0}};
    for (step = NLANE - 1; step >= 0; step = step - 1) begin
      if (fault_request[step] && (at_or_after[step] || !ahead_any)) begin
        grant     = {{(NLANE - 1) {1'b0}}, 1'b1} << step;
        pick      = step[LANE_W-1:0];
        pick_ctx  = lane_ctx[step*CTX_W+:CTX_W];
        pick_addr = lane_addr[step*ADDR_W+:ADDR_W];
      end
    end
  end

  assign fault_grant = grant;

  reg              fault_valid_reg;
  reg [ CTX_W-1:0] fault_ctx_reg;
  reg [ADDR_W-1:0] fault_addr_reg;
  reg [LANE_W-1:0] fault_lane_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_valid_reg <= 1'b0;
      rr_reg          <= {LANE_W{1'b0}};
    end else begin
      fault_valid_reg <= pick_valid;
      if (pick_valid) begin
        rr_reg <= (pick == LAST_LANE) ? {LANE_W{1'b0}} : pick + 1'b1;
      end
    end
    if (pick_valid) begin
      fault_ctx_reg  <= pick_ctx;
      fault_addr_reg <= pick_addr;
      fault_lane_reg <= pick;
    end
  end

  assign fault_valid = rst_n && fault_valid_reg;
  assign fault_ctx   = fault_ctx_reg;
  assign fault_code  = `BW_FAULT_WINDOW;
  assign fault_addr  = fault_addr_reg;
  assign fault_lane  = fault_lane_reg;

  // A context is idle when no lane holds its request and no burst of it owes data
  reg     [NCTX-1:0] busy;
  integer            index;

  always @* begin
    busy = {NCTX{1'b0}};
    for (index = 0; index < NLANE; index = index + 1) begin
      busy = busy | lane_held[index*NCTX+:NCTX];
    end
    for (index = 0; index < NWR; index = index + 1) begin
      busy = busy | decision_held[index*NCTX+:NCTX];
    end
  end

  assign idle = ~busy;

endmodule
