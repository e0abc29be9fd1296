// Aggregation engine
`include "bw_defs.vh"

module bw_agg (
    input wire clk,
    input wire rst_n,

    input wire [`BW_NCTX-1:0] ctx_kill,

    // Edges with feature chunks from bw_gather
    input  wire                        s_feat_valid,
    output wire                        s_feat_ready,
    input  wire                        s_feat_marker,
    input  wire [`BW_BEAT_BYTES*8-1:0] s_feat_data,
    input  wire [                 2:0] s_feat_terms,
    input  wire [                 2:0] s_feat_chunk,
    input  wire                        s_feat_chunk_last,
    // Source rows only order edges upstream
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BW_BEAT_TERMS*`BW_VTX_W-1:0] s_feat_src,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `BW_VOFF_W-1:0] s_feat_dst,
    input  wire [`BW_BEAT_TERMS*16-1:0] s_feat_coef,
    input  wire [  `BW_BEAT_TERMS-1:0] s_feat_self,
    input  wire                        s_feat_run_first,
    input  wire                        s_feat_run_last,
    input  wire                        s_feat_dst_first,
    input  wire                        s_feat_dst_last,
    input  wire [       `BW_WUI_W-1:0] s_feat_info,
    // Second destination of a pair beat, in terms 2 and 3
    input  wire                        s_feat_pair,
    input  wire [      `BW_VOFF_W-1:0] s_feat_pair_dst,
    input  wire [                 1:0] s_feat_pair_terms,
    input  wire                        s_feat_pair_dst_first,
    input  wire                        s_feat_pair_dst_last,

    // Row writes to bw_pipe
    output wire                           m_pw_valid,
    input  wire                           m_pw_ready,
    output wire                           m_pw_half,
    output wire [          `BW_CTX_W-1:0] m_pw_ctx,
    output wire [         `BW_VOFF_W-1:0] m_pw_vertex,
    output wire [         `BW_VOFF_W-1:0] m_pw_first,
    output wire [                   15:0] m_pw_mask,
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

  localparam CORES = 16;
  localparam CORE_LANES = `BW_LANES / CORES;
  localparam COUNT_W = 13;

  // Stage 1 start kinds
  localparam [1:0] KIND_START = 2'd0;
  localparam [1:0] KIND_PARTIAL = 2'd1;
  localparam [1:0] KIND_CARRY = 2'd2;
  localparam [1:0] KIND_ACC = 2'd3;

  // Stage 2 sources, as decoded by bw_agg_core
  localparam [2:0] SOURCE_START = 3'd0;
  localparam [2:0] SOURCE_PARTIAL = 3'd1;
  localparam [2:0] SOURCE_CARRY = 3'd2;
  localparam [2:0] SOURCE_RESULT = 3'd3;
  localparam [2:0] SOURCE_WRITTEN = 3'd4;
  localparam [2:0] SOURCE_ACC = 3'd5;

  // Partial rows in flight or waiting, enough for one partial run per cycle
  localparam SLOT_W = 3;
  localparam [SLOT_W:0] PARTIAL_SLOTS = 4'd8;

  // Input queue of whole items
  localparam QUEUE_DEPTH = 4;
  localparam POS_COEF = 4;
  localparam POS_DST = POS_COEF + `BW_BEAT_TERMS * 16;
  localparam POS_CHUNK_LAST = POS_DST + `BW_VOFF_W;
  localparam POS_CHUNK = POS_CHUNK_LAST + 1;
  localparam POS_DATA = POS_CHUNK + 3;
  localparam POS_MARKER = POS_DATA + `BW_BEAT_BYTES * 8;
  localparam POS_INFO = POS_MARKER + 1;
  localparam POS_TERMS = POS_INFO + `BW_WUI_W;
  localparam POS_SELF = POS_TERMS + 3;
  localparam POS_PAIR = POS_SELF + `BW_BEAT_TERMS;
  localparam POS_PAIR_DST = POS_PAIR + 1;
  localparam POS_PAIR_TERMS = POS_PAIR_DST + `BW_VOFF_W;
  localparam POS_PAIR_FIRST = POS_PAIR_TERMS + 2;
  localparam POS_PAIR_LAST = POS_PAIR_FIRST + 1;
  localparam ITEM_W = POS_PAIR_LAST + 1;

  localparam STAGES = 5;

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
  reg [`BW_VTX_W-1:0] count_reg;
  reg [`BW_VTX_W-1:0] count_next;

  // Hub carry state per context
  reg [`BW_NCTX-1:0] carry_valid_reg;
  reg [`BW_NCTX-1:0] carry_valid_next;
  reg [`BW_VTX_W-1:0] carry_count_reg[0:`BW_NCTX-1];
  reg carry_count_we;

  // Partial-row reads
  reg scout_sent_reg;
  reg scout_valid_reg;
  reg [`BW_VOFF_W-1:0] scout_dst_reg;
  reg [SLOT_W:0] partial_outstanding_reg;
  reg [SLOT_W:0] partial_outstanding_next;
  reg [SLOT_W:0] partial_level_reg;
  reg [SLOT_W:0] partial_level_next;
  reg [SLOT_W-1:0] partial_wptr_reg;
  reg [SLOT_W-1:0] partial_wptr_next;
  reg [SLOT_W-1:0] partial_rptr_reg;
  reg [SLOT_W-1:0] partial_rptr_next;

  // Count bases of partial runs, in the order of their reads, the pair's in the upper half
  reg base_load_reg;
  reg base_parity_reg;
  reg [2*COUNT_W-1:0] base_reg[0:PARTIAL_SLOTS-1];
  reg [SLOT_W-1:0] base_wptr_reg;
  reg [SLOT_W-1:0] base_rptr_reg;

  // Fold stages ahead of stage 1, INT8 only
  // Second destination of a pair, in the INT8 stages only
  reg f1_slot_reg;
  reg f2_slot_reg;
  reg s1_slot_reg;
  reg [1:0] f1_pair_kind_reg;
  reg [1:0] f2_pair_kind_reg;
  reg [1:0] s1_pair_kind_reg;
  reg [STAGES-1:0] stage_pair_reg;
  reg [STAGES*`BW_VOFF_W-1:0] stage_pair_dst_reg;
  reg [STAGES-1:0] stage_pair_final_reg;
  reg [STAGES*`BW_VTX_W-1:0] stage_pair_count_reg;

  reg f1_valid_reg;
  reg [`BW_CTX_W-1:0] f1_ctx_reg;
  reg f1_half_reg;
  reg [`BW_VOFF_W-1:0] f1_dst_reg;
  reg [2:0] f1_chunk_reg;
  reg [1:0] f1_kind_reg;
  reg [1:0] f1_op_reg;
  reg f1_write_reg;
  reg f1_final_reg;
  reg f1_carry_write_reg;
  reg [15:0] f1_mask_reg;
  reg [`BW_VTX_W-1:0] f1_count_reg;
  reg f2_valid_reg;
  reg [`BW_CTX_W-1:0] f2_ctx_reg;
  reg f2_half_reg;
  reg [`BW_VOFF_W-1:0] f2_dst_reg;
  reg [2:0] f2_chunk_reg;
  reg [1:0] f2_kind_reg;
  reg [1:0] f2_op_reg;
  reg f2_write_reg;
  reg f2_final_reg;
  reg f2_carry_write_reg;
  reg [15:0] f2_mask_reg;
  reg [`BW_VTX_W-1:0] f2_count_reg;

  // Stage 1
  reg s1_valid_reg;
  reg [`BW_CTX_W-1:0] s1_ctx_reg;
  reg s1_half_reg;
  reg [`BW_VOFF_W-1:0] s1_dst_reg;
  reg [2:0] s1_chunk_reg;
  reg [1:0] s1_kind_reg;
  reg [1:0] s1_op_reg;
  reg s1_write_reg;
  reg s1_final_reg;
  reg s1_carry_write_reg;
  reg [15:0] s1_mask_reg;
  reg [`BW_VTX_W-1:0] s1_count_reg;

  // Stage 2
  reg s2_valid_reg;
  reg [`BW_CTX_W-1:0] s2_ctx_reg;
  reg s2_half_reg;
  reg [`BW_VOFF_W-1:0] s2_dst_reg;
  reg [2:0] s2_chunk_reg;
  reg s2_write_reg;
  reg s2_final_reg;
  reg s2_carry_write_reg;
  reg [15:0] s2_mask_reg;
  reg [`BW_VTX_W-1:0] s2_count_reg;

  // Stage 3
  reg s3_valid_reg;
  reg [`BW_CTX_W-1:0] s3_ctx_reg;
  reg s3_half_reg;
  reg [`BW_VOFF_W-1:0] s3_dst_reg;
  reg [2:0] s3_chunk_reg;
  reg s3_write_reg;
  reg s3_final_reg;
  reg s3_carry_write_reg;
  reg [15:0] s3_mask_reg;
  reg [`BW_VTX_W-1:0] s3_count_reg;

  // Stages 4 and 5, used by the BF16 adders
  reg float_mode_reg;
  reg s4_valid_reg;
  reg [`BW_CTX_W-1:0] s4_ctx_reg;
  reg s4_half_reg;
  reg [`BW_VOFF_W-1:0] s4_dst_reg;
  reg [2:0] s4_chunk_reg;
  reg s4_write_reg;
  reg s4_final_reg;
  reg s4_carry_write_reg;
  reg [15:0] s4_mask_reg;
  reg [`BW_VTX_W-1:0] s4_count_reg;
  reg s5_valid_reg;
  reg [`BW_CTX_W-1:0] s5_ctx_reg;
  reg s5_half_reg;
  reg [`BW_VOFF_W-1:0] s5_dst_reg;
  reg [2:0] s5_chunk_reg;
  reg s5_write_reg;
  reg s5_final_reg;
  reg s5_carry_write_reg;
  reg [15:0] s5_mask_reg;
  reg [`BW_VTX_W-1:0] s5_count_reg;

  // Outputs
  reg wudone_valid_reg;
  reg [`BW_WUI_W-1:0] wudone_info_reg;
  reg retire_valid_reg;
  reg [`BW_CTX_W-1:0] retire_ctx_reg;
  reg [`BW_CHARGE_W-1:0] retire_est_reg;
  reg retire_bound_reg;
  reg [`BW_CHARGE_W-1:0] retire_cycles_reg;
  reg [`BW_NCTX-1:0] idle_reg;
  reg [`BW_NCTX-1:0] busy_onehot;

  wire [COUNT_W-1:0] count_rdata;
  wire [`BW_LANES*32-1:0] sum;
  wire [`BW_LANES*`BW_FOLD_W-1:0] operand;
  reg [`BW_LANES*32-1:0] float_sum;
  reg [`BW_LANES*32-1:0] float_partial;

  // The stage that writes: stage 3 for INT8, stage 5 behind the three-stage BF16 adders
  wire write_valid = float_mode_reg ? s5_valid_reg : s3_valid_reg;
  wire [`BW_CTX_W-1:0] write_ctx = float_mode_reg ? s5_ctx_reg : s3_ctx_reg;
  wire write_half = float_mode_reg ? s5_half_reg : s3_half_reg;
  wire [`BW_VOFF_W-1:0] write_dst = float_mode_reg ? s5_dst_reg : s3_dst_reg;
  wire [2:0] write_chunk = float_mode_reg ? s5_chunk_reg : s3_chunk_reg;
  wire write_row = float_mode_reg ? s5_write_reg : s3_write_reg;
  wire write_final = float_mode_reg ? s5_final_reg : s3_final_reg;
  wire write_carry = float_mode_reg ? s5_carry_write_reg : s3_carry_write_reg;
  wire [15:0] write_mask = float_mode_reg ? s5_mask_reg : s3_mask_reg;
  wire [`BW_VTX_W-1:0] write_count = float_mode_reg ? s5_count_reg : s3_count_reg;

  // The INT8 write stage is the last of the pair stages
  wire write_pair = !float_mode_reg && stage_pair_reg[STAGES-1];
  wire [`BW_VOFF_W-1:0] write_pair_dst = stage_pair_dst_reg[(STAGES-1)*`BW_VOFF_W+:`BW_VOFF_W];
  wire write_pair_final = stage_pair_final_reg[STAGES-1];
  wire [`BW_VTX_W-1:0] write_pair_count = stage_pair_count_reg[(STAGES-1)*`BW_VTX_W+:`BW_VTX_W];

  // The stage just ahead of it
  wire ahead_valid = float_mode_reg ? s4_valid_reg : s2_valid_reg;
  wire [2:0] ahead_chunk = float_mode_reg ? s4_chunk_reg : s2_chunk_reg;

  // Input item fields
  wire [`BW_CTX_W-1:0] input_ctx = s_feat_info[`BW_WUI_CTX];
  wire input_float = s_feat_info[`BW_D_FMT];
  wire input_hub = s_feat_info[`BW_WUI_HUB];
  wire input_killed = ctx_kill[input_ctx];

  // The input item's run starts from a partial row, judged in stream order as at the head
  wire input_continue = scout_valid_reg && (scout_dst_reg == s_feat_dst);
  wire input_partial  = !s_feat_marker && s_feat_run_first && !s_feat_dst_first &&
                        !input_hub && !input_continue;
  wire input_pair_partial = !s_feat_marker && s_feat_pair && !s_feat_pair_dst_first;
  wire input_needs = input_partial || input_pair_partial;

  // A partial run enters the queue in the cycle its read is sent, and its count base follows a cycle later
  wire partial_send;
  wire input_cleared = !input_needs || scout_sent_reg || partial_send;

  // Queue between the stream and the head
  wire queue_ready;
  wire queue_push = s_feat_valid && !input_killed && input_cleared && queue_ready;
  wire [QUEUE_DEPTH-1:0] queue_held;
  wire [QUEUE_DEPTH*ITEM_W-1:0] queue_entries;
  wire [ITEM_W-1:0] queue_in;
  wire [ITEM_W-1:0] queue_out;
  wire item_valid;
  wire item_ready;

  assign queue_in = {
    s_feat_pair_dst_last,
    s_feat_pair_dst_first,
    s_feat_pair_terms,
    s_feat_pair_dst,
    s_feat_pair,
    s_feat_self,
    s_feat_terms,
    s_feat_info,
    s_feat_marker,
    s_feat_data,
    s_feat_chunk,
    s_feat_chunk_last,
    s_feat_dst,
    s_feat_coef,
    s_feat_run_first,
    s_feat_run_last,
    s_feat_dst_first,
    s_feat_dst_last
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

  wire    [         COUNT_W-1:0] item_base = base_reg[base_rptr_reg][COUNT_W-1:0];
  wire    [         COUNT_W-1:0] item_pair_base = base_reg[base_rptr_reg][2*COUNT_W-1:COUNT_W];
  wire    [       `BW_WUI_W-1:0] item_info = queue_out[POS_INFO+:`BW_WUI_W];
  wire                           item_marker = queue_out[POS_MARKER];
  wire    [`BW_BEAT_BYTES*8-1:0] item_data = queue_out[POS_DATA+:`BW_BEAT_BYTES*8];
  wire    [                 2:0] item_terms = queue_out[POS_TERMS+:3];
  wire    [  `BW_BEAT_TERMS-1:0] item_selves = queue_out[POS_SELF+:`BW_BEAT_TERMS];
  wire    [`BW_BEAT_TERMS*16-1:0] item_coefs = queue_out[POS_COEF+:`BW_BEAT_TERMS*16];
  wire    [                 2:0] item_chunk = queue_out[POS_CHUNK+:3];
  wire                           item_chunk_last = queue_out[POS_CHUNK_LAST];
  wire    [      `BW_VOFF_W-1:0] item_dst = queue_out[POS_DST+:`BW_VOFF_W];
  wire                           item_run_first = queue_out[3];
  wire                           item_run_last = queue_out[2];
  wire                           item_dst_first = queue_out[1];
  wire                           item_dst_last = queue_out[0];
  wire                           item_pair = queue_out[POS_PAIR];
  wire    [      `BW_VOFF_W-1:0] item_pair_dst = queue_out[POS_PAIR_DST+:`BW_VOFF_W];
  wire    [                 1:0] item_pair_terms = queue_out[POS_PAIR_TERMS+:2];
  wire                           item_pair_dst_first = queue_out[POS_PAIR_FIRST];
  wire                           item_pair_dst_last = queue_out[POS_PAIR_LAST];

  // Queued items that hold a write of the input item's destination
  reg                            queued_write;
  reg                            queued_pair_write;
  reg     [      `BW_VOFF_W-1:0] slot_dst;
  reg     [      `BW_VOFF_W-1:0] slot_pair_dst;
  reg                            slot_write;
  reg                            slot_pair;
  reg     [        `BW_NCTX-1:0] queued_contexts;
  // Only the context is needed from a queued item's info
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [       `BW_WUI_W-1:0] slot_info;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [       `BW_CTX_W-1:0] slot_ctx;
  integer                        slot;
  always @* begin
    queued_write      = 1'b0;
    queued_pair_write = 1'b0;
    queued_contexts   = {`BW_NCTX{1'b0}};
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      slot_info     = queue_entries[slot*ITEM_W+POS_INFO+:`BW_WUI_W];
      slot_ctx      = slot_info[`BW_WUI_CTX];
      slot_write    = queue_entries[slot*ITEM_W+2];
      slot_dst      = queue_entries[slot*ITEM_W+POS_DST+:`BW_VOFF_W];
      slot_pair     = queue_entries[slot*ITEM_W+POS_PAIR];
      slot_pair_dst = queue_entries[slot*ITEM_W+POS_PAIR_DST+:`BW_VOFF_W];
      if (queue_held[slot]) begin
        queued_contexts[slot_ctx] = 1'b1;
        if ((slot_write && slot_dst == s_feat_dst) || (slot_pair && slot_pair_dst == s_feat_dst)) begin
          queued_write = 1'b1;
        end
        if ((slot_write && slot_dst == s_feat_pair_dst) || (slot_pair && slot_pair_dst == s_feat_pair_dst)) begin
          queued_pair_write = 1'b1;
        end
      end
    end
  end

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

  wire stages_empty = !f1_valid_reg && !f2_valid_reg && !s1_valid_reg && !s2_valid_reg && !s3_valid_reg &&
                      !s4_valid_reg && !s5_valid_reg;

  // Start kind of the head item
  wire head_continue = previous_valid_reg && (previous_dst_reg == item_dst);
  wire head_carry = head_hub && !head_hub_first && carry_valid_reg[head_ctx];
  wire head_partial  = !item_marker && item_run_first && !item_dst_first &&
                       !head_hub && !head_continue;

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
  wire [15:0] head_mask;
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

  // Writes of the input item's destinations still ahead of the buffer
  wire [STAGES-1:0] stage_valid = {s3_valid_reg, s2_valid_reg, s1_valid_reg, f2_valid_reg, f1_valid_reg};
  reg stage_write_pending;
  reg stage_pair_write_pending;
  integer stage;
  always @* begin
    stage_write_pending      = 1'b0;
    stage_pair_write_pending = 1'b0;
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      if (stage_valid[stage] && stage_pair_reg[stage]) begin
        if (stage_pair_dst_reg[stage*`BW_VOFF_W+:`BW_VOFF_W] == s_feat_dst) begin
          stage_write_pending = 1'b1;
        end
        if (stage_pair_dst_reg[stage*`BW_VOFF_W+:`BW_VOFF_W] == s_feat_pair_dst) begin
          stage_pair_write_pending = 1'b1;
        end
      end
    end
  end

  wire write_pending =
      (f1_valid_reg && f1_write_reg && (f1_dst_reg == s_feat_dst)) ||
      (f2_valid_reg && f2_write_reg && (f2_dst_reg == s_feat_dst)) ||
      (s1_valid_reg && s1_write_reg && (s1_dst_reg == s_feat_dst)) ||
      (s2_valid_reg && s2_write_reg && (s2_dst_reg == s_feat_dst)) ||
      (s3_valid_reg && s3_write_reg && (s3_dst_reg == s_feat_dst)) ||
      (s4_valid_reg && s4_write_reg && (s4_dst_reg == s_feat_dst)) ||
      (s5_valid_reg && s5_write_reg && (s5_dst_reg == s_feat_dst)) ||
      stage_write_pending || queued_write;
  wire pair_write_pending =
      (f1_valid_reg && f1_write_reg && (f1_dst_reg == s_feat_pair_dst)) ||
      (f2_valid_reg && f2_write_reg && (f2_dst_reg == s_feat_pair_dst)) ||
      (s1_valid_reg && s1_write_reg && (s1_dst_reg == s_feat_pair_dst)) ||
      (s2_valid_reg && s2_write_reg && (s2_dst_reg == s_feat_pair_dst)) ||
      (s3_valid_reg && s3_write_reg && (s3_dst_reg == s_feat_pair_dst)) ||
      stage_pair_write_pending || queued_pair_write;

  // Request partial rows as items enter the queue, so the reads overlap the items ahead.
  // The run's destination wrote its previous run in this work unit, so every read outstanding
  // belongs to the work unit in the engine and a flush accounts for all of them.
  wire partial_room = (partial_outstanding_reg + partial_level_reg) < PARTIAL_SLOTS;
  wire partial_request = s_feat_valid && input_needs && !input_killed && !flush &&
                         !scout_sent_reg && partial_room &&
                         (!input_partial || (s_feat_chunk != 3'd0) || !write_pending) &&
                         (!input_pair_partial || !pair_write_pending);
  assign partial_send = partial_request && m_pr_ready;

  // Partial rows held for items not yet in stage 2
  wire [SLOT_W:0] partial_reserved = {{SLOT_W{1'b0}}, f1_valid_reg && f1_slot_reg} +
                                    {{SLOT_W{1'b0}}, f2_valid_reg && f2_slot_reg} +
                                    {{SLOT_W{1'b0}}, s1_valid_reg && s1_slot_reg};
  // An answer arriving now is written before the item's stage 1 read
  wire partial_arriving = s_pr_valid && !flush;
  wire partial_ready = (partial_level_reg + {{SLOT_W{1'b0}}, partial_arriving}) > partial_reserved;

  // Accept, discard or hold the head item
  wire marker_ok = stages_empty && (partial_outstanding_reg == {(SLOT_W + 1) {1'b0}}) && !flush;
  // A BF16 accumulator is ready three items after its last term
  wire float_hazard = head_float && head_kind == KIND_ACC &&
                      ((s1_valid_reg && s1_chunk_reg == item_chunk) ||
                       (s2_valid_reg && s2_chunk_reg == item_chunk));
  // A BF16 item enters stage 1 directly, so it waits for the fold stages to drain
  wire fold_busy = head_float && (f1_valid_reg || f2_valid_reg);
  wire item_ok = advance && !flush && !float_hazard && !fold_busy && (!head_slot || partial_ready);
  wire head_take = !head_killed && (item_marker ? marker_ok : item_ok);
  assign item_ready = head_killed || head_take;

  wire accept_item = item_valid && !item_marker && head_take;
  wire accept_marker = item_valid && item_marker && head_take;

  // Terms of the run so far
  wire [`BW_VTX_W-1:0] run_base =
      item_dst_first ? (head_carry ? carry_count_reg[head_ctx] : {`BW_VTX_W{1'b0}}) :
      (head_kind == KIND_PARTIAL) ? {{(`BW_VTX_W - COUNT_W){1'b0}}, item_base} : count_reg;
  wire [`BW_VTX_W-1:0] head_count =
      (item_chunk != 3'd0) ? count_reg :
      (item_run_first ? run_base : count_reg) + {{(`BW_VTX_W - 3) {1'b0}}, item_terms};
  wire [`BW_VTX_W-1:0] head_pair_count =
      (item_pair_dst_first ? {`BW_VTX_W{1'b0}} : {{(`BW_VTX_W - COUNT_W) {1'b0}}, item_pair_base}) +
      {{(`BW_VTX_W - 2) {1'b0}}, item_pair_terms};

  // Per-destination term counts of the work unit, banked by parity because the two
  // destinations of a pair differ in their lowest bit
  wire count_we = accept_item && item_run_last && item_chunk_last && !head_hub;
  wire count_pair_we = accept_item && item_pair;
  wire [COUNT_W-1:0] count_bank_rdata[0:1];
  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_count
      wire first_re = s_feat_dst[0] == parity;
      wire first_we = count_we && (item_dst[0] == parity);

      bw_ram_1r1w #(
          .WIDTH(COUNT_W),
          .DEPTH(`BW_VMAX / 2)
      ) u_count (
          .clk  (clk),
          .re   (partial_send && (s_feat_chunk == 3'd0)),
          .raddr(first_re ? s_feat_dst[`BW_VOFF_W-1:1] : s_feat_pair_dst[`BW_VOFF_W-1:1]),
          .rdata(count_bank_rdata[parity]),
          .we   (first_we || (count_pair_we && item_pair_dst[0] == parity)),
          .waddr(first_we ? item_dst[`BW_VOFF_W-1:1] : item_pair_dst[`BW_VOFF_W-1:1]),
          .wdata(first_we ? head_count[COUNT_W-1:0] : head_pair_count[COUNT_W-1:0])
      );
    end
  endgenerate
  assign count_rdata = count_bank_rdata[base_parity_reg];
  wire [COUNT_W-1:0] count_pair_rdata = count_bank_rdata[!base_parity_reg];

  // Stage 2 source, resolved against the items ahead
  reg [2:0] s1_source;
  always @* begin
    case (s1_kind_reg)
      KIND_START:   s1_source = SOURCE_START;
      KIND_PARTIAL: s1_source = SOURCE_PARTIAL;
      KIND_CARRY:   s1_source = SOURCE_CARRY;
      default: begin
        if (ahead_valid && ahead_chunk == s1_chunk_reg) begin
          s1_source = SOURCE_RESULT;
        end else if (write_valid && write_chunk == s1_chunk_reg) begin
          s1_source = SOURCE_WRITTEN;
        end else begin
          s1_source = SOURCE_ACC;
        end
      end
    endcase
  end

  // Hand the source to the cores one-hot, because each select bit reaches every lane
  wire [5:0] s1_select = {
    s1_source == SOURCE_ACC,
    s1_source == SOURCE_WRITTEN,
    s1_source == SOURCE_RESULT,
    s1_source == SOURCE_CARRY,
    s1_source == SOURCE_PARTIAL,
    s1_source == SOURCE_START
  };

  // Upper cores of a pair start from the first term or from the partial row
  wire [5:0] s1_pair_select = {4'd0, s1_pair_kind_reg == KIND_PARTIAL, s1_pair_kind_reg == KIND_START};
  wire [5:0] s1_core_select = stage_pair_reg[2] ? s1_pair_select : s1_select;

  wire partial_read = advance && s1_valid_reg && s1_slot_reg;

  // Carry halves written by a BF16 chunk
  wire carry_write = advance && write_valid && write_carry;
  wire [1:0] carry_we    = !float_mode_reg ? {2{carry_write}} :
                           {carry_write && write_chunk[0], carry_write && !write_chunk[0]};

  // BF16 element 8k + j sits in lane j of core k
  integer lane;
  always @* begin
    float_sum     = {`BW_LANES * 32{1'b0}};
    float_partial = {`BW_LANES * 32{1'b0}};
    for (lane = 0; lane < `BW_LANES / 2; lane = lane + 1) begin
      float_sum[lane*32+:32] = sum[((lane/8)*CORE_LANES+lane%8)*32+:32];
      float_partial[((lane/8)*CORE_LANES+lane%8)*32+:32] = s_pr_data[lane*32+:32];
    end
  end

  // INT8 terms fold ahead of stage 2
  bw_agg_fold #(
      .LANES(`BW_LANES)
  ) u_fold (
      .clk       (clk),
      .load      (accept_item && !head_float),
      .data_in   (item_data),
      .terms     (head_present),
      .quad      (head_quad),
      .split     (item_pair),
      .multiplier(term_multiplier),
      .shift     (term_shift),
      .op        (head_op),
      .advance   (advance),
      .operand   (operand)
  );

  // Lanes
  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      bw_agg_core #(
          .LANES        (CORE_LANES),
          .PARTIAL_SLOTS(PARTIAL_SLOTS)
      ) u_core (
          .clk(clk),
          .float_mode(float_mode_reg),
          .load(accept_item && head_float),
          .feature_in(item_data[core*CORE_LANES*8+:CORE_LANES*8]),
          .advance(advance),
          .multiplier_in(head_multiplier),
          .operand(operand[core*CORE_LANES*`BW_FOLD_W+:CORE_LANES*`BW_FOLD_W]),
          .acc_re(advance && s1_valid_reg),
          .acc_raddr(s1_chunk_reg),
          .partial_re(partial_read),
          .partial_raddr(partial_rptr_reg),
          .carry_re(advance && s1_valid_reg && (s1_kind_reg == KIND_CARRY)),
          .carry_raddr({s1_ctx_reg, float_mode_reg ? s1_chunk_reg[2:1] : s1_chunk_reg[1:0]}),
          .carry_rupper(s1_chunk_reg[0]),
          .select_next((core >= CORES / 2) ? s1_core_select : s1_select),
          .op_next(s1_op_reg),
          .acc_we(advance && write_valid),
          .acc_waddr(write_chunk),
          .carry_we(carry_we),
          .carry_waddr({write_ctx, float_mode_reg ? write_chunk[2:1] : write_chunk[1:0]}),
          .partial_we(partial_arriving),
          .partial_waddr(partial_wptr_reg),
          .partial_wdata (float_mode_reg ? float_partial[core*CORE_LANES*32+:CORE_LANES*32] :
                                           s_pr_data[core*CORE_LANES*32+:CORE_LANES*32]),
          .sum(sum[core*CORE_LANES*32+:CORE_LANES*32])
      );
    end
  endgenerate

  // Work unit, run and count state
  always @* begin
    busy_next           = busy_reg;
    current_ctx_next    = current_ctx_reg;
    cycles_next         = (cycles_reg == CYCLES_MAX) ? cycles_reg : cycles_reg + 1'b1;
    previous_valid_next = previous_valid_reg;
    previous_dst_next   = previous_dst_reg;
    count_next          = count_reg;
    carry_valid_next    = carry_valid_reg & ~ctx_kill;
    carry_count_we      = 1'b0;

    if (accept_item) begin
      count_next = head_count;
      if (!busy_reg) begin
        busy_next        = 1'b1;
        current_ctx_next = head_ctx;
        cycles_next      = {{(`BW_CHARGE_W - 1) {1'b0}}, 1'b1};
      end
      if (item_run_last && item_chunk_last) begin
        previous_valid_next = 1'b1;
        previous_dst_next   = item_dst;
      end
      // The pair's row sits in the upper lanes, where a following run cannot continue it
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
    if (queue_push) begin
      scout_sent_next = 1'b0;
      if (s_feat_marker) begin
        scout_valid_next = 1'b0;
      end else if (s_feat_pair) begin
        scout_valid_next = 1'b0;
      end else if (s_feat_run_last && s_feat_chunk_last) begin
        scout_valid_next = 1'b1;
        scout_dst_next   = s_feat_dst;
      end
    end
    if (s_feat_valid && input_killed) begin
      scout_sent_next  = 1'b0;
      scout_valid_next = 1'b0;
    end
  end

  // Partial-row answers and buffer pointers
  always @* begin
    partial_outstanding_next = partial_outstanding_reg + {{SLOT_W{1'b0}}, partial_send} -
                               {{SLOT_W{1'b0}}, s_pr_valid};
    partial_level_next       = partial_level_reg + {{SLOT_W{1'b0}}, partial_arriving} -
                               {{SLOT_W{1'b0}}, partial_read};
    partial_wptr_next        = partial_wptr_reg + {{(SLOT_W - 1) {1'b0}}, partial_arriving};
    partial_rptr_next        = partial_rptr_reg + {{(SLOT_W - 1) {1'b0}}, partial_read};

    if (flush) begin
      partial_level_next = {(SLOT_W + 1) {1'b0}};
      partial_rptr_next  = partial_wptr_reg;
    end
  end

  // Keep the count base of each partial run until its first item is accepted
  wire base_take = accept_item && head_slot && (item_chunk == 3'd0);
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      base_load_reg <= 1'b0;
      base_wptr_reg <= {SLOT_W{1'b0}};
      base_rptr_reg <= {SLOT_W{1'b0}};
    end else begin
      base_load_reg <= partial_send && (s_feat_chunk == 3'd0);
      base_wptr_reg <= base_wptr_reg + {{(SLOT_W - 1) {1'b0}}, base_load_reg};
      base_rptr_reg <= base_rptr_reg + {{(SLOT_W - 1) {1'b0}}, base_take};
    end
    if (partial_send) begin
      base_parity_reg <= s_feat_dst[0];
    end
    if (base_load_reg) begin
      base_reg[base_wptr_reg] <= {count_pair_rdata, count_rdata};
    end
  end

  // Idle when no item, work unit or carry row of the context is held
  always @* begin
    for (c = 0; c < `BW_NCTX; c = c + 1) begin
      busy_onehot[c] = (busy_next && (current_ctx_next == c[`BW_CTX_W-1:0])) ||
                       (queue_push && (input_ctx == c[`BW_CTX_W-1:0])) ||
                       queued_contexts[c];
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
      count_reg               <= {`BW_VTX_W{1'b0}};
      carry_valid_reg         <= {`BW_NCTX{1'b0}};
      scout_sent_reg          <= 1'b0;
      scout_valid_reg         <= 1'b0;
      scout_dst_reg           <= {`BW_VOFF_W{1'b0}};
      partial_outstanding_reg <= {(SLOT_W + 1) {1'b0}};
      partial_level_reg       <= {(SLOT_W + 1) {1'b0}};
      partial_wptr_reg        <= {SLOT_W{1'b0}};
      partial_rptr_reg        <= {SLOT_W{1'b0}};
      idle_reg                <= {`BW_NCTX{1'b1}};
    end else begin
      busy_reg                <= busy_next;
      current_ctx_reg         <= current_ctx_next;
      cycles_reg              <= cycles_next;
      previous_valid_reg      <= previous_valid_next;
      previous_dst_reg        <= previous_dst_next;
      count_reg               <= count_next;
      carry_valid_reg         <= carry_valid_next;
      scout_sent_reg          <= scout_sent_next;
      scout_valid_reg         <= scout_valid_next;
      scout_dst_reg           <= scout_dst_next;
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

  // Pipeline valids
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
    end else if (advance) begin
      f1_valid_reg <= accept_item && !head_float;
      f2_valid_reg <= f1_valid_reg;
      s1_valid_reg <= (accept_item && head_float) || f2_valid_reg;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg && float_mode_reg;
      s5_valid_reg <= s4_valid_reg;
    end
    if (!rst_n) begin
      float_mode_reg <= 1'b0;
    end else if (accept_item) begin
      float_mode_reg <= head_float;
    end
  end

  // Pipeline payload
  always @(posedge clk) begin
    if (accept_item) begin
      f1_ctx_reg         <= head_ctx;
      f1_half_reg        <= head_half;
      f1_dst_reg         <= item_dst;
      f1_chunk_reg       <= item_chunk;
      f1_kind_reg        <= head_kind;
      f1_op_reg          <= head_op;
      f1_write_reg       <= head_write;
      f1_final_reg       <= head_final;
      f1_carry_write_reg <= head_carry_write;
      f1_mask_reg        <= head_mask;
      f1_count_reg       <= head_count;
    end
    if (advance) begin
      f2_ctx_reg         <= f1_ctx_reg;
      f2_half_reg        <= f1_half_reg;
      f2_dst_reg         <= f1_dst_reg;
      f2_chunk_reg       <= f1_chunk_reg;
      f2_kind_reg        <= f1_kind_reg;
      f2_op_reg          <= f1_op_reg;
      f2_write_reg       <= f1_write_reg;
      f2_final_reg       <= f1_final_reg;
      f2_carry_write_reg <= f1_carry_write_reg;
      f2_mask_reg        <= f1_mask_reg;
      f2_count_reg       <= f1_count_reg;
    end
    if (accept_item && head_float) begin
      s1_ctx_reg         <= head_ctx;
      s1_half_reg        <= head_half;
      s1_dst_reg         <= item_dst;
      s1_chunk_reg       <= item_chunk;
      s1_kind_reg        <= head_kind;
      s1_op_reg          <= head_op;
      s1_write_reg       <= head_write;
      s1_final_reg       <= head_final;
      s1_carry_write_reg <= head_carry_write;
      s1_mask_reg        <= head_mask;
      s1_count_reg       <= head_count;
    end else if (advance && f2_valid_reg) begin
      s1_ctx_reg         <= f2_ctx_reg;
      s1_half_reg        <= f2_half_reg;
      s1_dst_reg         <= f2_dst_reg;
      s1_chunk_reg       <= f2_chunk_reg;
      s1_kind_reg        <= f2_kind_reg;
      s1_op_reg          <= f2_op_reg;
      s1_write_reg       <= f2_write_reg;
      s1_final_reg       <= f2_final_reg;
      s1_carry_write_reg <= f2_carry_write_reg;
      s1_mask_reg        <= f2_mask_reg;
      s1_count_reg       <= f2_count_reg;
    end
    if (advance) begin
      s2_ctx_reg         <= s1_ctx_reg;
      s2_half_reg        <= s1_half_reg;
      s2_dst_reg         <= s1_dst_reg;
      s2_chunk_reg       <= s1_chunk_reg;
      s2_write_reg       <= s1_write_reg;
      s2_final_reg       <= s1_final_reg;
      s2_carry_write_reg <= s1_carry_write_reg;
      s2_mask_reg        <= s1_mask_reg;
      s2_count_reg       <= s1_count_reg;
      s3_ctx_reg         <= s2_ctx_reg;
      s3_half_reg        <= s2_half_reg;
      s3_dst_reg         <= s2_dst_reg;
      s3_chunk_reg       <= s2_chunk_reg;
      s3_write_reg       <= s2_write_reg;
      s3_final_reg       <= s2_final_reg;
      s3_carry_write_reg <= s2_carry_write_reg;
      s3_mask_reg        <= s2_mask_reg;
      s3_count_reg       <= s2_count_reg;
      s4_ctx_reg         <= s3_ctx_reg;
      s4_half_reg        <= s3_half_reg;
      s4_dst_reg         <= s3_dst_reg;
      s4_chunk_reg       <= s3_chunk_reg;
      s4_write_reg       <= s3_write_reg;
      s4_final_reg       <= s3_final_reg;
      s4_carry_write_reg <= s3_carry_write_reg;
      s4_mask_reg        <= s3_mask_reg;
      s4_count_reg       <= s3_count_reg;
      s5_ctx_reg         <= s4_ctx_reg;
      s5_half_reg        <= s4_half_reg;
      s5_dst_reg         <= s4_dst_reg;
      s5_chunk_reg       <= s4_chunk_reg;
      s5_write_reg       <= s4_write_reg;
      s5_final_reg       <= s4_final_reg;
      s5_carry_write_reg <= s4_carry_write_reg;
      s5_mask_reg        <= s4_mask_reg;
      s5_count_reg       <= s4_count_reg;
    end
  end

  // Second destination of a pair through the INT8 stages
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_pair_reg <= {STAGES{1'b0}};
    end else if (advance) begin
      stage_pair_reg <= {stage_pair_reg[STAGES-2:2], f2_valid_reg && stage_pair_reg[1], stage_pair_reg[0],
                         accept_item && !head_float && item_pair};
    end
    if (accept_item) begin
      f1_slot_reg      <= head_slot;
      f1_pair_kind_reg <= head_pair_kind;
    end
    if (advance) begin
      f2_slot_reg          <= f1_slot_reg;
      f2_pair_kind_reg     <= f1_pair_kind_reg;
      stage_pair_dst_reg   <= {stage_pair_dst_reg[(STAGES-1)*`BW_VOFF_W-1:0], item_pair_dst};
      stage_pair_final_reg <= {stage_pair_final_reg[STAGES-2:0], item_pair_dst_last};
      stage_pair_count_reg <= {stage_pair_count_reg[(STAGES-1)*`BW_VTX_W-1:0], head_pair_count};
    end
    if (accept_item && head_float) begin
      s1_slot_reg      <= head_slot;
      s1_pair_kind_reg <= head_pair_kind;
    end else if (advance && f2_valid_reg) begin
      s1_slot_reg      <= f2_slot_reg;
      s1_pair_kind_reg <= f2_pair_kind_reg;
    end
  end

  // Completion and retire reports
  always @(posedge clk) begin
    if (!rst_n) begin
      wudone_valid_reg <= 1'b0;
      retire_valid_reg <= 1'b0;
    end else begin
      wudone_valid_reg <= accept_marker;
      retire_valid_reg <= accept_marker;
    end
    if (accept_marker) begin
      wudone_info_reg <= item_info;
      retire_ctx_reg <= head_ctx;
      retire_est_reg <= item_info[`BW_WUI_AGG_EST];
      retire_bound_reg <= item_info[`BW_WUI_AGG_BOUND];
      retire_cycles_reg <= !busy_reg ? {{(`BW_CHARGE_W - 1){1'b0}}, 1'b1} :
                           (cycles_reg == CYCLES_MAX) ? CYCLES_MAX : cycles_reg + 1'b1;
    end
  end

  // Count estimate cycles done of the unit in the engine, one per term of each 256-byte chunk,
  // up to its charge. The count clears with the marker, in the cycle the retire report leaves,
  // so bw_cmd never sees a retired unit's progress beside its own count.
  reg [`BW_CTX_W-1:0] progress_ctx_reg;
  reg [`BW_CHARGE_W-1:0] progress_done_reg;
  wire [2:0] item_all_terms = item_terms + (item_pair ? {1'b0, item_pair_terms} : 3'd0);
  wire [`BW_CHARGE_W:0] progress_sum = {1'b0, progress_done_reg} +
                                       {{(`BW_CHARGE_W - 2) {1'b0}}, item_all_terms};
  wire [`BW_CHARGE_W-1:0] progress_cap = item_info[`BW_WUI_CHARGE];
  always @(posedge clk) begin
    if (!rst_n) begin
      progress_ctx_reg  <= {`BW_CTX_W{1'b0}};
      progress_done_reg <= {`BW_CHARGE_W{1'b0}};
    end else if (accept_marker || flush || ctx_kill[progress_ctx_reg]) begin
      progress_done_reg <= {`BW_CHARGE_W{1'b0}};
    end else if (accept_item) begin
      progress_ctx_reg  <= head_ctx;
      progress_done_reg <= (progress_sum > {1'b0, progress_cap}) ? progress_cap :
                                                                   progress_sum[`BW_CHARGE_W-1:0];
    end
  end

  assign s_feat_ready = rst_n && (input_killed || (queue_ready && input_cleared));

  assign m_pw_valid  = rst_n && write_valid && write_row;
  assign m_pw_half   = write_half;
  assign m_pw_ctx    = write_ctx;
  assign m_pw_vertex = write_dst;
  assign m_pw_first  = float_mode_reg ? {write_chunk, 7'd0} : {write_chunk[1:0], 8'd0};
  assign m_pw_mask   = write_mask;
  assign m_pw_data   = float_mode_reg ? float_sum : sum;
  assign m_pw_final  = write_final;
  assign m_pw_count  = write_count;
  assign m_pw_pair   = write_pair;
  assign m_pw_pair_vertex = write_pair_dst;
  assign m_pw_pair_final  = write_pair_final;
  assign m_pw_pair_count  = write_pair_count;

  assign m_pr_valid  = rst_n && partial_request;
  assign m_pr_half   = s_feat_info[`BW_WUI_HALF];
  assign m_pr_ctx    = input_ctx;
  assign m_pr_vertex = s_feat_dst;
  assign m_pr_first  = input_float ? {s_feat_chunk, 7'd0} : {s_feat_chunk[1:0], 8'd0};
  assign m_pr_pair   = s_feat_pair;
  assign m_pr_pair_vertex = s_feat_pair_dst;

  assign m_wudone_valid = rst_n && wudone_valid_reg;
  assign m_wudone_info  = wudone_info_reg;

  assign m_retire_valid  = rst_n && retire_valid_reg;
  assign m_retire_ctx    = retire_ctx_reg;
  assign m_retire_est    = retire_est_reg;
  assign m_retire_bound  = retire_bound_reg;
  assign m_retire_cycles = retire_cycles_reg;

  assign m_progress_ctx  = progress_ctx_reg;
  assign m_progress_done = progress_done_reg;

  assign idle = idle_reg;

endmodule
