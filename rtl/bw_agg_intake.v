// Aggregation intake
`include "bw_defs.vh"

module bw_agg_intake (
    input wire clk,
    input wire rst_n,

    input wire [`BW_NCTX-1:0] ctx_kill,

    // Edges with feature chunks from bw_gather
    input wire s_feat_valid,
    output wire s_feat_ready,
    input wire s_feat_marker,
    input wire [`BW_BEAT_BYTES*8-1:0] s_feat_data,
    input wire [2:0] s_feat_terms,
    input wire [`BW_AGG_CHUNK_W-1:0] s_feat_chunk,
    input wire s_feat_chunk_last,
    input wire [`BW_VOFF_W-1:0] s_feat_dst,
    input wire [`BW_BEAT_TERMS*16-1:0] s_feat_coef,
    input wire [`BW_BEAT_TERMS-1:0] s_feat_self,
    input wire s_feat_run_first,
    input wire s_feat_run_last,
    input wire s_feat_dst_first,
    input wire s_feat_dst_last,
    input wire [`BW_WUI_W-1:0] s_feat_info,
    input wire s_feat_pair,
    input wire [`BW_VOFF_W-1:0] s_feat_pair_dst,
    input wire [1:0] s_feat_pair_terms,
    input wire s_feat_pair_dst_first,
    input wire s_feat_pair_dst_last,
    input wire s_feat_pair_run_last,

    // Input item ahead of the queue, and its partial-row request
    output wire feed_valid,
    output wire [`BW_WUI_W-1:0] feed_info,
    output wire [`BW_AGG_CHUNK_W-1:0] feed_chunk,
    output wire [`BW_VOFF_W-1:0] feed_dst,
    output wire feed_pair,
    output wire [`BW_VOFF_W-1:0] feed_pair_dst,
    output wire feed_ready,
    output wire feed_marker,
    output wire [2:0] feed_terms,
    output wire feed_run_first,
    output wire feed_run_last,
    output wire feed_pair_run_last,
    output wire scout_sent,
    output wire input_partial,
    output wire input_pair_partial,
    output wire queued_write,
    output wire queued_pair_write,
    input wire partial_send,

    // Head item of the queue
    output wire                         item_valid,
    input  wire                         item_ready,
    output wire [        `BW_WUI_W-1:0] item_info,
    output wire                         item_marker,
    output wire [ `BW_BEAT_BYTES*8-1:0] item_data,
    output wire [                  2:0] item_terms,
    output wire [   `BW_BEAT_TERMS-1:0] item_selves,
    output wire [`BW_BEAT_TERMS*16-1:0] item_coefs,
    output wire [  `BW_AGG_CHUNK_W-1:0] item_chunk,
    output wire [                  1:0] item_track,
    output wire                         item_chunk_last,
    output wire [       `BW_VOFF_W-1:0] item_dst,
    output wire                         item_run_first,
    output wire                         item_run_last,
    output wire                         item_dst_first,
    output wire                         item_dst_last,
    output wire                         item_pair,
    output wire [       `BW_VOFF_W-1:0] item_pair_dst,
    output wire [                  1:0] item_pair_terms,
    output wire                         item_pair_dst_first,
    output wire                         item_pair_dst_last,
    output wire                         item_pair_run_last,

    // Contexts with an item held here
    output reg [`BW_NCTX-1:0] busy
);

  localparam CHUNK_W = `BW_AGG_CHUNK_W;

  // Input queue of whole items
  localparam QUEUE_DEPTH = 4;
  localparam POS_COEF = 4;
  localparam POS_DST = POS_COEF + `BW_BEAT_TERMS * 16;
  localparam POS_CHUNK_LAST = POS_DST + `BW_VOFF_W;
  localparam POS_CHUNK = POS_CHUNK_LAST + 1;
  localparam POS_DATA = POS_CHUNK + CHUNK_W;
  localparam POS_MARKER = POS_DATA + `BW_BEAT_BYTES * 8;
  localparam POS_INFO = POS_MARKER + 1;
  localparam POS_TERMS = POS_INFO + `BW_WUI_W;
  localparam POS_SELF = POS_TERMS + 3;
  localparam POS_PAIR = POS_SELF + `BW_BEAT_TERMS;
  localparam POS_PAIR_DST = POS_PAIR + 1;
  localparam POS_PAIR_TERMS = POS_PAIR_DST + `BW_VOFF_W;
  localparam POS_PAIR_FIRST = POS_PAIR_TERMS + 2;
  localparam POS_PAIR_LAST = POS_PAIR_FIRST + 1;
  localparam POS_TRACK = POS_PAIR_LAST + 1;
  localparam POS_PAIR_RUN_LAST = POS_TRACK + 2;
  localparam ITEM_W = POS_PAIR_RUN_LAST + 1;

  // Stream after the BF16 reorder window
  wire [`BW_BEAT_BYTES*8-1:0] feed_data;
  wire feed_chunk_last;
  wire [`BW_BEAT_TERMS*16-1:0] feed_coef;
  wire [`BW_BEAT_TERMS-1:0] feed_self;
  wire feed_dst_first;
  wire feed_dst_last;
  wire [1:0] feed_pair_terms;
  wire feed_pair_dst_first;
  wire feed_pair_dst_last;
  wire [1:0] feed_track;
  wire [`BW_NCTX-1:0] window_busy;

  // Register the stream at the port
  // The slice keeps s_feat_ready off the data of the offered item. Without it the ready came
  // from the partial-read and write-pending checks of the item through the window, a path from
  // input to output that two port budgets do not leave room for.
  localparam INLET_W = 1 + `BW_BEAT_BYTES * 8 + 3 + CHUNK_W + 1 + `BW_VOFF_W + `BW_BEAT_TERMS * 16 +
                       `BW_BEAT_TERMS + 4 + `BW_WUI_W + 1 + `BW_VOFF_W + 2 + 3;

  wire inlet_valid;
  wire inlet_ready;
  wire inlet_marker;
  wire [`BW_BEAT_BYTES*8-1:0] inlet_data;
  wire [2:0] inlet_terms;
  wire [CHUNK_W-1:0] inlet_chunk;
  wire inlet_chunk_last;
  wire [`BW_VOFF_W-1:0] inlet_dst;
  wire [`BW_BEAT_TERMS*16-1:0] inlet_coef;
  wire [`BW_BEAT_TERMS-1:0] inlet_self;
  wire inlet_run_first;
  wire inlet_run_last;
  wire inlet_dst_first;
  wire inlet_dst_last;
  wire [`BW_WUI_W-1:0] inlet_info;
  wire inlet_pair;
  wire [`BW_VOFF_W-1:0] inlet_pair_dst;
  wire [1:0] inlet_pair_terms;
  wire inlet_pair_dst_first;
  wire inlet_pair_dst_last;
  wire inlet_pair_run_last;

  bw_skid #(
      .WIDTH(INLET_W)
  ) u_inlet (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(s_feat_valid),
      .s_ready(s_feat_ready),
      .s_data({
        s_feat_marker,
        s_feat_data,
        s_feat_terms,
        s_feat_chunk,
        s_feat_chunk_last,
        s_feat_dst,
        s_feat_coef,
        s_feat_self,
        s_feat_run_first,
        s_feat_run_last,
        s_feat_dst_first,
        s_feat_dst_last,
        s_feat_info,
        s_feat_pair,
        s_feat_pair_dst,
        s_feat_pair_terms,
        s_feat_pair_dst_first,
        s_feat_pair_dst_last,
        s_feat_pair_run_last
      }),
      .m_valid(inlet_valid),
      .m_ready(inlet_ready),
      .m_data({
        inlet_marker,
        inlet_data,
        inlet_terms,
        inlet_chunk,
        inlet_chunk_last,
        inlet_dst,
        inlet_coef,
        inlet_self,
        inlet_run_first,
        inlet_run_last,
        inlet_dst_first,
        inlet_dst_last,
        inlet_info,
        inlet_pair,
        inlet_pair_dst,
        inlet_pair_terms,
        inlet_pair_dst_first,
        inlet_pair_dst_last,
        inlet_pair_run_last
      })
  );

  // Keep the contexts of the items in the slice, oldest in entry 0
  reg [1:0] inlet_held_reg;
  reg [`BW_CTX_W-1:0] inlet_ctx_reg[0:1];
  wire inlet_push = s_feat_valid && s_feat_ready;
  wire inlet_pop = inlet_valid && inlet_ready;
  wire [`BW_CTX_W-1:0] inlet_push_ctx = s_feat_info[`BW_WUI_CTX];

  always @(posedge clk) begin
    if (!rst_n) begin
      inlet_held_reg <= 2'b00;
    end else begin
      case ({
        inlet_push, inlet_pop
      })
        2'b10:   inlet_held_reg <= {inlet_held_reg[0], 1'b1};
        2'b01:   inlet_held_reg <= {1'b0, inlet_held_reg[1]};
        default: inlet_held_reg <= inlet_held_reg;
      endcase
    end
    if (inlet_pop) begin
      inlet_ctx_reg[0] <= inlet_held_reg[1] ? inlet_ctx_reg[1] : inlet_push_ctx;
    end else if (inlet_push && !inlet_held_reg[0]) begin
      inlet_ctx_reg[0] <= inlet_push_ctx;
    end
    if (inlet_push && (inlet_pop ? inlet_held_reg[1] : inlet_held_reg[0])) begin
      inlet_ctx_reg[1] <= inlet_push_ctx;
    end
  end

  // Interleave BF16 runs of short rows
  bw_agg_reorder u_reorder (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_kill(ctx_kill),
      .s_valid(inlet_valid),
      .s_ready(inlet_ready),
      .s_marker(inlet_marker),
      .s_data(inlet_data),
      .s_terms(inlet_terms),
      .s_chunk(inlet_chunk),
      .s_chunk_last(inlet_chunk_last),
      .s_dst(inlet_dst),
      .s_coef(inlet_coef),
      .s_self(inlet_self),
      .s_run_first(inlet_run_first),
      .s_run_last(inlet_run_last),
      .s_dst_first(inlet_dst_first),
      .s_dst_last(inlet_dst_last),
      .s_info(inlet_info),
      .s_pair(inlet_pair),
      .s_pair_dst(inlet_pair_dst),
      .s_pair_terms(inlet_pair_terms),
      .s_pair_dst_first(inlet_pair_dst_first),
      .s_pair_dst_last(inlet_pair_dst_last),
      .s_pair_run_last(inlet_pair_run_last),
      .m_valid(feed_valid),
      .m_ready(feed_ready),
      .m_marker(feed_marker),
      .m_data(feed_data),
      .m_terms(feed_terms),
      .m_chunk(feed_chunk),
      .m_chunk_last(feed_chunk_last),
      .m_dst(feed_dst),
      .m_coef(feed_coef),
      .m_self(feed_self),
      .m_run_first(feed_run_first),
      .m_run_last(feed_run_last),
      .m_dst_first(feed_dst_first),
      .m_dst_last(feed_dst_last),
      .m_info(feed_info),
      .m_pair(feed_pair),
      .m_pair_dst(feed_pair_dst),
      .m_pair_terms(feed_pair_terms),
      .m_pair_dst_first(feed_pair_dst_first),
      .m_pair_dst_last(feed_pair_dst_last),
      .m_pair_run_last(feed_pair_run_last),
      .m_track(feed_track),
      .busy(window_busy)
  );

  // Input item fields
  wire [`BW_CTX_W-1:0] input_ctx = feed_info[`BW_WUI_CTX];
  wire input_hub = feed_info[`BW_WUI_HUB];
  wire input_killed = ctx_kill[input_ctx];

  // A partial run enters the queue in the cycle its read is sent, and its count base follows a cycle later
  wire input_needs = input_partial || input_pair_partial;
  wire input_cleared = !input_needs || scout_sent || partial_send;

  // Queue between the stream and the head
  wire queue_ready;
  wire queue_push = feed_valid && !input_killed && input_cleared && queue_ready;
  wire [QUEUE_DEPTH-1:0] queue_held;
  wire [QUEUE_DEPTH*ITEM_W-1:0] queue_entries;
  wire [ITEM_W-1:0] queue_in;
  wire [ITEM_W-1:0] queue_out;

  assign queue_in = {
    feed_pair_run_last,
    feed_track,
    feed_pair_dst_last,
    feed_pair_dst_first,
    feed_pair_terms,
    feed_pair_dst,
    feed_pair,
    feed_self,
    feed_terms,
    feed_info,
    feed_marker,
    feed_data,
    feed_chunk,
    feed_chunk_last,
    feed_dst,
    feed_coef,
    feed_run_first,
    feed_run_last,
    feed_dst_first,
    feed_dst_last
  };

  bw_agg_queue #(
      .WIDTH(ITEM_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(queue_push),
      .s_ready(queue_ready),
      .s_data (queue_in),
      .m_valid(item_valid),
      .m_ready(item_ready),
      .m_data (queue_out),
      .held   (queue_held),
      .entries(queue_entries)
  );

  assign item_info = queue_out[POS_INFO+:`BW_WUI_W];
  assign item_marker = queue_out[POS_MARKER];
  assign item_data = queue_out[POS_DATA+:`BW_BEAT_BYTES*8];
  assign item_terms = queue_out[POS_TERMS+:3];
  assign item_selves = queue_out[POS_SELF+:`BW_BEAT_TERMS];
  assign item_coefs = queue_out[POS_COEF+:`BW_BEAT_TERMS*16];
  assign item_chunk = queue_out[POS_CHUNK+:CHUNK_W];
  assign item_track = queue_out[POS_TRACK+:2];
  assign item_chunk_last = queue_out[POS_CHUNK_LAST];
  assign item_dst = queue_out[POS_DST+:`BW_VOFF_W];
  assign item_run_first = queue_out[3];
  assign item_run_last = queue_out[2];
  assign item_dst_first = queue_out[1];
  assign item_dst_last = queue_out[0];
  assign item_pair = queue_out[POS_PAIR];
  assign item_pair_dst = queue_out[POS_PAIR_DST+:`BW_VOFF_W];
  assign item_pair_terms = queue_out[POS_PAIR_TERMS+:2];
  assign item_pair_dst_first = queue_out[POS_PAIR_FIRST];
  assign item_pair_dst_last = queue_out[POS_PAIR_LAST];
  assign item_pair_run_last = queue_out[POS_PAIR_RUN_LAST];

  // Judge the input item in stream order against the queued items
  wire [`BW_NCTX-1:0] queued_contexts;

  bw_agg_scout #(
      .ITEM_W      (ITEM_W),
      .QUEUE_DEPTH (QUEUE_DEPTH),
      .POS_INFO    (POS_INFO),
      .POS_DST     (POS_DST),
      .POS_PAIR    (POS_PAIR),
      .POS_PAIR_DST(POS_PAIR_DST),
      .POS_WRITE   (2)
  ) u_scout (
      .clk              (clk),
      .rst_n            (rst_n),
      .valid            (feed_valid),
      .killed           (input_killed),
      .push             (queue_push),
      .marker           (feed_marker),
      .hub              (input_hub),
      .dst              (feed_dst),
      .run_first        (feed_run_first),
      .run_last         (feed_run_last),
      .dst_first        (feed_dst_first),
      .chunk_last       (feed_chunk_last),
      .pair             (feed_pair),
      .pair_dst         (feed_pair_dst),
      .pair_dst_first   (feed_pair_dst_first),
      .partial_send     (partial_send),
      .queue_held       (queue_held),
      .queue_entries    (queue_entries),
      .sent             (scout_sent),
      .partial          (input_partial),
      .pair_partial     (input_pair_partial),
      .queued_write     (queued_write),
      .queued_pair_write(queued_pair_write),
      .queued_contexts  (queued_contexts)
  );

  // Contexts held in the slice, the window or the queue
  integer c;
  always @* begin
    for (c = 0; c < `BW_NCTX; c = c + 1) begin
      busy[c] = (queue_push && (input_ctx == c[`BW_CTX_W-1:0])) ||
                queued_contexts[c] || window_busy[c] ||
                (inlet_held_reg[0] && (inlet_ctx_reg[0] == c[`BW_CTX_W-1:0])) ||
                (inlet_held_reg[1] && (inlet_ctx_reg[1] == c[`BW_CTX_W-1:0])) ||
                (inlet_push && (inlet_push_ctx == c[`BW_CTX_W-1:0]));
    end
  end

  assign feed_ready = rst_n && (input_killed || (queue_ready && input_cleared));

endmodule
