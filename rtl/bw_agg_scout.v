// Aggregation stream-order scout
`include "bw_defs.vh"

module bw_agg_scout #(
    parameter ITEM_W       = 8,
    parameter QUEUE_DEPTH  = 4,
    parameter POS_INFO     = 0,
    parameter POS_DST      = 0,
    parameter POS_PAIR     = 0,
    parameter POS_PAIR_DST = 0,
    parameter POS_WRITE    = 2
) (
    input wire clk,
    input wire rst_n,

    // Input item
    input wire                  valid,
    input wire                  killed,
    input wire                  push,
    input wire                  marker,
    input wire                  hub,
    input wire [`BW_VOFF_W-1:0] dst,
    input wire                  run_first,
    input wire                  run_last,
    input wire                  dst_first,
    input wire                  chunk_last,
    input wire                  pair,
    input wire [`BW_VOFF_W-1:0] pair_dst,
    input wire                  pair_dst_first,

    // Partial-row request of the input item sent
    input wire partial_send,

    // Queue slots
    input wire [       QUEUE_DEPTH-1:0] queue_held,
    input wire [QUEUE_DEPTH*ITEM_W-1:0] queue_entries,

    output wire                sent,
    output wire                partial,
    output wire                pair_partial,
    output reg                 queued_write,
    output reg                 queued_pair_write,
    output reg  [`BW_NCTX-1:0] queued_contexts
);

  reg                   scout_sent_reg;
  reg                   scout_valid_reg;
  reg  [`BW_VOFF_W-1:0] scout_dst_reg;

  // The input item's run starts from a partial row, judged in stream order as at the head
  wire                  input_continue = scout_valid_reg && (scout_dst_reg == dst);
  assign partial = !marker && run_first && !dst_first && !hub && !input_continue;
  assign pair_partial = !marker && pair && !pair_dst_first;
  assign sent = scout_sent_reg;

  // Queued items that hold a write of the input item's destination
  reg [`BW_VOFF_W-1:0] slot_dst;
  reg [`BW_VOFF_W-1:0] slot_pair_dst;
  reg slot_write;
  reg slot_pair;
  // Only the context is needed from a queued item's info
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BW_WUI_W-1:0] slot_info;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`BW_CTX_W-1:0] slot_ctx;
  integer slot;
  always @* begin
    queued_write      = 1'b0;
    queued_pair_write = 1'b0;
    queued_contexts   = {`BW_NCTX{1'b0}};
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      slot_info     = queue_entries[slot*ITEM_W+POS_INFO+:`BW_WUI_W];
      slot_ctx      = slot_info[`BW_WUI_CTX];
      slot_write    = queue_entries[slot*ITEM_W+POS_WRITE];
      slot_dst      = queue_entries[slot*ITEM_W+POS_DST+:`BW_VOFF_W];
      slot_pair     = queue_entries[slot*ITEM_W+POS_PAIR];
      slot_pair_dst = queue_entries[slot*ITEM_W+POS_PAIR_DST+:`BW_VOFF_W];
      if (queue_held[slot]) begin
        queued_contexts[slot_ctx] = 1'b1;
        if ((slot_write && slot_dst == dst) || (slot_pair && slot_pair_dst == dst)) begin
          queued_write = 1'b1;
        end
        if ((slot_write && slot_dst == pair_dst) || (slot_pair && slot_pair_dst == pair_dst)) begin
          queued_pair_write = 1'b1;
        end
      end
    end
  end

  // Scout state in stream order
  reg                  scout_sent_next;
  reg                  scout_valid_next;
  reg [`BW_VOFF_W-1:0] scout_dst_next;
  always @* begin
    scout_sent_next  = scout_sent_reg;
    scout_valid_next = scout_valid_reg;
    scout_dst_next   = scout_dst_reg;
    if (partial_send) begin
      scout_sent_next = 1'b1;
    end
    if (push) begin
      scout_sent_next = 1'b0;
      if (marker) begin
        scout_valid_next = 1'b0;
      end else if (pair) begin
        scout_valid_next = 1'b0;
      end else if (run_last && chunk_last) begin
        scout_valid_next = 1'b1;
        scout_dst_next   = dst;
      end
    end
    if (valid && killed) begin
      scout_sent_next  = 1'b0;
      scout_valid_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      scout_sent_reg  <= 1'b0;
      scout_valid_reg <= 1'b0;
      scout_dst_reg   <= {`BW_VOFF_W{1'b0}};
    end else begin
      scout_sent_reg  <= scout_sent_next;
      scout_valid_reg <= scout_valid_next;
      scout_dst_reg   <= scout_dst_next;
    end
  end

endmodule
