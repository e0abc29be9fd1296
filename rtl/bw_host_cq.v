// Completion record writer
`include "bw_defs.vh"

module bw_host_cq (
    input wire clk,
    input wire rst_n,

    input wire [           `BW_NCTX-1:0] ctx_live,
    input wire [           `BW_NCTX-1:0] ctx_open,
    input wire [ `BW_NCTX*`BW_PTR_W-1:0] cfg_cq_base,
    input wire [`BW_NCTX*`BW_RING_W-1:0] cfg_cq_size,
    input wire [`BW_NCTX*`BW_GRAN_W-1:0] cfg_out_base,

    input wire                  done_valid,
    input wire [ `BW_CTX_W-1:0] done_ctx,
    input wire [`BW_RING_W-1:0] done_ring_idx,

    output wire                   m_wr_valid,
    input  wire                   m_wr_ready,
    output wire [  `BW_CTX_W-1:0] m_wr_ctx,
    output wire [  `BW_OFF_W-1:0] m_wr_offset,
    output wire [`BW_WRLEN_W-1:0] m_wr_len,
    output wire [  `BW_TAG_W-1:0] m_wr_tag,
    output wire                   m_wd_valid,
    input  wire                   m_wd_ready,
    output wire [ `BW_DATA_W-1:0] m_wd_data,
    output wire [ `BW_STRB_W-1:0] m_wd_strb,
    output wire                   m_wd_last,
    input  wire                   s_wb0_valid,
    input  wire [  `BW_TAG_W-1:0] s_wb0_tag,
    input  wire                   s_wb0_err,
    input  wire                   s_wb1_valid,
    input  wire [  `BW_TAG_W-1:0] s_wb1_tag,
    input  wire                   s_wb1_err,

    output wire [        `BW_NCTX*32-1:0] done_count,
    output wire [           `BW_NCTX-1:0] done_inc,
    output wire [           `BW_NCTX-1:0] cq_err,
    output wire [`BW_NCTX*`BW_ADDR_W-1:0] cq_err_addr,
    input  wire [           `BW_NCTX-1:0] record_stop,
    output wire [           `BW_NCTX-1:0] busy,
    output wire [           `BW_NCTX-1:0] room
);

  localparam NCTX = `BW_NCTX;
  localparam CTX_W = `BW_CTX_W;
  localparam OFF_W = `BW_OFF_W;
  localparam PTR_W = `BW_PTR_W;
  localparam RING_W = `BW_RING_W;
  localparam GRAN_W = `BW_GRAN_W;
  localparam ADDR_W = `BW_ADDR_W;
  localparam QUEUE_DEPTH = 4;
  localparam LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  localparam [15:0] RECORD_MAGIC = 16'h4357;

  // Sender state
  reg                        send_busy_reg;
  reg                        send_busy_next;
  reg     [       CTX_W-1:0] send_ctx_reg;
  reg     [       CTX_W-1:0] send_ctx_next;
  reg                        wr_sent_reg;
  reg                        wr_sent_next;
  reg                        wd_sent_reg;
  reg                        wd_sent_next;
  reg     [       OFF_W-1:0] send_offset_reg;
  reg     [       OFF_W-1:0] send_offset_next;
  reg     [      RING_W-1:0] send_ring_idx_reg;
  reg     [      RING_W-1:0] send_ring_idx_next;
  reg     [            31:0] send_count_reg;
  reg     [            31:0] send_count_next;
  reg     [        NCTX-1:0] after_next;
  reg     [        NCTX-1:0] outstanding_reg;
  reg     [        NCTX-1:0] outstanding_next;

  wire    [        NCTX-1:0] queue_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bound checker, because room holds a layer's first work unit back
  wire    [        NCTX-1:0] queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [NCTX*LEVEL_W-1:0] queue_level;
  wire    [        NCTX-1:0] queue_pop;
  wire    [ NCTX*RING_W-1:0] queue_ring_idx;
  wire    [  NCTX*OFF_W-1:0] record_offset;
  wire    [     NCTX*32-1:0] count_after;
  wire    [        NCTX-1:0] ack_hit;
  wire    [        NCTX-1:0] ack_err;

  // Pick the next context with a queued completion and no record in flight
  // The round-robin start is kept as a mask of the contexts after the last one picked, so the
  // pick is a one-hot priority select and the record fields leave through an AND-OR mux.
  // A context whose held fault is due writes no more records, because the fault's layer is next
  wire    [        NCTX-1:0] candidate = queue_valid & ctx_live & ~outstanding_reg & ~record_stop;

  reg     [        NCTX-1:0] after_reg;
  reg     [        NCTX-1:0] pick_hot;
  reg     [        NCTX-1:0] pick_above;
  reg     [       CTX_W-1:0] pick_ctx;
  reg     [       OFF_W-1:0] pick_offset;
  reg     [      RING_W-1:0] pick_ring_idx;
  reg     [            31:0] pick_count;
  reg                        pick_seen;
  integer                    step;

  wire    [        NCTX-1:0] candidate_after = candidate & after_reg;
  wire    [        NCTX-1:0] pick_from = (|candidate_after) ? candidate_after : candidate;
  wire                       pick_valid = |candidate;

  always @* begin
    pick_hot   = {NCTX{1'b0}};
    pick_above = {NCTX{1'b0}};
    pick_seen  = 1'b0;
    for (step = 0; step < NCTX; step = step + 1) begin
      pick_above[step] = pick_seen;
      if (pick_from[step] && !pick_seen) begin
        pick_hot[step] = 1'b1;
        pick_seen      = 1'b1;
      end
    end
  end

  always @* begin
    pick_ctx      = {CTX_W{1'b0}};
    pick_offset   = {OFF_W{1'b0}};
    pick_ring_idx = {RING_W{1'b0}};
    pick_count    = 32'd0;
    for (step = 0; step < NCTX; step = step + 1) begin
      pick_ctx      = pick_ctx | ({CTX_W{pick_hot[step]}} & step[CTX_W-1:0]);
      pick_offset   = pick_offset | ({OFF_W{pick_hot[step]}} & record_offset[step*OFF_W+:OFF_W]);
      pick_ring_idx = pick_ring_idx | ({RING_W{pick_hot[step]}} & queue_ring_idx[step*RING_W+:RING_W]);
      pick_count    = pick_count | ({32{pick_hot[step]}} & count_after[step*32+:32]);
    end
  end

  wire launch = !send_busy_reg && pick_valid;
  wire wr_take = m_wr_valid && m_wr_ready;
  wire wd_take = m_wd_valid && m_wd_ready;

  genvar c;
  generate
    for (c = 0; c < NCTX; c = c + 1) begin : g_ctx
      reg  [      31:0] count_reg;
      reg  [RING_W-1:0] index_reg;

      wire [RING_W-1:0] size = cfg_cq_size[c*RING_W+:RING_W];
      wire [  RING_W:0] index_up = {1'b0, index_reg} + 1'b1;
      wire              push = done_valid && (done_ctx == c) && ctx_live[c];
      wire              hit0 = s_wb0_valid && (s_wb0_tag[CTX_W-1:0] == c) && outstanding_reg[c];
      wire              hit1 = s_wb1_valid && (s_wb1_tag[CTX_W-1:0] == c) && outstanding_reg[c];

      // Queue completions of a live context
      bw_fifo #(
          .WIDTH(RING_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(push),
          .s_ready(queue_ready[c]),
          .s_data (done_ring_idx),
          .m_valid(queue_valid[c]),
          .m_ready(queue_pop[c]),
          .m_data (queue_ring_idx[c*RING_W+:RING_W]),
          .level  (queue_level[c*LEVEL_W+:LEVEL_W])
      );

      // Drop queued completions of a killed context, else pop on launch
      assign queue_pop[c] = queue_valid[c] && (!ctx_live[c] || (launch && pick_hot[c]));

      assign ack_hit[c] = hit0 || hit1;
      assign ack_err[c] = (hit0 && s_wb0_err) || (hit1 && s_wb1_err);

      assign record_offset[c*OFF_W +: OFF_W] = {{(OFF_W-PTR_W){1'b0}}, cfg_cq_base[c*PTR_W +: PTR_W]} +
                                               {{(OFF_W-RING_W-6){1'b0}}, index_reg, 6'b000000};
      assign count_after[c*32+:32] = count_reg + 32'd1;

      assign done_count[c*32+:32] = count_reg;
      assign done_inc[c] = ack_hit[c] && !ack_err[c];
      assign cq_err[c] = ack_hit[c] && ack_err[c];

      // Register the address of the record in flight for a fault
      // One record per context is in flight and its slot only moves on its acknowledgement,
      // so the address settles long before an error response can return. The window and
      // queue bases change only while the context is closed, so their sum is registered too.
      reg [ADDR_W-1:0] err_base_reg;
      reg [ADDR_W-1:0] err_addr_reg;

      always @(posedge clk) begin
        err_base_reg <= {cfg_out_base[c*GRAN_W +: GRAN_W], 6'b000000} +
                        {{(ADDR_W-PTR_W){1'b0}}, cfg_cq_base[c*PTR_W +: PTR_W]};
        err_addr_reg <= err_base_reg + {{(ADDR_W-RING_W-6){1'b0}}, index_reg, 6'b000000};
      end

      assign cq_err_addr[c*ADDR_W +: ADDR_W] = err_addr_reg;
      assign busy[c] = queue_valid[c] || (send_busy_reg && (send_ctx_reg == c));

      // Leave room for the done of a layer dispatched now and one arriving in the same cycle
      assign room[c] = queue_level[c*LEVEL_W+:LEVEL_W] <= QUEUE_DEPTH - 2;

      // Count acknowledged records and advance the queue slot
      always @(posedge clk) begin
        if (!rst_n || ctx_open[c]) begin
          count_reg <= 32'd0;
          index_reg <= {RING_W{1'b0}};
        end else if (done_inc[c]) begin
          count_reg <= count_reg + 32'd1;
          index_reg <= (index_up >= {1'b0, size}) ? {RING_W{1'b0}} : index_up[RING_W-1:0];
        end
      end
    end
  endgenerate

  // Advance the sender
  always @* begin
    send_busy_next     = send_busy_reg;
    send_ctx_next      = send_ctx_reg;
    wr_sent_next       = wr_sent_reg;
    wd_sent_next       = wd_sent_reg;
    send_offset_next   = send_offset_reg;
    send_ring_idx_next = send_ring_idx_reg;
    send_count_next    = send_count_reg;
    after_next         = after_reg;
    outstanding_next   = outstanding_reg & ~ack_hit & ~ctx_open;

    if (launch) begin
      send_busy_next             = 1'b1;
      send_ctx_next              = pick_ctx;
      wr_sent_next               = 1'b0;
      wd_sent_next               = 1'b0;
      send_offset_next           = pick_offset;
      send_ring_idx_next         = pick_ring_idx;
      send_count_next            = pick_count;
      after_next                 = pick_above;
      outstanding_next           = outstanding_next | pick_hot;
    end else if (send_busy_reg) begin
      wr_sent_next = wr_sent_reg || wr_take;
      wd_sent_next = wd_sent_reg || wd_take;
      if ((wr_sent_reg || wr_take) && (wd_sent_reg || wd_take)) begin
        send_busy_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      send_busy_reg   <= 1'b0;
      wr_sent_reg     <= 1'b0;
      wd_sent_reg     <= 1'b0;
      after_reg       <= {NCTX{1'b0}};
      outstanding_reg <= {NCTX{1'b0}};
    end else begin
      send_busy_reg   <= send_busy_next;
      wr_sent_reg     <= wr_sent_next;
      wd_sent_reg     <= wd_sent_next;
      after_reg       <= after_next;
      outstanding_reg <= outstanding_next;
    end
    send_ctx_reg      <= send_ctx_next;
    send_offset_reg   <= send_offset_next;
    send_ring_idx_reg <= send_ring_idx_next;
    send_count_reg    <= send_count_next;
  end

  // One-beat record request and data
  assign m_wr_valid = rst_n && send_busy_reg && !wr_sent_reg;
  assign m_wr_ctx = send_ctx_reg;
  assign m_wr_offset = send_offset_reg;
  assign m_wr_len = {`BW_WRLEN_W{1'b0}};
  assign m_wr_tag = {{(`BW_TAG_W - CTX_W) {1'b0}}, send_ctx_reg};

  assign m_wd_valid = rst_n && send_busy_reg && !wd_sent_reg;
  assign m_wd_data = {
    {(`BW_DATA_W - 96) {1'b0}},
    send_count_reg,
    {(32 - RING_W) {1'b0}},
    send_ring_idx_reg,
    RECORD_MAGIC,
    `BW_FAULT_NONE,
    {(8 - CTX_W) {1'b0}},
    send_ctx_reg
  };
  assign m_wd_strb = {`BW_STRB_W{1'b1}};
  assign m_wd_last = 1'b1;

  // Only the context bits of an acknowledgement tag are used
  wire unused_tag_bits = &{1'b0, s_wb0_tag[`BW_TAG_W-1:CTX_W], s_wb1_tag[`BW_TAG_W-1:CTX_W]};

endmodule
