// Feature gather unit
`include "bw_defs.vh"

module bw_gather (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Distinct source rows from bw_edge
    input  wire                                   s_row_valid,
    output wire                                   s_row_ready,
    input  wire [2:0]                             s_row_count,
    input  wire [`BW_ROW_LANES*`BW_VTX_W-1:0]     s_row_index,
    input  wire                                   s_row_win_last,
    input  wire [`BW_WUI_W-1:0]                   s_row_info,

    // Ordered edge stream from bw_edge, up to four edges per transfer
    input  wire                                   s_edge_valid,
    output wire                                   s_edge_ready,
    input  wire                                   s_edge_marker,
    input  wire                                   s_edge_drop,
    input  wire [12:0]                            s_edge_windows,
    input  wire [2:0]                             s_edge_count,
    input  wire [`BW_EDGE_LANES*`BW_VTX_W-1:0]    s_edge_src,
    input  wire [`BW_EDGE_LANES*`BW_VOFF_W-1:0]   s_edge_dst,
    input  wire [`BW_EDGE_LANES*16-1:0]           s_edge_coef,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_self,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_run_first,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_run_last,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_dst_first,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_dst_last,
    input  wire                                   s_edge_win_last,
    input  wire [`BW_WUI_W-1:0]                   s_edge_info,

    // Feature reads
    output wire                                   m_rd_valid,
    input  wire                                   m_rd_ready,
    output wire [`BW_CTX_W-1:0]                   m_rd_ctx,
    output wire [1:0]                             m_rd_win,
    output wire [`BW_OFF_W-1:0]                   m_rd_offset,
    output wire                                   m_rd_two,
    output wire [`BW_TAG_W-1:0]                   m_rd_tag,
    input  wire                                   s_rsp0_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp0_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp0_tag,
    input  wire                                   s_rsp0_beat,
    input  wire                                   s_rsp0_err,
    input  wire [`BW_DATA_W-1:0]                  s_rsp0_data,
    input  wire                                   s_rsp1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp1_tag,
    input  wire                                   s_rsp1_beat,
    input  wire                                   s_rsp1_err,
    input  wire [`BW_DATA_W-1:0]                  s_rsp1_data,

    // Edges with feature chunks to bw_agg
    output wire                                   m_feat_valid,
    input  wire                                   m_feat_ready,
    output wire                                   m_feat_marker,
    output wire [`BW_BEAT_BYTES*8-1:0]            m_feat_data,
    output wire [2:0]                             m_feat_terms,
    output wire [`BW_AGG_CHUNK_W-1:0]            m_feat_chunk,
    output wire                                   m_feat_chunk_last,
    output wire [`BW_BEAT_TERMS*`BW_VTX_W-1:0]    m_feat_src,
    output wire [`BW_VOFF_W-1:0]                  m_feat_dst,
    output wire [`BW_BEAT_TERMS*16-1:0]           m_feat_coef,
    output wire [`BW_BEAT_TERMS-1:0]              m_feat_self,
    output wire                                   m_feat_run_first,
    output wire                                   m_feat_run_last,
    output wire                                   m_feat_dst_first,
    output wire                                   m_feat_dst_last,
    output wire [`BW_WUI_W-1:0]                   m_feat_info,
    output wire                                   m_feat_pair,
    output wire [`BW_VOFF_W-1:0]                  m_feat_pair_dst,
    output wire [1:0]                             m_feat_pair_terms,
    output wire                                   m_feat_pair_dst_first,
    output wire                                   m_feat_pair_dst_last,
    output wire                                   m_feat_pair_run_last,

    output wire [`BW_NCTX-1:0]                    idle
);

  // Size rules
  generate
    if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
      bw_size_rule_ctx_width_matches_contexts u_rule ();
    end
    if ((`BW_GATHER_SLOTS & (`BW_GATHER_SLOTS - 1)) != 0) begin : g_rule_gather_slots_power_of_two
      bw_size_rule_gather_slots_power_of_two u_rule ();
    end
    if ((`BW_GATHER_FILLS & (`BW_GATHER_FILLS - 1)) != 0) begin : g_rule_gather_fills_power_of_two
      bw_size_rule_gather_fills_power_of_two u_rule ();
    end
    if ((`BW_GATHER_BANKS & (`BW_GATHER_BANKS - 1)) != 0) begin : g_rule_gather_banks_power_of_two
      bw_size_rule_gather_banks_power_of_two u_rule ();
    end
    if ((`BW_GATHER_TAG_BANKS & (`BW_GATHER_TAG_BANKS - 1)) != 0 || `BW_GATHER_TAG_BANKS > `BW_GATHER_FILLS) begin : g_rule_tag_banks_power_of_two_within_fills
      bw_size_rule_tag_banks_power_of_two_within_fills u_rule ();
    end
    if ((`BW_FEAT_BYTES & (`BW_FEAT_BYTES - 1)) != 0 || `BW_FEAT_BYTES < 64) begin : g_rule_feat_bytes_power_of_two
      bw_size_rule_feat_bytes_power_of_two u_rule ();
    end
    if ((`BW_BEAT_BYTES % 4) != 0) begin : g_rule_beat_bytes_multiple_of_four
      bw_size_rule_beat_bytes_multiple_of_four u_rule ();
    end
    if (`BW_EDGE_LANES != 4 || `BW_BEAT_TERMS != 4) begin : g_rule_four_edge_lanes
      bw_size_rule_four_edge_lanes u_rule ();
    end
  endgenerate

  localparam NSLOT       = `BW_GATHER_SLOTS;
  localparam SLOT_W      = $clog2(NSLOT);
  localparam BUF_W       = SLOT_W + 1;
  localparam BUF_BANK_W  = $clog2(`BW_GATHER_BANKS);
  localparam BANKS       = `BW_GATHER_TAG_BANKS;
  localparam BANK_W      = $clog2(BANKS);
  localparam BANK_SLOT_W = SLOT_W - BANK_W;
  localparam BANK_SLOTS  = NSLOT / BANKS;
  localparam FILLS       = `BW_GATHER_FILLS;
  localparam FILL_W      = $clog2(FILLS);
  localparam BANK_FILLS  = FILLS / BANKS;
  localparam BANK_FILL_W = FILL_W - BANK_W;
  localparam JOBS        = 8;
  localparam JOB_PTR_W   = 3;
  localparam CREDITS     = `BW_GATHER_CREDITS;
  localparam CREDIT_W    = $clog2(CREDITS);
  localparam WINDOW_W    = 16;
  localparam LANES       = `BW_ROW_LANES;
  localparam POSITIONS   = 12;
  localparam LOOKUPS     = POSITIONS + `BW_EDGE_LANES;
  localparam RSP_W       = `BW_DATA_W + `BW_TAG_W + 1 + `BW_CTX_W;
  localparam JOB_W       = FILL_W + (`BW_OFF_W - 6) + 6 + `BW_CTX_W;

  genvar g;
  integer i;
  integer j;

  // Slot geometry, buffer wide
  reg        geometry_valid_reg;
  reg [5:0]  geometry_stride_reg;
  reg [SLOT_W-1:0] geometry_mask_reg;

  // Per-slot state in flops
  reg [NSLOT-1:0] slot_valid_reg;
  reg [NSLOT-1:0] slot_half_reg;
  reg [NSLOT-1:0] slot_filling_reg;
  reg [`BW_CTX_W-1:0] half_owner_reg [0:1];
  reg [1:0]       half_used_reg;

  // Window counters of the row and edge stages
  reg [WINDOW_W-1:0] row_windows_reg;
  reg [WINDOW_W-1:0] row_windows_seen_reg;
  reg [WINDOW_W-1:0] retired_windows_reg;
  reg [WINDOW_W-1:0] released_windows_reg;
  wire                windows_wrap = row_windows_reg < released_windows_reg;

  // Fill table
  reg [FILLS-1:0]     fill_valid_reg;
  reg [`BW_CTX_W-1:0] fill_ctx_reg [0:FILLS-1];
  reg [SLOT_W-1:0]    fill_slot_reg [0:FILLS-1];
  reg [BUF_W-1:0]     fill_base_reg [0:FILLS-1];
  reg [5:0]           fill_beats_reg [0:FILLS-1];
  reg [5:0]           fill_arrived_reg [0:FILLS-1];

  // Geometry of a row from its layer, which reads only the format and length
  /* verilator lint_off UNUSEDSIGNAL */
  function [6+SLOT_W-1:0] geometry;
    input [`BW_WUI_W-1:0] info;
    reg   [11:0]       row_bytes;
    reg   [5:0]        stride;
    reg   [SLOT_W-1:0] mask;
    begin
      row_bytes = info[`BW_D_FMT] ? {info[`BW_D_FLEN_IN], 1'b0} : {1'b0, info[`BW_D_FLEN_IN]};
      stride    = row_bytes[11:6] + ((row_bytes[5:0] != 6'd0) ? 6'd2 : 6'd0);
      if (stride <= 6'd2) begin
        mask = {SLOT_W{1'b1}};
      end else if (stride <= 6'd4) begin
        mask = {SLOT_W{1'b1}} >> 1;
      end else if (stride <= 6'd8) begin
        mask = {SLOT_W{1'b1}} >> 2;
      end else if (stride <= 6'd16) begin
        mask = {SLOT_W{1'b1}} >> 3;
      end else if (stride <= 6'd32) begin
        mask = {SLOT_W{1'b1}} >> 4;
      end else begin
        mask = {SLOT_W{1'b1}} >> 5;
      end
      geometry = {stride, mask};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Row stage, head transfer register
  reg                 r1_valid_reg;
  reg                 r1_dead_reg;
  reg [LANES*24-1:0]  r1_rows_reg;
  reg [LANES-1:0]     r1_pending_reg;
  reg                 r1_last_reg;
  reg [`BW_WUI_W-1:0] r1_info_reg;
  reg [11:0]          r1_bytes_reg;

  wire [`BW_CTX_W-1:0] r1_ctx         = r1_info_reg[`BW_WUI_CTX];
  // A transfer or group stays dead once its context has been seen killed, so that it is
  // still dropped after a reopen and never keeps the reopened context busy
  wire                 r1_killed      = ctx_kill[r1_ctx] || r1_dead_reg;
  wire [6+SLOT_W-1:0]  r1_geometry    = geometry(r1_info_reg);
  wire                 r1_geometry_ok = geometry_valid_reg && (r1_geometry == {geometry_stride_reg, geometry_mask_reg});
  // A layer whose rows all lie below the window height keeps its half against the other half's misses
  wire [SLOT_W-1:0]    r1_height      = (r1_geometry[SLOT_W-1:0] >> 1) + 1'b1;
  wire                 r1_keep        = (r1_info_reg[`BW_D_NV] <= {{(24-SLOT_W){1'b0}}, r1_height});
  // Rows of the second half start half the buffer further on, so the two intervals in flight
  // meet in a slot only when their windows are misaligned
  wire [SLOT_W-1:0]    half_offset    = r1_info_reg[`BW_WUI_HALF] ? (geometry_mask_reg >> 1) + 1'b1 : {SLOT_W{1'b0}};
  wire [31:0]          r1_x_in        = r1_info_reg[`BW_D_X_IN];

  // Next transfer register
  reg                 r0_valid_reg;
  reg                 r0_dead_reg;
  reg [LANES*24-1:0]  r0_rows_reg;
  reg [LANES-1:0]     r0_pending_reg;
  reg                 r0_last_reg;
  reg [`BW_WUI_W-1:0] r0_info_reg;
  reg [11:0]          r0_bytes_reg;

  // Take the first pending row of each bank from both transfers, head first. The next transfer
  // joins only while the head does not end its window, so the rows taken in one cycle belong
  // to one window and one work unit and never share a slot. The half offset is a multiple of
  // 64 slots, so the bank of a slot is the low bits of its row.
  wire [2*LANES*24-1:0] all_rows    = {r0_rows_reg, r1_rows_reg};
  wire                  r0_dead     = ctx_kill[r0_info_reg[`BW_WUI_CTX]] || r0_dead_reg;
  wire                  r0_joins    = r0_valid_reg && !r1_last_reg && (r0_dead == r1_killed) &&
                                      (r0_info_reg[`BW_WUI_CTX] == r1_ctx) &&
                                      (r0_info_reg[`BW_WUI_HALF] == r1_info_reg[`BW_WUI_HALF]);
  wire [2*LANES-1:0]    all_pending = {r0_joins ? r0_pending_reg : {LANES{1'b0}},
                                       r1_valid_reg ? r1_pending_reg : {LANES{1'b0}}};
  wire [2*LANES-1:0]    bank_pick [0:BANKS-1];
  reg  [2*LANES-1:0]    all_take;
  always @* begin
    all_take = {2*LANES{1'b0}};
    for (j = 0; j < BANKS; j = j + 1) begin
      all_take = all_take | bank_pick[j];
    end
  end
  wire [LANES-1:0] r1_take  = all_take[LANES-1:0];
  wire [LANES-1:0] r0_take  = all_take[2*LANES-1:LANES];
  wire             r1_final = (r1_pending_reg & ~r1_take) == {LANES{1'b0}};

  // Row stage, decision register, shared by the banks
  reg                  r2_last_reg;
  reg                  r2_dead_reg;
  reg [`BW_CTX_W-1:0]  r2_ctx_reg;
  reg                  r2_half_reg;
  reg [31:0]           r2_base_reg;
  wire                 r2_killed = ctx_kill[r2_ctx_reg] || r2_dead_reg;

  // Row stage, selection queue of two groups, shared fields. The queue takes a group whenever
  // it has room, so the transfer registers and s_row_ready do not wait on the decision.
  reg [1:0]            select_count_reg;
  reg                  select_write_reg;
  reg                  select_read_reg;
  reg                  select_last_reg [0:1];
  reg                  select_dead_reg [0:1];
  reg [`BW_CTX_W-1:0]  select_ctx_reg  [0:1];
  reg                  select_half_reg [0:1];
  reg                  select_keep_reg [0:1];
  reg                  r2_keep_reg;
  reg [1:0]            half_keep_reg;
  reg [31:0]           select_base_reg [0:1];
  reg [11:0]           select_bytes_reg [0:1];
  wire                 select_last = select_last_reg[select_read_reg];
  wire [`BW_CTX_W-1:0] select_ctx  = select_ctx_reg[select_read_reg];
  wire                 select_half = select_half_reg[select_read_reg];
  wire [31:0]          select_base = select_base_reg[select_read_reg];
  wire [11:0]          select_bytes = select_bytes_reg[select_read_reg];

  // Valid bits that clear at the end of this cycle, by the half bit of a slot
  wire       geometry_change;
  wire [1:0] clear_half;

  // Bank lanes of the decision register
  wire [BANKS-1:0]     r2_valid;
  wire [BANKS-1:0]     r2_alloc;
  wire [BANKS-1:0]     r2_done;
  wire [SLOT_W-1:0]    alloc_slot  [0:BANKS-1];
  wire [FILL_W-1:0]    alloc_fill  [0:BANKS-1];
  wire [BUF_W-1:0]     alloc_base  [0:BANKS-1];
  wire [23:0]          alloc_row   [0:BANKS-1];

  // Allocations of every bank, flattened for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BANKS*SLOT_W-1:0] check_alloc_slot;
  wire [BANKS*24-1:0]     check_alloc_row;
  wire [BANKS*FILL_W-1:0] check_alloc_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0]           alloc_beats [0:BANKS-1];
  wire [BANKS-1:0]     queue_have;
  wire [BANKS-1:0]     queue_live;
  wire [JOB_W-1:0]     queue_head  [0:BANKS-1];
  wire [BANKS-1:0]     queue_pop;
  wire [`BW_NCTX-1:0]  queue_busy  [0:BANKS-1];

  wire r2_free     = (r2_done | ~r2_valid) == {BANKS{1'b1}};
  wire select_any  = (select_count_reg != 2'd0);
  wire select_move = select_any && r2_free;
  wire             r1_move   = r1_valid_reg && (select_count_reg != 2'd2) && (r1_killed || r1_geometry_ok);
  wire             r1_retire = r1_move && r1_final;
  wire [LANES-1:0] r0_left   = r0_pending_reg & ~(r1_move ? r0_take : {LANES{1'b0}});
  // Take a shown transfer of a killed context at once and drop it, and drop the next transfer
  // of a killed context that does not join the head, so that a row stage held up by another
  // context never keeps the killed one busy. The window either may end is still counted in
  // stream order: live transfers wait until every row ahead of it has decided.
  wire             row_shown_killed = s_row_valid && ctx_kill[s_row_info[`BW_WUI_CTX]];
  wire             r0_drop   = r0_valid_reg && r0_dead && !r0_joins &&
                               (r0_pending_reg != {LANES{1'b0}});
  wire             r0_shift  = r1_retire && r0_valid_reg && (r0_left != {LANES{1'b0}}) && !r0_drop;
  reg  [WINDOW_W-1:0] row_dropped_windows_reg;
  wire             row_dropped_wait = (row_dropped_windows_reg != {WINDOW_W{1'b0}}) ||
                                      (r0_drop && r0_last_reg);
  wire             row_stage_empty  = !r0_valid_reg && !r1_valid_reg && (select_count_reg == 2'd0) && r2_free;
  wire             row_dropped_count = (row_dropped_windows_reg != {WINDOW_W{1'b0}}) && row_stage_empty;
  assign s_row_ready = rst_n && (row_shown_killed || (!row_dropped_wait && (!r0_valid_reg || r1_retire)));
  wire             row_accept = s_row_valid && s_row_ready;
  wire             row_take   = row_accept && !row_shown_killed;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] r0_x_in        = r0_info_reg[`BW_D_X_IN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_W-1:0] r0_half_offset = r0_info_reg[`BW_WUI_HALF] ? (geometry_mask_reg >> 1) + 1'b1 : {SLOT_W{1'b0}};

  // Slot and beat count of every row held, formed beside the choice of rows. The beat count
  // needs only the low six bits of the row times the row length. Each transfer register feeds
  // its lanes its own layer fields, which are the same when rows of both are taken, to halve
  // their fan-out.
  wire [2*LANES*SLOT_W-1:0] lane_slots;
  wire [2*LANES*6-1:0]  lane_beats;

  generate
    for (g = 0; g < 2 * LANES; g = g + 1) begin : g_lane
      wire [SLOT_W-1:0] row    = all_rows[g*24 +: SLOT_W];
      wire [11:0] bytes  = (g < LANES) ? r1_bytes_reg : r0_bytes_reg;
      wire [5:0]  base   = (g < LANES) ? r1_x_in[5:0] : r0_x_in[5:0];
      wire [SLOT_W-1:0] offset = (g < LANES) ? half_offset : r0_half_offset;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [11:0] low       = row[5:0] * bytes[5:0];
      wire [5:0]  first     = base + low[5:0];
      wire [12:0] reach     = {7'd0, first} + {1'b0, bytes} - 13'd1;
      /* verilator lint_on UNUSEDSIGNAL */
      assign lane_slots[g*SLOT_W +: SLOT_W] = (row + offset) & geometry_mask_reg;
      assign lane_beats[g*6 +: 6]   = reach[11:6] + 6'd1;
    end
  endgenerate

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      reg [BANK_SLOTS-1:0] bank_valid;
      reg [BANK_SLOTS-1:0] bank_half;
      integer k;
      always @* begin
        for (k = 0; k < BANK_SLOTS; k = k + 1) begin
          bank_valid[k] = slot_valid_reg[k*BANKS + g];
          bank_half[k]  = slot_half_reg[k*BANKS + g];
        end
      end

      bw_gather_bank #(
        .BANK        (g),
        .BANK_W      (BANK_W),
        .SLOT_W      (SLOT_W),
        .BANK_SLOT_W (BANK_SLOT_W),
        .BANK_FILL_W (BANK_FILL_W),
        .FILL_W      (FILL_W),
        .JOBS        (JOBS),
        .JOB_PTR_W   (JOB_PTR_W),
        .WINDOW_W    (WINDOW_W),
        .LANES       (2 * LANES),
        .JOB_W       (JOB_W)
      ) u_bank (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctx_kill        (ctx_kill),
        .rows            (all_rows),
        .pending         (all_pending),
        .slots           (lane_slots),
        .beats           (lane_beats),
        .pick            (bank_pick[g]),
        .select_push     (r1_move),
        .select_pop      (select_move),
        .select_write    (select_write_reg),
        .select_read     (select_read_reg),
        .select_bytes    (select_bytes),
        .select_half     (select_half),
        .select_ctx      (select_ctx),
        .slot_valid      (bank_valid),
        .slot_half       (bank_half),
        .geometry_change (geometry_change),
        .geometry_stride (geometry_stride_reg),
        .clear_half      (clear_half),
        .half_keep       (half_keep_reg),
        .row_windows     (row_windows_reg),
        .retired_windows (released_windows_reg),
        .windows_wrap    (windows_wrap),
        .r2_ctx          (r2_ctx_reg),
        .r2_half         (r2_half_reg),
        .r2_base         (r2_base_reg),
        .r2_killed       (r2_killed),
        .r2_valid        (r2_valid[g]),
        .r2_alloc        (r2_alloc[g]),
        .r2_done         (r2_done[g]),
        .fill_valid      (fill_valid_reg[g*BANK_FILLS +: BANK_FILLS]),
        .alloc_slot      (alloc_slot[g]),
        .alloc_fill      (alloc_fill[g]),
        .alloc_base      (alloc_base[g]),
        .alloc_row       (alloc_row[g]),
        .alloc_beats     (alloc_beats[g]),
        .queue_pop       (queue_pop[g]),
        .queue_have      (queue_have[g]),
        .queue_live      (queue_live[g]),
        .queue_head      (queue_head[g]),
        .queue_busy      (queue_busy[g])
      );

      assign check_alloc_slot[g*SLOT_W +: SLOT_W] = alloc_slot[g];
      assign check_alloc_row[g*24 +: 24]          = alloc_row[g];
      assign check_alloc_fill[g*FILL_W +: FILL_W] = alloc_fill[g];
    end
  endgenerate

  // Active fetch job, taken from the bank queues in turn
  reg                  job_valid_reg;
  reg [`BW_CTX_W-1:0]  job_ctx_reg;
  reg [5:0]            job_beats_reg;
  reg [`BW_OFF_W-7:0]  job_first_reg;
  reg [FILL_W-1:0]     job_fill_reg;
  reg [BANK_W-1:0]     job_turn_reg;

  reg [BANK_W-1:0] job_pick;
  reg       job_pick_any;
  always @* begin
    job_pick     = job_turn_reg;
    job_pick_any = 1'b0;
    for (i = BANKS - 1; i >= 0; i = i - 1) begin
      if (queue_have[job_turn_reg + i[BANK_W-1:0]]) begin
        job_pick     = job_turn_reg + i[BANK_W-1:0];
        job_pick_any = 1'b1;
      end
    end
  end

  // Request generator
  wire job_dead = job_valid_reg && ctx_kill[job_ctx_reg];

  reg  [5:0]        job_done_reg;
  reg  [CREDIT_W:0] credit_reg;
  wire [`BW_OFF_W-7:0] request_beat = job_first_reg + {{(`BW_OFF_W - 12) {1'b0}}, job_done_reg};
  wire [5:0]        request_left = job_beats_reg - job_done_reg;
  wire              request_two  = !request_beat[0] && (request_left != 6'd1);
  wire [CREDIT_W:0] request_need = request_two ? 2 : 1;

  // Keep a request offered until it is taken, even when its context is killed meanwhile. The
  // read then issues without a credit, and its beats are dropped as those of a killed context.
  reg rd_offered_reg;

  assign m_rd_valid  = rst_n && job_valid_reg &&
                       (rd_offered_reg || (!job_dead && (credit_reg >= request_need)));
  assign m_rd_ctx    = job_ctx_reg;
  assign m_rd_win    = `BW_WIN_FEAT_IN;
  assign m_rd_offset = {request_beat, 6'd0};
  assign m_rd_two    = request_two;
  assign m_rd_tag    = {{(`BW_TAG_W - FILL_W - 6) {1'b0}}, job_fill_reg, job_done_reg};

  wire rd_take    = m_rd_valid && m_rd_ready;
  wire rd_charge  = rd_take && !job_dead;
  wire job_finish = rd_take ? (job_dead || (request_left == (request_two ? 6'd2 : 6'd1))) :
                              (job_dead && !rd_offered_reg);
  wire job_load   = !job_valid_reg || job_finish;

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_pop
      assign queue_pop[g] = job_load && job_pick_any && (job_pick == g);
    end
  endgenerate

  // Response queues, one per port
  wire             rsp_push [0:1];
  wire [RSP_W-1:0] rsp_in   [0:1];
  wire             rsp_have [0:1];
  wire [RSP_W-1:0] rsp_head [0:1];
  wire             rsp_pop  [0:1];

  // Drop error beats, because the fault kills the context and frees the fill
  assign rsp_push[0] = s_rsp0_valid && !s_rsp0_err && !ctx_kill[s_rsp0_ctx];
  assign rsp_push[1] = s_rsp1_valid && !s_rsp1_err && !ctx_kill[s_rsp1_ctx];
  assign rsp_in[0]   = {s_rsp0_ctx, s_rsp0_beat, s_rsp0_tag, s_rsp0_data};
  assign rsp_in[1]   = {s_rsp1_ctx, s_rsp1_beat, s_rsp1_tag, s_rsp1_data};

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_rsp
      wire                         rsp_ready_unused;
      wire [$clog2(CREDITS+1)-1:0] rsp_level_unused;
      bw_fifo #(
        .WIDTH (RSP_W),
        .DEPTH (CREDITS)
      ) u_rsp_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (rsp_push[g]),
        .s_ready (rsp_ready_unused),
        .s_data  (rsp_in[g]),
        .m_valid (rsp_have[g]),
        .m_ready (rsp_pop[g]),
        .m_data  (rsp_head[g]),
        .level   (rsp_level_unused)
      );
    end
  endgenerate

  // Buffer write address of each queue head
  wire [FILL_W-1:0]    head_fill [0:1];
  wire [BUF_W-1:0]     head_addr [0:1];
  wire                 head_keep [0:1];
  wire [`BW_CTX_W-1:0] head_ctx  [0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_head
      // Tag bits above the fill index stay zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`BW_TAG_W-1:0] tag = rsp_head[g][`BW_DATA_W +: `BW_TAG_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [5:0]           beat = tag[5:0] + {5'd0, rsp_head[g][`BW_DATA_W + `BW_TAG_W]};
      assign head_fill[g] = tag[6 +: FILL_W];
      assign head_ctx[g]  = rsp_head[g][RSP_W-1 -: `BW_CTX_W];
      assign head_addr[g] = fill_base_reg[head_fill[g]] + {{(BUF_W-6){1'b0}}, beat};
      assign head_keep[g] = fill_valid_reg[head_fill[g]] && (fill_ctx_reg[head_fill[g]] == head_ctx[g]) &&
                            !ctx_kill[head_ctx[g]];
    end
  endgenerate

  // Drain both heads unless they hit one bank
  reg  drain_turn_reg;
  wire both_have = rsp_have[0] && rsp_have[1];
  wire same_bank = (head_addr[0][BUF_BANK_W-1:0] == head_addr[1][BUF_BANK_W-1:0]);
  assign rsp_pop[0] = rsp_have[0] && (!both_have || !same_bank || !drain_turn_reg);
  assign rsp_pop[1] = rsp_have[1] && (!both_have || !same_bank || drain_turn_reg);

  wire write0 = rsp_pop[0] && head_keep[0];
  wire write1 = rsp_pop[1] && head_keep[1];

  // Fill completion, both heads may finish the same fill
  wire [5:0] arrived0 = fill_arrived_reg[head_fill[0]] + 6'd1 +
                        ((write1 && (head_fill[1] == head_fill[0])) ? 6'd1 : 6'd0);
  wire [5:0] arrived1 = fill_arrived_reg[head_fill[1]] + 6'd1;
  wire complete0 = write0 && (arrived0 == fill_beats_reg[head_fill[0]]);
  wire complete1 = write1 && (arrived1 == fill_beats_reg[head_fill[1]]) &&
                   !(write0 && (head_fill[1] == head_fill[0]));

  // Edge stage and buffer
  wire [`BW_NCTX-1:0] read_busy;
  wire [12:0]          read_retire_count;
  wire [12:0]          read_release_count;
  wire                 read_retire_interval;
  wire                 read_retire_half;
  wire [LOOKUPS*SLOT_W-1:0] read_slots;
  reg  [LOOKUPS-1:0]        read_slots_ok;

  always @* begin
    for (i = 0; i < LOOKUPS; i = i + 1) begin
      read_slots_ok[i] = slot_valid_reg[read_slots[i*SLOT_W +: SLOT_W]] &&
                         !slot_filling_reg[read_slots[i*SLOT_W +: SLOT_W]];
    end
  end

  // The edge stage sees the row count a cycle late, as old as the slot state it reads
  bw_gather_read #(
    .POSITIONS (POSITIONS),
    .LOOKUPS   (LOOKUPS)
  ) u_read (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctx_kill          (ctx_kill),
    .geometry_stride        (geometry_stride_reg),
    .geometry_mask          (geometry_mask_reg),
    .windows_open      (row_windows_seen_reg - retired_windows_reg),
    .slots             (read_slots),
    .slots_ok          (read_slots_ok),
    .retire_count      (read_retire_count),
    .release_count     (read_release_count),
    .retire_interval   (read_retire_interval),
    .retire_half       (read_retire_half),
    .s_edge_valid      (s_edge_valid),
    .s_edge_ready      (s_edge_ready),
    .s_edge_marker     (s_edge_marker),
    .s_edge_drop       (s_edge_drop),
    .s_edge_windows    (s_edge_windows),
    .s_edge_count      (s_edge_count),
    .s_edge_src        (s_edge_src),
    .s_edge_dst        (s_edge_dst),
    .s_edge_coef       (s_edge_coef),
    .s_edge_self       (s_edge_self),
    .s_edge_run_first  (s_edge_run_first),
    .s_edge_run_last   (s_edge_run_last),
    .s_edge_dst_first  (s_edge_dst_first),
    .s_edge_dst_last   (s_edge_dst_last),
    .s_edge_win_last   (s_edge_win_last),
    .s_edge_info       (s_edge_info),
    .write0            (write0),
    .write0_addr       (head_addr[0]),
    .write0_data       (rsp_head[0][`BW_DATA_W-1:0]),
    .write1            (write1),
    .write1_addr       (head_addr[1]),
    .write1_data       (rsp_head[1][`BW_DATA_W-1:0]),
    .m_feat_valid      (m_feat_valid),
    .m_feat_ready      (m_feat_ready),
    .m_feat_marker     (m_feat_marker),
    .m_feat_data       (m_feat_data),
    .m_feat_terms      (m_feat_terms),
    .m_feat_chunk      (m_feat_chunk),
    .m_feat_chunk_last (m_feat_chunk_last),
    .m_feat_src        (m_feat_src),
    .m_feat_dst        (m_feat_dst),
    .m_feat_coef       (m_feat_coef),
    .m_feat_self       (m_feat_self),
    .m_feat_run_first  (m_feat_run_first),
    .m_feat_run_last   (m_feat_run_last),
    .m_feat_dst_first  (m_feat_dst_first),
    .m_feat_dst_last   (m_feat_dst_last),
    .m_feat_info       (m_feat_info),
    .m_feat_pair       (m_feat_pair),
    .m_feat_pair_dst   (m_feat_pair_dst),
    .m_feat_pair_terms (m_feat_pair_terms),
    .m_feat_pair_dst_first(m_feat_pair_dst_first),
    .m_feat_pair_dst_last(m_feat_pair_dst_last),
    .m_feat_pair_run_last(m_feat_pair_run_last),
    .busy_ctx          (read_busy)
  );


  // Beats issued and not yet queued, per context, come back as credits on a kill
  reg [CREDIT_W:0] ctx_outstanding_reg [0:`BW_NCTX-1];

  // Beats held in the response queues, per context. A killed context's beats are dropped at the
  // queue head, so only its own beats keep it from idle and other contexts' traffic never does.
  reg [CREDIT_W:0] queued_reg [0:`BW_NCTX-1];
  reg [CREDIT_W:0] credit_back;
  always @* begin
    credit_back = {{CREDIT_W{1'b0}}, rsp_pop[0]} + {{CREDIT_W{1'b0}}, rsp_pop[1]};
    for (i = 0; i < `BW_NCTX; i = i + 1) begin
      if (ctx_kill[i]) begin
        credit_back = credit_back + ctx_outstanding_reg[i];
      end
    end
  end

  // Clear a half on a kill of its owner or a retired interval, and every slot on a geometry change
  assign clear_half[0] = (half_used_reg[0] && ctx_kill[half_owner_reg[0]]) ||
                         (read_retire_interval && !read_retire_half);
  assign clear_half[1] = (half_used_reg[1] && ctx_kill[half_owner_reg[1]]) ||
                         (read_retire_interval && read_retire_half);

  // Change the geometry only once every window in flight has retired
  assign geometry_change = r1_valid_reg && !r1_killed && !r1_geometry_ok && !select_any && (r2_valid == {BANKS{1'b0}}) &&
                           (row_windows_reg == released_windows_reg) && (fill_valid_reg == {FILLS{1'b0}});

  reg [NSLOT-1:0] clear_mask;
  always @* begin
    clear_mask = {NSLOT{geometry_change}};
    if (clear_half[0]) begin
      clear_mask = clear_mask | ~slot_half_reg;
    end
    if (clear_half[1]) begin
      clear_mask = clear_mask | slot_half_reg;
    end
  end

  // Rows of a transfer as lanes are taken
  wire [LANES-1:0] row_lanes = (s_row_count >= 3'd4) ? 4'b1111 :
                               (s_row_count == 3'd3) ? 4'b0111 :
                               (s_row_count == 3'd2) ? 4'b0011 :
                               (s_row_count == 3'd1) ? 4'b0001 : 4'b0000;
  wire [11:0]      transfer_bytes = s_row_info[`BW_D_FMT] ? {s_row_info[`BW_D_FLEN_IN], 1'b0} :
                                                            {1'b0, s_row_info[`BW_D_FLEN_IN]};

  always @(posedge clk) begin
    if (!rst_n) begin
      geometry_valid_reg  <= 1'b0;
      geometry_stride_reg <= 6'd2;
      geometry_mask_reg   <= {SLOT_W{1'b1}};
      slot_valid_reg      <= {NSLOT{1'b0}};
      slot_filling_reg    <= {NSLOT{1'b0}};
      half_used_reg       <= 2'b00;
      half_keep_reg       <= 2'b00;
      row_windows_reg     <= {WINDOW_W{1'b0}};
      row_dropped_windows_reg <= {WINDOW_W{1'b0}};
      row_windows_seen_reg <= {WINDOW_W{1'b0}};
      retired_windows_reg <= {WINDOW_W{1'b0}};
      released_windows_reg <= {WINDOW_W{1'b0}};
      fill_valid_reg      <= {FILLS{1'b0}};
      r1_valid_reg        <= 1'b0;
      r0_valid_reg        <= 1'b0;
      r1_dead_reg         <= 1'b0;
      r0_dead_reg         <= 1'b0;
      r2_dead_reg         <= 1'b0;
      select_dead_reg[0]  <= 1'b0;
      select_dead_reg[1]  <= 1'b0;
      select_count_reg    <= 2'd0;
      select_write_reg    <= 1'b0;
      select_read_reg     <= 1'b0;
      job_valid_reg       <= 1'b0;
      job_turn_reg        <= {BANK_W{1'b0}};
      job_done_reg        <= 6'd0;
      rd_offered_reg      <= 1'b0;
      credit_reg          <= CREDITS[CREDIT_W:0];
      drain_turn_reg      <= 1'b0;
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        ctx_outstanding_reg[i] <= {(CREDIT_W+1){1'b0}};
        queued_reg[i]          <= {(CREDIT_W+1){1'b0}};
      end
    end else begin
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        queued_reg[i] <= queued_reg[i] +
            ((rsp_push[0] && (s_rsp0_ctx == i[`BW_CTX_W-1:0])) ? 1 : 0) +
            ((rsp_push[1] && (s_rsp1_ctx == i[`BW_CTX_W-1:0])) ? 1 : 0) -
            ((rsp_pop[0] && (head_ctx[0] == i[`BW_CTX_W-1:0])) ? 1 : 0) -
            ((rsp_pop[1] && (head_ctx[1] == i[`BW_CTX_W-1:0])) ? 1 : 0);
      end

      if (both_have && same_bank) begin
        drain_turn_reg <= !drain_turn_reg;
      end
      rd_offered_reg <= m_rd_valid && !m_rd_ready;
      credit_reg <= credit_reg + credit_back - (rd_charge ? request_need : {(CREDIT_W+1){1'b0}});

      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        if (ctx_kill[i]) begin
          ctx_outstanding_reg[i] <= {(CREDIT_W+1){1'b0}};
        end else begin
          ctx_outstanding_reg[i] <= ctx_outstanding_reg[i] +
              ((rd_charge && (job_ctx_reg == i[`BW_CTX_W-1:0])) ? request_need : {(CREDIT_W+1){1'b0}}) -
              ((rsp_push[0] && (s_rsp0_ctx == i[`BW_CTX_W-1:0])) ? 1 : 0) -
              ((rsp_push[1] && (s_rsp1_ctx == i[`BW_CTX_W-1:0])) ? 1 : 0);
        end
      end

      // Take the next job, or step through the beats of this one
      if (job_load) begin
        job_valid_reg <= job_pick_any && queue_live[job_pick];
        job_ctx_reg   <= queue_head[job_pick][JOB_W-1 -: `BW_CTX_W];
        job_beats_reg <= queue_head[job_pick][FILL_W + `BW_OFF_W - 6 +: 6];
        job_first_reg <= queue_head[job_pick][FILL_W +: `BW_OFF_W - 6];
        job_fill_reg  <= queue_head[job_pick][FILL_W-1:0];
        job_done_reg  <= 6'd0;
        if (job_pick_any) begin
          job_turn_reg <= job_pick + 1'b1;
        end
      end else if (rd_take) begin
        job_done_reg <= job_done_reg + (request_two ? 6'd2 : 6'd1);
      end

      // Head transfer: the next one moves up when the head is taken, else a new one comes in
      r1_dead_reg <= r1_killed;
      r0_dead_reg <= r0_dead;
      if (r0_shift) begin
        r1_dead_reg    <= r0_dead;
        r1_rows_reg    <= r0_rows_reg;
        r1_pending_reg <= r0_left;
        r1_last_reg    <= r0_last_reg;
        r1_info_reg    <= r0_info_reg;
        r1_bytes_reg   <= r0_bytes_reg;
      end else if ((!r1_valid_reg || r1_retire) && row_take) begin
        r1_dead_reg    <= 1'b0;
        r1_valid_reg   <= 1'b1;
        r1_rows_reg    <= s_row_index;
        r1_pending_reg <= row_lanes;
        r1_last_reg    <= s_row_win_last;
        r1_info_reg    <= s_row_info;
        r1_bytes_reg   <= transfer_bytes;
      end else if (r1_retire) begin
        r1_valid_reg <= 1'b0;
      end else if (r1_move) begin
        r1_pending_reg <= r1_pending_reg & ~r1_take;
      end

      // Next transfer
      if (row_take && ((r1_valid_reg && !r1_retire) || r0_shift)) begin
        r0_dead_reg    <= 1'b0;
        r0_valid_reg   <= 1'b1;
        r0_rows_reg    <= s_row_index;
        r0_pending_reg <= row_lanes;
        r0_last_reg    <= s_row_win_last;
        r0_info_reg    <= s_row_info;
        r0_bytes_reg   <= transfer_bytes;
      end else if (r1_retire || r0_drop) begin
        r0_valid_reg <= 1'b0;
      end else begin
        r0_pending_reg <= r0_left;
      end

      // Selection queue
      for (i = 0; i < 2; i = i + 1) begin
        if (ctx_kill[select_ctx_reg[i]]) begin
          select_dead_reg[i] <= 1'b1;
        end
      end
      r2_dead_reg <= r2_killed;
      if (r1_move) begin
        select_dead_reg[select_write_reg] <= r1_killed;
        select_last_reg[select_write_reg] <= r1_final &&
            (r1_last_reg || (r0_valid_reg && r0_last_reg && (r0_left == {LANES{1'b0}})));
        select_ctx_reg[select_write_reg]  <= r1_ctx;
        select_half_reg[select_write_reg] <= r1_info_reg[`BW_WUI_HALF];
        select_keep_reg[select_write_reg] <= r1_keep;
        select_base_reg[select_write_reg] <= r1_x_in;
        select_bytes_reg[select_write_reg] <= r1_bytes_reg;
        select_write_reg <= !select_write_reg;
      end
      if (select_move) begin
        select_read_reg <= !select_read_reg;
        r2_last_reg <= select_last;
        r2_ctx_reg  <= select_ctx;
        r2_dead_reg <= select_dead_reg[select_read_reg] || ctx_kill[select_ctx];
        r2_half_reg <= select_half;
        r2_keep_reg <= select_keep_reg[select_read_reg];
        r2_base_reg <= select_base;
      end
      select_count_reg <= select_count_reg + {1'b0, r1_move} - {1'b0, select_move};

      // Count a window once every row of its last transfer is decided, and the windows of
      // dropped transfers once no row ahead of them is left
      row_windows_reg <= row_windows_reg +
                         {{(WINDOW_W-1){1'b0}}, (r2_valid != {BANKS{1'b0}}) && r2_free && r2_last_reg} +
                         (row_dropped_count ? row_dropped_windows_reg : {WINDOW_W{1'b0}});
      row_dropped_windows_reg <= (row_dropped_count ? {WINDOW_W{1'b0}} : row_dropped_windows_reg) +
                                 {{(WINDOW_W-1){1'b0}}, row_accept && row_shown_killed && s_row_win_last} +
                                 {{(WINDOW_W-1){1'b0}}, r0_drop && r0_last_reg};
      row_windows_seen_reg <= row_windows_reg;
      retired_windows_reg <= retired_windows_reg + {{(WINDOW_W-13){1'b0}}, read_retire_count};
      released_windows_reg <= released_windows_reg + {{(WINDOW_W-13){1'b0}}, read_release_count};

      if (geometry_change) begin
        geometry_valid_reg  <= 1'b1;
        geometry_stride_reg <= r1_geometry[6+SLOT_W-1:SLOT_W];
        geometry_mask_reg   <= r1_geometry[SLOT_W-1:0];
      end

      // Clear valid bits before marking a new fill, so a fill that starts in the cycle of a clear survives
      slot_valid_reg <= slot_valid_reg & ~clear_mask;
      for (i = 0; i < 2; i = i + 1) begin
        if (clear_half[i] || geometry_change) begin
          half_used_reg[i] <= 1'b0;
          half_keep_reg[i] <= 1'b0;
        end
      end
      if (r2_alloc != {BANKS{1'b0}}) begin
        half_used_reg[r2_half_reg]  <= 1'b1;
        half_keep_reg[r2_half_reg]  <= r2_keep_reg;
        half_owner_reg[r2_half_reg] <= r2_ctx_reg;
      end
      for (j = 0; j < BANKS; j = j + 1) begin
        if (r2_alloc[j]) begin
          slot_valid_reg[alloc_slot[j]]   <= 1'b1;
          slot_half_reg[alloc_slot[j]]    <= r2_half_reg;
          slot_filling_reg[alloc_slot[j]] <= 1'b1;
        end
      end

      // Fill table
      for (i = 0; i < FILLS; i = i + 1) begin
        if (fill_valid_reg[i] && ctx_kill[fill_ctx_reg[i]]) begin
          fill_valid_reg[i] <= 1'b0;
        end
      end
      if (write0) begin
        fill_arrived_reg[head_fill[0]] <= arrived0;
      end
      if (write1 && !(write0 && (head_fill[1] == head_fill[0]))) begin
        fill_arrived_reg[head_fill[1]] <= arrived1;
      end
      if (complete0) begin
        fill_valid_reg[head_fill[0]] <= 1'b0;
        slot_filling_reg[fill_slot_reg[head_fill[0]]] <= 1'b0;
      end
      if (complete1) begin
        fill_valid_reg[head_fill[1]] <= 1'b0;
        slot_filling_reg[fill_slot_reg[head_fill[1]]] <= 1'b0;
      end
      for (j = 0; j < BANKS; j = j + 1) begin
        if (r2_alloc[j]) begin
          fill_valid_reg[alloc_fill[j]]   <= 1'b1;
          fill_ctx_reg[alloc_fill[j]]     <= r2_ctx_reg;
          fill_slot_reg[alloc_fill[j]]    <= alloc_slot[j];
          fill_base_reg[alloc_fill[j]]    <= alloc_base[j];
          fill_beats_reg[alloc_fill[j]]   <= alloc_beats[j];
          fill_arrived_reg[alloc_fill[j]] <= 6'd0;
        end
      end
    end
  end

  // Idle when nothing of the context is queued, fetched or held
  reg [`BW_NCTX-1:0] idle_next;
  reg [`BW_NCTX-1:0] idle_reg;
  always @* begin
    idle_next = ~read_busy;
    if (r1_valid_reg && !r1_killed) begin
      idle_next[r1_ctx] = 1'b0;
    end
    if (r0_valid_reg && !r0_dead) begin
      idle_next[r0_info_reg[`BW_WUI_CTX]] = 1'b0;
    end
    for (i = 0; i < 2; i = i + 1) begin
      if (((select_count_reg == 2'd2) || (select_any && (select_read_reg == i[0]))) &&
          !select_dead_reg[i] && !ctx_kill[select_ctx_reg[i]]) begin
        idle_next[select_ctx_reg[i]] = 1'b0;
      end
    end
    if ((r2_valid != {BANKS{1'b0}}) && !r2_killed) begin
      idle_next[r2_ctx_reg] = 1'b0;
    end
    if (job_valid_reg) begin
      idle_next[job_ctx_reg] = 1'b0;
    end
    for (j = 0; j < BANKS; j = j + 1) begin
      idle_next = idle_next & ~queue_busy[j];
    end
    for (i = 0; i < 2; i = i + 1) begin
      if (half_used_reg[i]) begin
        idle_next[half_owner_reg[i]] = 1'b0;
      end
    end
    for (i = 0; i < FILLS; i = i + 1) begin
      if (fill_valid_reg[i]) begin
        idle_next[fill_ctx_reg[i]] = 1'b0;
      end
    end
    for (i = 0; i < `BW_NCTX; i = i + 1) begin
      if (queued_reg[i] != {(CREDIT_W+1){1'b0}}) begin
        idle_next[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= {`BW_NCTX{1'b1}};
    end else begin
      idle_reg <= idle_next;
    end
  end

  assign idle = idle_reg;

endmodule
