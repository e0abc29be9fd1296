// Feature gather unit
`include "bw_defs.vh"

module bw_gather (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Distinct source rows from bw_edge
    input  wire                                   s_row_valid,
    output wire                                   s_row_ready,
    input  wire [`BW_VTX_W-1:0]                   s_row_index,
    input  wire                                   s_row_win_last,
    input  wire [`BW_WUI_W-1:0]                   s_row_info,

    // Ordered edge stream from bw_edge, up to four edges per transfer
    input  wire                                   s_edge_valid,
    output wire                                   s_edge_ready,
    input  wire                                   s_edge_marker,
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
    output wire [2:0]                             m_feat_chunk,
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

    output wire [`BW_NCTX-1:0]                    idle
);

  localparam NSLOT   = 4096;
  localparam FILLS   = 128;
  localparam FILL_W  = 7;
  localparam CREDITS = 256;
  localparam CREDIT_W  = 9;
  localparam WINDOW_W   = 16;
  localparam TAG_RAM_W = 24 + `BW_CTX_W + WINDOW_W;
  localparam RSP_W   = `BW_DATA_W + `BW_TAG_W + 1 + `BW_CTX_W;
  localparam JOB_W   = FILL_W + 26 + 6 + `BW_CTX_W;

  genvar g;
  integer i;

  // Slot geometry, buffer wide
  reg        geometry_valid_reg;
  reg [5:0]  geometry_stride_reg;
  reg [11:0] geometry_mask_reg;

  // Per-slot state in flops
  reg [NSLOT-1:0] slot_valid_reg;
  reg [NSLOT-1:0] slot_half_reg;
  reg [NSLOT-1:0] slot_filling_reg;
  reg [`BW_CTX_W-1:0] half_owner_reg [0:1];
  reg [1:0]       half_used_reg;

  // Window counters of the row and edge stages
  reg [WINDOW_W-1:0] row_windows_reg;
  reg [WINDOW_W-1:0] retired_windows_reg;

  // Fill table
  reg [FILLS-1:0]     fill_valid_reg;
  reg [`BW_CTX_W-1:0] fill_ctx_reg [0:FILLS-1];
  reg [11:0]          fill_slot_reg [0:FILLS-1];
  reg [12:0]          fill_base_reg [0:FILLS-1];
  reg [5:0]           fill_beats_reg [0:FILLS-1];
  reg [5:0]           fill_arrived_reg [0:FILLS-1];

  // Geometry of a row from its layer, which reads only the format and length
  /* verilator lint_off UNUSEDSIGNAL */
  function [17:0] geometry;
    input [`BW_WUI_W-1:0] info;
    reg   [11:0] row_bytes;
    reg   [5:0]  stride;
    reg   [11:0] mask;
    begin
      row_bytes = info[`BW_D_FMT] ? {info[`BW_D_FLEN_IN], 1'b0} : {1'b0, info[`BW_D_FLEN_IN]};
      stride    = row_bytes[11:6] + ((row_bytes[5:0] != 6'd0) ? 6'd2 : 6'd0);
      if (stride <= 6'd2) begin
        mask = 12'd4095;
      end else if (stride <= 6'd4) begin
        mask = 12'd2047;
      end else if (stride <= 6'd8) begin
        mask = 12'd1023;
      end else if (stride <= 6'd16) begin
        mask = 12'd511;
      end else if (stride <= 6'd32) begin
        mask = 12'd255;
      end else begin
        mask = 12'd127;
      end
      geometry = {stride, mask};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Row stage, first register
  reg                 r1_valid_reg;
  reg [23:0]          r1_row_reg;
  reg                 r1_last_reg;
  reg [`BW_WUI_W-1:0] r1_info_reg;
  reg [11:0]          r1_bytes_reg;

  wire [`BW_CTX_W-1:0] r1_ctx    = r1_info_reg[`BW_WUI_CTX];
  wire                 r1_killed = ctx_kill[r1_ctx];
  wire [17:0]          r1_geometry    = geometry(r1_info_reg);
  wire                 r1_geometry_ok = geometry_valid_reg && (r1_geometry == {geometry_stride_reg, geometry_mask_reg});
  // Rows of the second half start half the buffer further on, so the two intervals in flight
  // meet in a slot only when their windows are misaligned
  wire [11:0]          half_offset = r1_info_reg[`BW_WUI_HALF] ? {1'b0, geometry_mask_reg[11:1]} + 12'd1 : 12'd0;
  wire [11:0]          r1_slot   = (r1_row_reg[11:0] + half_offset) & geometry_mask_reg;
  wire [11:0]          r1_bytes  = r1_bytes_reg;
  // Offsets wrap at 32 bits, and beat numbers drop the byte bits
  // Only the two halves of the product are formed here, and the decision stage adds them to
  // the base, because a whole product misses the clock. The beat count needs only the low six bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [23:0]          r1_high     = r1_row_reg[23:12] * r1_bytes;
  wire [23:0]          r1_low_half = r1_row_reg[11:0] * r1_bytes;
  wire [31:0]          r1_x_in    = r1_info_reg[`BW_D_X_IN];
  wire [11:0]          r1_low     = r1_row_reg[5:0] * r1_bytes[5:0];
  wire [5:0]           r1_offset  = r1_x_in[5:0] + r1_low[5:0];
  wire [12:0]          r1_reach   = {7'd0, r1_offset} + {1'b0, r1_bytes} - 13'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0]           r1_beats   = r1_reach[11:6] + 6'd1;

  // Row stage, decision register
  reg                  r2_valid_reg;
  reg [23:0]           r2_row_reg;
  reg                  r2_last_reg;
  reg [`BW_CTX_W-1:0]  r2_ctx_reg;
  reg                  r2_half_reg;
  reg [11:0]           r2_slot_reg;
  reg [19:0]           r2_high_reg;
  reg [23:0]           r2_low_reg;
  reg [31:0]           r2_base_reg;
  reg [5:0]            r2_beats_reg;
  reg                  r2_forward_reg;
  reg [TAG_RAM_W-1:0]  r2_forward_data_reg;

  wire [TAG_RAM_W-1:0] tag_rdata;
  wire [TAG_RAM_W-1:0] r2_tag      = r2_forward_reg ? r2_forward_data_reg : tag_rdata;
  wire [23:0]          r2_tag_row  = r2_tag[23:0];
  wire [`BW_CTX_W-1:0] r2_tag_ctx  = r2_tag[24 +: `BW_CTX_W];
  wire [WINDOW_W-1:0]     r2_tag_win  = r2_tag[TAG_RAM_W-1 -: WINDOW_W];
  wire                 r2_killed   = ctx_kill[r2_ctx_reg];
  wire                 r2_slot_on  = slot_valid_reg[r2_slot_reg];
  wire                 r2_hit      = r2_slot_on && (slot_half_reg[r2_slot_reg] == r2_half_reg) &&
                                     (r2_tag_row == r2_row_reg) && (r2_tag_ctx == r2_ctx_reg);
  wire [WINDOW_W-1:0]     win_age     = r2_tag_win - retired_windows_reg;
  wire [WINDOW_W-1:0]     win_open    = row_windows_reg - retired_windows_reg;
  wire                 r2_pinned   = r2_slot_on && (win_age < win_open);

  // Free fill entry
  reg [FILL_W-1:0] fill_free_index;
  reg              fill_free_any;
  always @* begin
    fill_free_index = {FILL_W{1'b0}};
    fill_free_any   = 1'b0;
    for (i = FILLS - 1; i >= 0; i = i - 1) begin
      if (!fill_valid_reg[i]) begin
        fill_free_index = i[FILL_W-1:0];
        fill_free_any   = 1'b1;
      end
    end
  end

  wire job_ready;
  wire r2_alloc = r2_valid_reg && !r2_killed && !r2_hit && !r2_pinned && fill_free_any && job_ready;
  wire r2_done  = r2_valid_reg && (r2_killed || r2_hit || r2_alloc);
  wire r2_free  = !r2_valid_reg || r2_done;

  // Change the geometry only once every window in flight has retired
  wire geometry_change = r1_valid_reg && !r1_killed && !r1_geometry_ok && !r2_valid_reg &&
                    (row_windows_reg == retired_windows_reg) && (fill_valid_reg == {FILLS{1'b0}});
  wire r1_move    = r1_valid_reg && r2_free && (r1_killed || r1_geometry_ok);
  assign s_row_ready = rst_n && (!r1_valid_reg || r1_move);

  // Tag RAM: row, context and last window of each slot
  wire                 tag_we    = r2_valid_reg && !r2_killed && (r2_hit || r2_alloc);
  wire [TAG_RAM_W-1:0] tag_wdata = {row_windows_reg, r2_ctx_reg, r2_row_reg};

  bw_ram_1r1w #(
    .WIDTH (TAG_RAM_W),
    .DEPTH (NSLOT)
  ) u_tag_ram (
    .clk   (clk),
    .re    (r1_move),
    .raddr (r1_slot),
    .rdata (tag_rdata),
    .we    (tag_we),
    .waddr (r2_slot_reg),
    .wdata (tag_wdata)
  );

  // Fetch jobs
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] r2_start      = r2_base_reg + {r2_high_reg, 12'd0} + {8'd0, r2_low_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [25:0] r2_first_beat = r2_start[31:6];
  wire [5:0]  r2_beats      = r2_beats_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [17:0] r2_base_full  = r2_slot_reg * geometry_stride_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [12:0] r2_base       = r2_base_full[12:0];

  wire              job_push = r2_alloc;
  wire              job_valid;
  wire [JOB_W-1:0]  job_head;
  wire              job_pop;
  wire [2:0]        job_level_unused;

  bw_fifo #(
    .WIDTH (JOB_W),
    .DEPTH (4)
  ) u_job_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (job_push),
    .s_ready (job_ready),
    .s_data  ({r2_ctx_reg, r2_beats, r2_first_beat, fill_free_index}),
    .m_valid (job_valid),
    .m_ready (job_pop),
    .m_data  (job_head),
    .level   (job_level_unused)
  );

  // Request generator
  wire [FILL_W-1:0]    job_fill  = job_head[FILL_W-1:0];
  wire [25:0]          job_first = job_head[FILL_W +: 26];
  wire [5:0]           job_beats = job_head[FILL_W + 26 +: 6];
  wire [`BW_CTX_W-1:0] job_ctx   = job_head[JOB_W-1 -: `BW_CTX_W];
  wire                 job_dead  = job_valid && ctx_kill[job_ctx];

  reg  [5:0]      job_done_reg;
  reg  [CREDIT_W:0] credit_reg;
  wire [25:0]     request_beat = job_first + {20'd0, job_done_reg};
  wire [5:0]      request_left = job_beats - job_done_reg;
  wire            request_two  = !request_beat[0] && (request_left != 6'd1);
  wire [CREDIT_W:0] request_need = request_two ? 2 : 1;

  assign m_rd_valid  = rst_n && job_valid && !job_dead && (credit_reg >= request_need);
  assign m_rd_ctx    = job_ctx;
  assign m_rd_win    = `BW_WIN_FEAT_IN;
  assign m_rd_offset = {request_beat, 6'd0};
  assign m_rd_two    = request_two;
  assign m_rd_tag    = {3'd0, job_fill, job_done_reg};

  wire rd_take = m_rd_valid && m_rd_ready;
  assign job_pop = job_dead || (rd_take && (request_left == (request_two ? 6'd2 : 6'd1)));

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
  wire [12:0]          head_addr [0:1];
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
      assign head_addr[g] = fill_base_reg[head_fill[g]] + {7'd0, beat};
      assign head_keep[g] = fill_valid_reg[head_fill[g]] && (fill_ctx_reg[head_fill[g]] == head_ctx[g]) &&
                            !ctx_kill[head_ctx[g]];
    end
  endgenerate

  // Drain both heads unless they hit one bank
  reg  drain_turn_reg;
  wire both_have = rsp_have[0] && rsp_have[1];
  wire same_bank = (head_addr[0][3:0] == head_addr[1][3:0]);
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
  wire                 read_retire_window;
  wire                 read_retire_interval;
  wire                 read_retire_half;
  wire [`BW_EDGE_LANES*12-1:0] read_slots;
  reg  [`BW_EDGE_LANES-1:0]    read_slots_ok;

  always @* begin
    for (i = 0; i < `BW_EDGE_LANES; i = i + 1) begin
      read_slots_ok[i] = slot_valid_reg[read_slots[i*12 +: 12]] && !slot_filling_reg[read_slots[i*12 +: 12]];
    end
  end

  bw_gather_read u_read (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctx_kill          (ctx_kill),
    .geometry_stride        (geometry_stride_reg),
    .geometry_mask          (geometry_mask_reg),
    .window_ready      (row_windows_reg != retired_windows_reg),
    .slots             (read_slots),
    .slots_ok          (read_slots_ok),
    .retire_window     (read_retire_window),
    .retire_interval   (read_retire_interval),
    .retire_half       (read_retire_half),
    .s_edge_valid      (s_edge_valid),
    .s_edge_ready      (s_edge_ready),
    .s_edge_marker     (s_edge_marker),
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
    .busy_ctx          (read_busy)
  );


  // Beats issued and not yet queued, per context, come back as credits on a kill
  reg [CREDIT_W:0] ctx_outstanding_reg [0:`BW_NCTX-1];
  reg [CREDIT_W:0] credit_back;
  always @* begin
    credit_back = {{CREDIT_W{1'b0}}, rsp_pop[0]} + {{CREDIT_W{1'b0}}, rsp_pop[1]};
    for (i = 0; i < `BW_NCTX; i = i + 1) begin
      if (ctx_kill[i]) begin
        credit_back = credit_back + ctx_outstanding_reg[i];
      end
    end
  end

  // Clear masks for valid bits
  reg [NSLOT-1:0] clear_mask;
  always @* begin
    clear_mask = {NSLOT{1'b0}};
    if (geometry_change) begin
      clear_mask = {NSLOT{1'b1}};
    end
    for (i = 0; i < 2; i = i + 1) begin
      if ((half_used_reg[i] && ctx_kill[half_owner_reg[i]]) ||
          (read_retire_interval && (read_retire_half == i[0]))) begin
        clear_mask = clear_mask | (i[0] ? slot_half_reg : ~slot_half_reg);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      geometry_valid_reg    <= 1'b0;
      geometry_stride_reg   <= 6'd2;
      geometry_mask_reg     <= 12'd4095;
      slot_valid_reg   <= {NSLOT{1'b0}};
      slot_filling_reg <= {NSLOT{1'b0}};
      half_used_reg    <= 2'b00;
      row_windows_reg      <= {WINDOW_W{1'b0}};
      retired_windows_reg      <= {WINDOW_W{1'b0}};
      fill_valid_reg   <= {FILLS{1'b0}};
      r1_valid_reg     <= 1'b0;
      r2_valid_reg     <= 1'b0;
      job_done_reg     <= 6'd0;
      credit_reg       <= CREDITS[CREDIT_W:0];
      drain_turn_reg   <= 1'b0;
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        ctx_outstanding_reg[i] <= {(CREDIT_W+1){1'b0}};
      end
    end else begin
      if (both_have && same_bank) begin
        drain_turn_reg <= !drain_turn_reg;
      end
      credit_reg <= credit_reg + credit_back - (rd_take ? request_need : {(CREDIT_W+1){1'b0}});

      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        if (ctx_kill[i]) begin
          ctx_outstanding_reg[i] <= {(CREDIT_W+1){1'b0}};
        end else begin
          ctx_outstanding_reg[i] <= ctx_outstanding_reg[i] +
              ((rd_take && (job_ctx == i[`BW_CTX_W-1:0])) ? request_need : {(CREDIT_W+1){1'b0}}) -
              ((rsp_push[0] && (s_rsp0_ctx == i[`BW_CTX_W-1:0])) ? 1 : 0) -
              ((rsp_push[1] && (s_rsp1_ctx == i[`BW_CTX_W-1:0])) ? 1 : 0);
        end
      end

      // Step through the beats of the head job
      if (job_pop) begin
        job_done_reg <= 6'd0;
      end else if (rd_take) begin
        job_done_reg <= job_done_reg + (request_two ? 6'd2 : 6'd1);
      end

      // Row stage registers
      if (s_row_valid && s_row_ready) begin
        r1_valid_reg <= 1'b1;
        r1_row_reg   <= s_row_index;
        r1_last_reg  <= s_row_win_last;
        r1_info_reg  <= s_row_info;
        r1_bytes_reg <= s_row_info[`BW_D_FMT] ? {s_row_info[`BW_D_FLEN_IN], 1'b0} :
                                                {1'b0, s_row_info[`BW_D_FLEN_IN]};
      end else if (r1_move) begin
        r1_valid_reg <= 1'b0;
      end
      if (r1_move) begin
        r2_valid_reg    <= 1'b1;
        r2_row_reg      <= r1_row_reg;
        r2_last_reg     <= r1_last_reg;
        r2_ctx_reg      <= r1_ctx;
        r2_half_reg     <= r1_info_reg[`BW_WUI_HALF];
        r2_slot_reg     <= r1_slot;
        r2_high_reg     <= r1_high[19:0];
        r2_low_reg      <= r1_low_half;
        r2_base_reg     <= r1_x_in;
        r2_beats_reg    <= r1_beats;
        r2_forward_reg      <= tag_we && (r2_slot_reg == r1_slot);
        r2_forward_data_reg <= tag_wdata;
      end else if (r2_done) begin
        r2_valid_reg <= 1'b0;
      end
      if (r2_done && r2_last_reg) begin
        row_windows_reg <= row_windows_reg + 1'b1;
      end
      if (read_retire_window) begin
        retired_windows_reg <= retired_windows_reg + 1'b1;
      end

      if (geometry_change) begin
        geometry_valid_reg  <= 1'b1;
        geometry_stride_reg <= r1_geometry[17:12];
        geometry_mask_reg   <= r1_geometry[11:0];
      end

      // Clear valid bits before marking a new fill, so a fill that starts in the cycle of a clear survives
      slot_valid_reg <= slot_valid_reg & ~clear_mask;
      for (i = 0; i < 2; i = i + 1) begin
        if ((half_used_reg[i] && ctx_kill[half_owner_reg[i]]) ||
            (read_retire_interval && (read_retire_half == i[0])) || geometry_change) begin
          half_used_reg[i] <= 1'b0;
        end
      end
      if (r2_alloc) begin
        slot_valid_reg[r2_slot_reg]   <= 1'b1;
        slot_half_reg[r2_slot_reg]    <= r2_half_reg;
        slot_filling_reg[r2_slot_reg] <= 1'b1;
        half_used_reg[r2_half_reg]    <= 1'b1;
        half_owner_reg[r2_half_reg]   <= r2_ctx_reg;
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
      if (r2_alloc) begin
        fill_valid_reg[fill_free_index]   <= 1'b1;
        fill_ctx_reg[fill_free_index]     <= r2_ctx_reg;
        fill_slot_reg[fill_free_index]    <= r2_slot_reg;
        fill_base_reg[fill_free_index]    <= r2_base;
        fill_beats_reg[fill_free_index]   <= r2_beats;
        fill_arrived_reg[fill_free_index] <= 6'd0;
      end
    end
  end

  // Idle when nothing of the context is queued, fetched or held
  reg [`BW_NCTX-1:0] idle_next;
  reg [`BW_NCTX-1:0] idle_reg;
  always @* begin
    idle_next = ~read_busy;
    if (r1_valid_reg) begin
      idle_next[r1_ctx] = 1'b0;
    end
    if (r2_valid_reg) begin
      idle_next[r2_ctx_reg] = 1'b0;
    end
    if (job_valid) begin
      idle_next[job_ctx] = 1'b0;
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
    if (rsp_have[0] || rsp_have[1]) begin
      idle_next = {`BW_NCTX{1'b0}};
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
