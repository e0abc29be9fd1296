// Aggregation engine
`include "bw_defs.vh"

module bw_agg (
    input wire clk,
    input wire rst_n,

    input wire [`BW_NCTX-1:0] ctx_kill,

    // Edges with feature chunks from bw_gather
    input  wire                                s_feat_valid,
    output wire                                s_feat_ready,
    input  wire                                s_feat_marker,
    input  wire [        `BW_BEAT_BYTES*8-1:0] s_feat_data,
    input  wire [                         2:0] s_feat_terms,
    input  wire [         `BW_AGG_CHUNK_W-1:0] s_feat_chunk,
    input  wire                                s_feat_chunk_last,
    // Source rows only order edges upstream
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BW_BEAT_TERMS*`BW_VTX_W-1:0] s_feat_src,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              `BW_VOFF_W-1:0] s_feat_dst,
    input  wire [       `BW_BEAT_TERMS*16-1:0] s_feat_coef,
    input  wire [          `BW_BEAT_TERMS-1:0] s_feat_self,
    input  wire                                s_feat_run_first,
    input  wire                                s_feat_run_last,
    input  wire                                s_feat_dst_first,
    input  wire                                s_feat_dst_last,
    input  wire [               `BW_WUI_W-1:0] s_feat_info,
    // Second destination of a pair beat, in terms 2 and 3
    input  wire                                s_feat_pair,
    input  wire [              `BW_VOFF_W-1:0] s_feat_pair_dst,
    input  wire [                         1:0] s_feat_pair_terms,
    input  wire                                s_feat_pair_dst_first,
    input  wire                                s_feat_pair_dst_last,
    input  wire                                s_feat_pair_run_last,

    // Row writes to bw_pipe
    output wire                           m_pw_valid,
    input  wire                           m_pw_ready,
    output wire                           m_pw_half,
    output wire [          `BW_CTX_W-1:0] m_pw_ctx,
    output wire [         `BW_VOFF_W-1:0] m_pw_vertex,
    output wire [         `BW_VOFF_W-1:0] m_pw_first,
    output wire [          `BW_LANES/16-1:0] m_pw_mask,
    output wire [`BW_LANES*`BW_ACC_W-1:0] m_pw_data,
    output wire                           m_pw_final,
    output wire [          `BW_VTX_W-1:0] m_pw_count,
    output wire                           m_pw_pair,
    output wire [         `BW_VOFF_W-1:0] m_pw_pair_vertex,
    output wire                           m_pw_pair_final,
    output wire [          `BW_VTX_W-1:0] m_pw_pair_count,

    // Partial-row reads from bw_pipe
    output wire                           m_pr_valid,
    input  wire                           m_pr_ready,
    output wire                           m_pr_half,
    output wire [          `BW_CTX_W-1:0] m_pr_ctx,
    output wire [         `BW_VOFF_W-1:0] m_pr_vertex,
    output wire [         `BW_VOFF_W-1:0] m_pr_first,
    output wire                           m_pr_pair,
    output wire [         `BW_VOFF_W-1:0] m_pr_pair_vertex,
    input  wire                           s_pr_valid,
    input  wire [`BW_LANES*`BW_ACC_W-1:0] s_pr_data,

    // Work-unit completion to bw_pipe
    output wire                 m_wudone_valid,
    output wire [`BW_WUI_W-1:0] m_wudone_info,

    // Retire reports to bw_cmd
    output wire                    m_retire_valid,
    output wire [   `BW_CTX_W-1:0] m_retire_ctx,
    output wire [`BW_CHARGE_W-1:0] m_retire_est,
    output wire                    m_retire_bound,
    output wire [`BW_CHARGE_W-1:0] m_retire_cycles,

    // Progress of the work unit in the engine, to bw_cmd
    output wire [   `BW_CTX_W-1:0] m_progress_ctx,
    output wire [`BW_CHARGE_W-1:0] m_progress_done,

    output wire [`BW_NCTX-1:0] idle
);

  // Size rules
  generate
    if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
      bw_size_rule_ctx_width_matches_contexts u_rule ();
    end
    if ((`BW_LANES & (`BW_LANES - 1)) != 0 || `BW_LANES < 32) begin : g_rule_lanes_power_of_two
      bw_size_rule_lanes_power_of_two u_rule ();
    end
    if (`BW_BEAT_BYTES != 2 * `BW_LANES) begin : g_rule_beat_bytes_twice_lanes
      bw_size_rule_beat_bytes_twice_lanes u_rule ();
    end
    if ((`BW_LANES << (`BW_AGG_CHUNK_W - 1)) != (1 << `BW_VOFF_W)) begin : g_rule_chunk_width_spans_longest_row
      bw_size_rule_chunk_width_spans_longest_row u_rule ();
    end
    if ((`BW_AGG_PARTIAL_SLOTS & (`BW_AGG_PARTIAL_SLOTS - 1)) != 0 || `BW_AGG_PARTIAL_SLOTS < 2) begin : g_rule_partial_slots_power_of_two
      bw_size_rule_partial_slots_power_of_two u_rule ();
    end
  endgenerate

  localparam COUNT_W = 13;
  localparam CHUNK_W = `BW_AGG_CHUNK_W;
  localparam CORES = `BW_LANES / 16;
  localparam LANE_W = $clog2(`BW_LANES);

  // Stage 1 start kinds
  localparam [1:0] KIND_START = 2'd0;
  localparam [1:0] KIND_PARTIAL = 2'd1;
  localparam [1:0] KIND_CARRY = 2'd2;
  localparam [1:0] KIND_ACC = 2'd3;

  // Partial rows in flight or waiting, enough for one partial run per cycle
  localparam SLOT_W = $clog2(`BW_AGG_PARTIAL_SLOTS);
  localparam integer SLOT_COUNT = `BW_AGG_PARTIAL_SLOTS;
  localparam [SLOT_W:0] PARTIAL_SLOTS = SLOT_COUNT[SLOT_W:0];

  localparam [`BW_CHARGE_W-1:0] CYCLES_MAX = {`BW_CHARGE_W{1'b1}};

  integer c;

  // Engine state
  reg busy_reg;
  reg busy_next;
  reg [`BW_CTX_W-1:0] current_ctx_reg;
  reg [`BW_CTX_W-1:0] current_ctx_next;
  reg [`BW_CHARGE_W-1:0] cycles_reg;
  reg [`BW_CHARGE_W-1:0] cycles_next;
  reg previous_valid_reg;
  reg previous_valid_next;
  reg [`BW_VOFF_W-1:0] previous_dst_reg;
  reg [`BW_VOFF_W-1:0] previous_dst_next;
  reg [`BW_VTX_W-1:0] count_reg[0:2];

  // Hub carry state per context
  reg [`BW_NCTX-1:0] carry_valid_reg;
  reg [`BW_NCTX-1:0] carry_valid_next;
  reg [`BW_VTX_W-1:0] carry_count_reg[0:`BW_NCTX-1];
  reg carry_count_we;

  // Partial-row reads
  reg [SLOT_W:0] partial_outstanding_reg;
  reg [SLOT_W:0] partial_outstanding_next;
  reg [SLOT_W:0] partial_level_reg;
  reg [SLOT_W:0] partial_level_next;
  reg [SLOT_W-1:0] partial_wptr_reg;
  reg [SLOT_W-1:0] partial_wptr_next;
  reg [SLOT_W-1:0] partial_rptr_reg;
  reg [SLOT_W-1:0] partial_rptr_next;

  reg [`BW_NCTX-1:0] idle_reg;
  reg [`BW_NCTX-1:0] busy_onehot;

  // Pipeline stages
  wire float_mode;
  wire fold_valid;
  wire stages_empty;
  wire stage_write_pending;
  wire stage_pair_write_pending;
  wire [SLOT_W:0] partial_reserved;
  wire s1_valid;
  wire [`BW_CTX_W-1:0] s1_ctx;
  wire [CHUNK_W-1:0] s1_chunk;
  wire [1:0] s1_kind;
  wire [1:0] s1_op;
  wire s1_slot;
  wire s1_pair;
  wire [1:0] s1_pair_kind;
  wire s2_valid;
  wire [CHUNK_W-1:0] s2_chunk;
  // Seen by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire s3_valid;
  wire [CHUNK_W-1:0] s3_chunk;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ahead_valid;
  wire [CHUNK_W-1:0] ahead_chunk;
  wire write_valid;
  wire [`BW_CTX_W-1:0] write_ctx;
  wire write_half;
  wire [`BW_VOFF_W-1:0] write_dst;
  wire [CHUNK_W-1:0] write_chunk;
  wire write_row;
  wire write_final;
  wire write_carry;
  wire [CORES-1:0] write_mask;
  wire [`BW_VTX_W-1:0] write_count;
  wire write_pair;
  wire s2_swap;
  wire [`BW_VOFF_W-1:0] write_pair_dst;
  wire write_pair_final;
  wire [`BW_VTX_W-1:0] write_pair_count;

  // Stream ahead of the queue
  wire feed_valid;
  wire [CHUNK_W-1:0] feed_chunk;
  wire [`BW_VOFF_W-1:0] feed_dst;
  wire feed_pair;
  wire [`BW_VOFF_W-1:0] feed_pair_dst;
  // Seen by the bound checker only, which also reads all of feed_info
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_WUI_W-1:0] feed_info;
  wire feed_ready;
  wire feed_marker;
  wire [2:0] feed_terms;
  wire feed_run_first;
  wire feed_run_last;
  wire feed_pair_run_last;
  /* verilator lint_on UNUSEDSIGNAL */
  wire scout_sent;
  wire input_partial;
  wire input_pair_partial;
  wire queued_write;
  wire queued_pair_write;
  wire partial_send;
  wire [`BW_NCTX-1:0] intake_busy;

  // Head item of the queue
  wire item_valid;
  wire item_ready;
  wire [`BW_WUI_W-1:0] item_info;
  wire item_marker;
  wire [`BW_BEAT_BYTES*8-1:0] item_data;
  wire [2:0] item_terms;
  wire [`BW_BEAT_TERMS-1:0] item_selves;
  wire [`BW_BEAT_TERMS*16-1:0] item_coefs;
  wire [CHUNK_W-1:0] item_chunk;
  wire [1:0] item_track;
  wire item_chunk_last;
  wire [`BW_VOFF_W-1:0] item_dst;
  wire item_run_first;
  wire item_run_last;
  wire item_dst_first;
  wire item_dst_last;
  wire item_pair;
  wire [`BW_VOFF_W-1:0] item_pair_dst;
  wire [1:0] item_pair_terms;
  wire item_pair_dst_first;
  wire item_pair_dst_last;
  wire item_pair_run_last;
  wire [COUNT_W-1:0] item_base;
  wire [COUNT_W-1:0] item_pair_base;

  // Inlet slice, BF16 reorder window and item queue
  bw_agg_intake u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_kill(ctx_kill),
      .s_feat_valid(s_feat_valid),
      .s_feat_ready(s_feat_ready),
      .s_feat_marker(s_feat_marker),
      .s_feat_data(s_feat_data),
      .s_feat_terms(s_feat_terms),
      .s_feat_chunk(s_feat_chunk),
      .s_feat_chunk_last(s_feat_chunk_last),
      .s_feat_dst(s_feat_dst),
      .s_feat_coef(s_feat_coef),
      .s_feat_self(s_feat_self),
      .s_feat_run_first(s_feat_run_first),
      .s_feat_run_last(s_feat_run_last),
      .s_feat_dst_first(s_feat_dst_first),
      .s_feat_dst_last(s_feat_dst_last),
      .s_feat_info(s_feat_info),
      .s_feat_pair(s_feat_pair),
      .s_feat_pair_dst(s_feat_pair_dst),
      .s_feat_pair_terms(s_feat_pair_terms),
      .s_feat_pair_dst_first(s_feat_pair_dst_first),
      .s_feat_pair_dst_last(s_feat_pair_dst_last),
      .s_feat_pair_run_last(s_feat_pair_run_last),
      .feed_valid(feed_valid),
      .feed_info(feed_info),
      .feed_chunk(feed_chunk),
      .feed_dst(feed_dst),
      .feed_pair(feed_pair),
      .feed_pair_dst(feed_pair_dst),
      .feed_ready(feed_ready),
      .feed_marker(feed_marker),
      .feed_terms(feed_terms),
      .feed_run_first(feed_run_first),
      .feed_run_last(feed_run_last),
      .feed_pair_run_last(feed_pair_run_last),
      .scout_sent(scout_sent),
      .input_partial(input_partial),
      .input_pair_partial(input_pair_partial),
      .queued_write(queued_write),
      .queued_pair_write(queued_pair_write),
      .partial_send(partial_send),
      .item_valid(item_valid),
      .item_ready(item_ready),
      .item_info(item_info),
      .item_marker(item_marker),
      .item_data(item_data),
      .item_terms(item_terms),
      .item_selves(item_selves),
      .item_coefs(item_coefs),
      .item_chunk(item_chunk),
      .item_track(item_track),
      .item_chunk_last(item_chunk_last),
      .item_dst(item_dst),
      .item_run_first(item_run_first),
      .item_run_last(item_run_last),
      .item_dst_first(item_dst_first),
      .item_dst_last(item_dst_last),
      .item_pair(item_pair),
      .item_pair_dst(item_pair_dst),
      .item_pair_terms(item_pair_terms),
      .item_pair_dst_first(item_pair_dst_first),
      .item_pair_dst_last(item_pair_dst_last),
      .item_pair_run_last(item_pair_run_last),
      .busy(intake_busy)
  );

  // Input item fields
  wire [`BW_CTX_W-1:0] input_ctx = feed_info[`BW_WUI_CTX];
  wire input_float = feed_info[`BW_D_FMT];
  wire input_killed = ctx_kill[input_ctx];
  wire input_needs = input_partial || input_pair_partial;

  // Head item fields
  wire [`BW_CTX_W-1:0] head_ctx = item_info[`BW_WUI_CTX];
  wire head_half = item_info[`BW_WUI_HALF];
  wire head_float = item_info[`BW_D_FMT];
  wire head_hub = item_info[`BW_WUI_HUB];
  wire head_hub_first = item_info[`BW_WUI_HUB_FIRST];
  wire head_hub_last = item_info[`BW_WUI_HUB_LAST];
  wire head_killed = ctx_kill[head_ctx];

  // Flush a killed work unit until its reads have returned
  wire flush = busy_reg && ctx_kill[current_ctx_reg];

  // Stall only on a refused row write
  wire advance = !(write_valid && write_row && !m_pw_ready);

  // Start kind of the head item
  wire head_continue = previous_valid_reg && (previous_dst_reg == item_dst);
  wire head_carry = head_hub && !head_hub_first && carry_valid_reg[head_ctx];
  wire head_partial = !item_marker && item_run_first && !item_dst_first && !head_hub && !head_continue;

  reg [1:0] head_kind;
  always @* begin
    if (!item_run_first) begin
      head_kind = KIND_ACC;
    end else if (item_dst_first) begin
      head_kind = head_carry ? KIND_CARRY : KIND_START;
    end else if (head_partial) begin
      head_kind = KIND_PARTIAL;
    end else begin
      head_kind = KIND_ACC;
    end
  end

  // The second destination of a pair starts from its first term or from its partial row
  wire head_pair_partial = item_pair && !item_pair_dst_first;
  wire [1:0] head_pair_kind = head_pair_partial ? KIND_PARTIAL : KIND_START;
  wire head_slot = !item_marker && ((head_kind == KIND_PARTIAL) || head_pair_partial);

  // Row writes of the head item
  wire head_write = item_run_last && (!head_hub || (head_hub_last && item_dst_last));
  wire head_final = item_dst_last && (!head_hub || head_hub_last);
  wire head_carry_write = head_hub && !head_hub_last && item_dst_last;

  // Decode the head item
  wire [15:0] head_multiplier;
  wire [1:0] head_op;
  wire [`BW_BEAT_TERMS*16-1:0] term_multiplier;
  wire [`BW_BEAT_TERMS*2-1:0] term_shift;
  wire [CORES-1:0] head_mask;
  wire [3:0] head_present;
  wire head_quad;

  bw_agg_decode u_decode (
      .info           (item_info),
      .chunk          (item_chunk),
      .terms          (item_terms),
      .coefs          (item_coefs),
      .selves         (item_selves),
      .pair           (item_pair),
      .pair_terms     (item_pair_terms),
      .multiplier     (head_multiplier),
      .op             (head_op),
      .term_multiplier(term_multiplier),
      .term_shift     (term_shift),
      .mask           (head_mask),
      .present        (head_present),
      .quad           (head_quad)
  );

  // The second row of a pair is written only where its run ends
  wire [CORES-1:0] head_pair_mask =
      (item_pair && !item_pair_run_last) ? {{(CORES / 2) {1'b0}}, head_mask[CORES/2-1:0]} : head_mask;

  // Writes of the input item's destinations still ahead of the buffer
  wire write_pending = stage_write_pending || queued_write;
  wire pair_write_pending = stage_pair_write_pending || queued_pair_write;

  // Request partial rows as items enter the queue, so the reads overlap the items ahead.
  // The run's destination wrote its previous run in this work unit, so every read outstanding
  // belongs to the work unit in the engine and a flush accounts for all of them.
  wire partial_room = (partial_outstanding_reg + partial_level_reg) < PARTIAL_SLOTS;
  wire partial_request = feed_valid && input_needs && !input_killed && !flush &&
                         !scout_sent && partial_room &&
                         (!input_partial || (feed_chunk != {CHUNK_W{1'b0}}) || !write_pending) &&
                         (!input_pair_partial || !pair_write_pending);
  assign partial_send = partial_request && m_pr_ready;

  // An answer arriving now is written before the item's stage 1 read
  wire partial_arriving = s_pr_valid && !flush;
  wire partial_ready = (partial_level_reg + {{SLOT_W{1'b0}}, partial_arriving}) > partial_reserved;
  wire partial_read = advance && s1_valid && s1_slot;

  // Accept, discard or hold the head item
  wire marker_ok = stages_empty && (partial_outstanding_reg == {(SLOT_W + 1) {1'b0}}) && !flush;
  // Address the accumulators by track and chunk. The stages and lanes carry this word in
  // their chunk field, and the row write takes the chunk back from it.
  wire [CHUNK_W-1:0] item_word = item_chunk + ({{(CHUNK_W - 2) {1'b0}}, item_track} << 1);

  // A BF16 accumulator is ready three items after its last term
  wire float_hazard = head_float && head_kind == KIND_ACC &&
                      ((s1_valid && s1_chunk == item_word) ||
                       (s2_valid && s2_chunk == item_word));
  // A BF16 item enters stage 1 directly, so it waits for the fold stages to drain
  wire fold_busy = head_float && fold_valid;
  wire item_ok = advance && !flush && !float_hazard && !fold_busy && (!head_slot || partial_ready);
  wire head_take = !head_killed && (item_marker ? marker_ok : item_ok);
  assign item_ready = head_killed || head_take;

  wire accept_item = item_valid && !item_marker && head_take;
  wire accept_marker = item_valid && item_marker && head_take;

  // Terms of the run so far, kept per track
  wire [`BW_VTX_W-1:0] track_count = count_reg[item_track];
  wire [`BW_VTX_W-1:0] run_base =
      item_dst_first ? (head_carry ? carry_count_reg[head_ctx] : {`BW_VTX_W{1'b0}}) :
      (head_kind == KIND_PARTIAL) ? {{(`BW_VTX_W - COUNT_W){1'b0}}, item_base} : track_count;
  wire [`BW_VTX_W-1:0] head_count =
      (item_chunk != {CHUNK_W{1'b0}}) ? track_count :
      (item_run_first ? run_base : track_count) + {{(`BW_VTX_W - 3) {1'b0}}, item_terms};
  wire [`BW_VTX_W-1:0] head_pair_count =
      (item_pair_dst_first ? {`BW_VTX_W{1'b0}} : {{(`BW_VTX_W - COUNT_W) {1'b0}}, item_pair_base}) +
      {{(`BW_VTX_W - 2) {1'b0}}, item_pair_terms};

  // Per-destination term counts of the work unit
  bw_agg_count #(
      .COUNT_W(COUNT_W),
      .SLOT_W (SLOT_W)
  ) u_count (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .read_send       (partial_send),
      .read_chunk      (feed_chunk),
      .read_dst        (feed_dst),
      .read_pair_dst   (feed_pair_dst),
      .write           (accept_item && item_run_last && item_chunk_last && !head_hub),
      .pair_write      (accept_item && item_pair && item_pair_run_last),
      .write_dst       (item_dst),
      .write_pair_dst  (item_pair_dst),
      .write_count     (head_count[COUNT_W-1:0]),
      .write_pair_count(head_pair_count[COUNT_W-1:0]),
      .base_take       (accept_item && head_slot && (item_chunk == {CHUNK_W{1'b0}})),
      .base            (item_base),
      .pair_base       (item_pair_base)
  );

  // Pipeline stage registers
  bw_agg_stages #(
      .SLOT_W(SLOT_W)
  ) u_stages (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush             (flush),
      .advance           (advance),
      .accept_item       (accept_item),
      .head_float        (head_float),
      .head_ctx          (head_ctx),
      .head_half         (head_half),
      .head_dst          (item_dst),
      .head_chunk        (item_word),
      .head_kind         (head_kind),
      .head_op           (head_op),
      .head_write        (head_write),
      .head_final        (head_final),
      .head_carry_write  (head_carry_write),
      .head_mask         (head_pair_mask),
      .head_count        (head_count),
      .head_slot         (head_slot),
      .head_pair         (item_pair),
      .head_pair_kind    (head_pair_kind),
      .head_pair_dst     (item_pair_dst),
      .head_pair_final   (item_pair_dst_last),
      .head_pair_run_last(item_pair_run_last),
      .head_pair_count   (head_pair_count),
      .probe_dst         (feed_dst),
      .probe_pair_dst    (feed_pair_dst),
      .float_mode        (float_mode),
      .fold_valid        (fold_valid),
      .stages_empty      (stages_empty),
      .write_pending     (stage_write_pending),
      .pair_write_pending(stage_pair_write_pending),
      .partial_reserved  (partial_reserved),
      .s1_valid          (s1_valid),
      .s1_ctx            (s1_ctx),
      .s1_chunk          (s1_chunk),
      .s1_kind           (s1_kind),
      .s1_op             (s1_op),
      .s1_slot           (s1_slot),
      .s1_pair           (s1_pair),
      .s1_pair_kind      (s1_pair_kind),
      .s2_valid          (s2_valid),
      .s2_chunk          (s2_chunk),
      .s3_valid          (s3_valid),
      .s3_chunk          (s3_chunk),
      .ahead_valid       (ahead_valid),
      .ahead_chunk       (ahead_chunk),
      .write_valid       (write_valid),
      .write_ctx         (write_ctx),
      .write_half        (write_half),
      .write_dst         (write_dst),
      .write_chunk       (write_chunk),
      .write_row         (write_row),
      .write_final       (write_final),
      .write_carry       (write_carry),
      .write_mask        (write_mask),
      .write_count       (write_count),
      .write_pair        (write_pair),
      .s2_swap           (s2_swap),
      .write_pair_dst    (write_pair_dst),
      .write_pair_final  (write_pair_final),
      .write_pair_count  (write_pair_count)
  );

  // Fold and lanes
  bw_agg_lanes #(
      .PARTIAL_SLOTS(PARTIAL_SLOTS)
  ) u_lanes (
      .clk            (clk),
      .float_mode     (float_mode),
      .advance        (advance),
      .load_fold      (accept_item && !head_float),
      .load_float     (accept_item && head_float),
      .data           (item_data),
      .present        (head_present),
      .quad           (head_quad),
      .split          (item_pair),
      .term_multiplier(term_multiplier),
      .term_shift     (term_shift),
      .op             (head_op),
      .multiplier     (head_multiplier),
      .s1_valid       (s1_valid),
      .s1_ctx         (s1_ctx),
      .s1_chunk       (s1_chunk),
      .s1_kind        (s1_kind),
      .s1_op          (s1_op),
      .s1_pair        (s1_pair),
      .s1_pair_kind   (s1_pair_kind),
      .ahead_valid    (ahead_valid),
      .ahead_chunk    (ahead_chunk),
      .write_valid    (write_valid),
      .write_ctx      (write_ctx),
      .write_chunk    (write_chunk),
      .write_carry    (write_carry),
      .s2_swap        (s2_swap),
      .partial_re     (partial_read),
      .partial_raddr  (partial_rptr_reg),
      .partial_we     (partial_arriving),
      .partial_waddr  (partial_wptr_reg),
      .partial_data   (s_pr_data),
      .row            (m_pw_data)
  );

  // Work unit, run and count state
  always @* begin
    busy_next           = busy_reg;
    current_ctx_next    = current_ctx_reg;
    cycles_next         = (cycles_reg == CYCLES_MAX) ? cycles_reg : cycles_reg + 1'b1;
    previous_valid_next = previous_valid_reg;
    previous_dst_next   = previous_dst_reg;
    carry_valid_next    = carry_valid_reg & ~ctx_kill;
    carry_count_we      = 1'b0;

    if (accept_item) begin
      if (!busy_reg) begin
        busy_next        = 1'b1;
        current_ctx_next = head_ctx;
        cycles_next      = {{(`BW_CHARGE_W - 1) {1'b0}}, 1'b1};
      end
      if (item_run_last && item_chunk_last) begin
        previous_valid_next = 1'b1;
        previous_dst_next   = item_dst;
      end
      // The pair's row sits in the upper lanes, where a following run cannot continue it, and a
      // pair's second run that goes on is continued by the next item, which is no run's first
      if (item_pair) begin
        previous_valid_next = 1'b0;
      end
      if (head_carry_write && item_chunk_last) begin
        carry_valid_next[head_ctx] = 1'b1;
        carry_count_we             = 1'b1;
      end else if (head_hub && head_final && item_chunk_last) begin
        carry_valid_next[head_ctx] = 1'b0;
      end
    end

    if (accept_marker) begin
      busy_next           = 1'b0;
      previous_valid_next = 1'b0;
    end

    if (flush) begin
      previous_valid_next = 1'b0;
      if (stages_empty && partial_outstanding_reg == {(SLOT_W + 1) {1'b0}}) begin
        busy_next = 1'b0;
      end
    end
  end

  // Partial-row answers and buffer pointers
  always @* begin
    partial_outstanding_next = partial_outstanding_reg + {{SLOT_W{1'b0}}, partial_send} -
                               {{SLOT_W{1'b0}}, s_pr_valid};
    partial_level_next       = partial_level_reg + {{SLOT_W{1'b0}}, partial_arriving} -
                               {{SLOT_W{1'b0}}, partial_read};
    partial_wptr_next = partial_wptr_reg + {{(SLOT_W - 1) {1'b0}}, partial_arriving};
    partial_rptr_next = partial_rptr_reg + {{(SLOT_W - 1) {1'b0}}, partial_read};

    if (flush) begin
      partial_level_next = {(SLOT_W + 1) {1'b0}};
      partial_rptr_next  = partial_wptr_reg;
    end
  end

  // Idle when no item, work unit or carry row of the context is held
  always @* begin
    for (c = 0; c < `BW_NCTX; c = c + 1) begin
      busy_onehot[c] = (busy_next && (current_ctx_next == c[`BW_CTX_W-1:0])) ||
                       intake_busy[c];
    end
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg                <= 1'b0;
      current_ctx_reg         <= {`BW_CTX_W{1'b0}};
      cycles_reg              <= {`BW_CHARGE_W{1'b0}};
      previous_valid_reg      <= 1'b0;
      previous_dst_reg        <= {`BW_VOFF_W{1'b0}};
      count_reg[0]            <= {`BW_VTX_W{1'b0}};
      count_reg[1]            <= {`BW_VTX_W{1'b0}};
      count_reg[2]            <= {`BW_VTX_W{1'b0}};
      carry_valid_reg         <= {`BW_NCTX{1'b0}};
      partial_outstanding_reg <= {(SLOT_W + 1) {1'b0}};
      partial_level_reg       <= {(SLOT_W + 1) {1'b0}};
      partial_wptr_reg        <= {SLOT_W{1'b0}};
      partial_rptr_reg        <= {SLOT_W{1'b0}};
      idle_reg                <= {`BW_NCTX{1'b1}};
    end else begin
      busy_reg           <= busy_next;
      current_ctx_reg    <= current_ctx_next;
      cycles_reg         <= cycles_next;
      previous_valid_reg <= previous_valid_next;
      previous_dst_reg   <= previous_dst_next;
      if (accept_item) begin
        count_reg[item_track] <= (item_pair && !item_pair_run_last) ? head_pair_count : head_count;
      end
      carry_valid_reg         <= carry_valid_next;
      partial_outstanding_reg <= partial_outstanding_next;
      partial_level_reg       <= partial_level_next;
      partial_wptr_reg        <= partial_wptr_next;
      partial_rptr_reg        <= partial_rptr_next;
      idle_reg                <= ~(busy_onehot | carry_valid_next);
    end
    if (carry_count_we) begin
      carry_count_reg[head_ctx] <= head_count;
    end
  end

  // Take the chunk of a BF16 row of one or two chunks from bit 0 of its word
  reg short_rows_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      short_rows_reg <= 1'b0;
    end else if (accept_item) begin
      short_rows_reg <= head_float && (item_info[`BW_D_FLEN_IN] <= `BW_LANES);
    end
  end
  wire [CHUNK_W-1:0] write_row_chunk = short_rows_reg ? {{(CHUNK_W - 1) {1'b0}}, write_chunk[0]} : write_chunk;

  // Completion, retire and progress reports
  bw_agg_report u_report (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_kill       (ctx_kill),
      .flush          (flush),
      .busy           (busy_reg),
      .cycles         (cycles_reg),
      .accept_item    (accept_item),
      .accept_marker  (accept_marker),
      .info           (item_info),
      .terms          (item_terms),
      .pair           (item_pair),
      .pair_terms     (item_pair_terms),
      .m_wudone_valid (m_wudone_valid),
      .m_wudone_info  (m_wudone_info),
      .m_retire_valid (m_retire_valid),
      .m_retire_ctx   (m_retire_ctx),
      .m_retire_est   (m_retire_est),
      .m_retire_bound (m_retire_bound),
      .m_retire_cycles(m_retire_cycles),
      .m_progress_ctx (m_progress_ctx),
      .m_progress_done(m_progress_done)
  );

  assign m_pw_valid  = rst_n && write_valid && write_row;
  assign m_pw_half   = write_half;
  assign m_pw_ctx    = write_ctx;
  assign m_pw_vertex = write_dst;
  assign m_pw_first  = float_mode ? {write_row_chunk, {(LANE_W - 1) {1'b0}}} :
                                     {write_chunk[CHUNK_W-2:0], {LANE_W{1'b0}}};
  assign m_pw_mask   = write_mask;
  assign m_pw_final  = write_final;
  assign m_pw_count  = write_count;
  assign m_pw_pair   = write_pair;
  assign m_pw_pair_vertex = write_pair_dst;
  assign m_pw_pair_final  = write_pair_final;
  assign m_pw_pair_count  = write_pair_count;

  assign m_pr_valid  = rst_n && partial_request;
  assign m_pr_half   = feed_info[`BW_WUI_HALF];
  assign m_pr_ctx    = input_ctx;
  assign m_pr_vertex = feed_dst;
  assign m_pr_first  = input_float ? {feed_chunk, {(LANE_W - 1) {1'b0}}} :
                                      {feed_chunk[CHUNK_W-2:0], {LANE_W{1'b0}}};
  assign m_pr_pair   = feed_pair;
  assign m_pr_pair_vertex = feed_pair_dst;

  assign idle = idle_reg;

endmodule
