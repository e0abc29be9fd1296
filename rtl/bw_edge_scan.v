// Edge window scan
`include "bw_defs.vh"

module bw_edge_scan (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,

    // Fetched work unit
    input  wire                                   s_start_valid,
    output wire                                   s_start_ready,
    input  wire [2:0]                             s_start_slot,
    input  wire [`BW_WUI_W-1:0]                   s_start_info,
    output wire                                   done,
    output wire [2:0]                             done_slot,

    // Slot region reads
    output reg                                    colptr_re,
    output reg  [11:0]                            colptr_raddr,
    input  wire [`BW_DATA_W-1:0]                  colptr_rdata,
    output reg                                    rowidx_re,
    output reg  [11:0]                            rowidx_raddr,
    input  wire [`BW_DATA_W-1:0]                  rowidx_rdata,
    input  wire [`BW_DATA_W-1:0]                  rowidx_next_rdata,
    output reg                                    coef_re,
    output reg  [11:0]                            coef_raddr,
    input  wire [`BW_DATA_W-1:0]                  coef_rdata,
    input  wire [`BW_DATA_W-1:0]                  coef_next_rdata,
    output reg                                    self_re,
    output reg  [11:0]                            self_raddr,
    input  wire [`BW_DATA_W-1:0]                  self_rdata,

    // Rows and edges to the row queue and the edge queue
    input  wire [3:0]                             s_start_entry,
    output wire [3:0]                             entry,
    input  wire                                   out_start_ready,
    output wire                                   row_push,
    output wire [2:0]                             row_push_count,
    output wire [`BW_EDGE_LANES*27-1:0]           row_push_items,
    output wire [`BW_CTX_W-1:0]                   row_push_ctx,
    input  wire                                   row_space,
    output reg                                    edge_push,
    output reg  [2:0]                             edge_push_count,
    output reg  [`BW_EDGE_LANES*57-1:0]           edge_push_items,
    output reg                                    release_push,
    input  wire                                   release_ready,
    output wire                                   region_done,

    output wire                                   fault_valid,
    output wire [`BW_CTX_W-1:0]                   fault_ctx,
    output wire [`BW_FAULT_W-1:0]                 fault_code,
    output wire [`BW_ADDR_W-1:0]                  fault_addr,

    output wire [`BW_NCTX-1:0]                    busy
);

  localparam ROWIDX_BEATS = 264;
  localparam COEF_BEATS   = 136;
  localparam SELF_BEATS   = 40;

  localparam ITEM_W     = 57;
  localparam LANES      = `BW_EDGE_LANES;
  localparam [24:0] NONE = 25'h1FF_FFFF;

  localparam S_IDLE  = 5'd0;
  localparam S_HUB   = 5'd1;
  localparam S_HUB2  = 5'd2;
  localparam S_INIT  = 5'd3;
  localparam S_COL   = 5'd5;
  localparam S_EDGE  = 5'd6;
  localparam S_WEND  = 5'd7;
  localparam S_MARK  = 5'd8;
  localparam S_FAULT = 5'd9;
  localparam S_ABORT = 5'd10;
  localparam S_MIN1  = 5'd11;
  localparam S_MIN2  = 5'd12;
  localparam S_MIN3  = 5'd4;
  localparam S_MIN4  = 5'd16;
  localparam S_MASK  = 5'd13;
  localparam S_FIRST = 5'd14;
  localparam S_SORT  = 5'd15;


  reg [4:0]           state_reg;
  reg [2:0]           slot_reg;
  // The scan reads only some fields of the info
  /* verilator lint_off UNUSEDSIGNAL */
  reg [`BW_WUI_W-1:0] info_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  // Work unit fields, of which only low offset bits address the regions
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_CTX_W-1:0] ctx        = info_reg[`BW_WUI_CTX];
  wire [2:0]           agg        = info_reg[`BW_D_AGG];
  wire                 self_loop  = info_reg[`BW_D_SELF];
  wire [23:0]          nv         = info_reg[`BW_D_NV];
  wire                 hub        = info_reg[`BW_WUI_HUB];
  wire [23:0]          first_v    = info_reg[`BW_WUI_FIRST_VERTEX];
  wire [10:0]          num_v      = hub ? 11'd1 : info_reg[`BW_WUI_NUM_VERTEX];
  wire [31:0]          first_e    = info_reg[`BW_WUI_FIRST_EDGE];
  wire [12:0]          num_e      = info_reg[`BW_WUI_NUM_EDGE];
  wire [31:0]          end_e      = first_e + {19'd0, num_e};
  wire [23:0]          iv_base    = info_reg[`BW_WUI_IV_BASE];
  wire [31:0]          colptr_off = info_reg[`BW_D_COLPTR] + {6'd0, first_v, 2'b00};
  wire                 sampled    = info_reg[`BW_D_SAMPLED];
  wire [7:0]           samples    = info_reg[`BW_D_SAMPLES];
  wire [31:0]          rowidx_off = (sampled ? info_reg[`BW_D_COEF] : info_reg[`BW_D_ROWIDX]) +
                                    {first_e[29:0], 2'b00};
  wire [31:0]          coef_off   = info_reg[`BW_D_COEF] + {first_e[30:0], 1'b0};
  wire [31:0]          self_off   = info_reg[`BW_D_SELFCOEF] + {7'd0, first_v, 1'b0};
  wire                 coef_on    = (agg == `BW_AGG_SUM_COEF);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [`BW_GRAN_W-1:0] graph_base = cfg_win_base[(ctx * `BW_NWIN + 0) * `BW_GRAN_W +: `BW_GRAN_W];
  wire [`BW_ADDR_W-1:0] graph_bus  = {graph_base, 6'd0};

  // Window height from the input-buffer geometry
  wire [11:0] row_bytes = info_reg[`BW_D_FMT] ? {info_reg[`BW_D_FLEN_IN], 1'b0} : {1'b0, info_reg[`BW_D_FLEN_IN]};
  wire [6:0]  slot_beats = {1'b0, row_bytes[11:6]} + ((row_bytes[5:0] != 6'd0) ? 7'd2 : 7'd0);
  reg  [11:0] height;
  always @* begin
    if (slot_beats <= 7'd2) begin
      height = 12'd2048;
    end else if (slot_beats <= 7'd4) begin
      height = 12'd1024;
    end else if (slot_beats <= 7'd8) begin
      height = 12'd512;
    end else if (slot_beats <= 7'd16) begin
      height = 12'd256;
    end else if (slot_beats <= 7'd32) begin
      height = 12'd128;
    end else begin
      height = 12'd64;
    end
  end

  // Element positions in the slot regions
  /* verilator lint_off UNUSEDSIGNAL */
  function [11:0] rowidx_beat;
    input [2:0]  slot;
    input [5:0]  low;
    input [12:0] index;
    reg   [15:0] pos;
    begin
      pos         = {10'd0, low} + {1'b0, index, 2'b00};
      rowidx_beat = slot * ROWIDX_BEATS + {2'd0, pos[15:6]};
    end
  endfunction

  function [11:0] half_beat;
    input [2:0]  slot;
    input        is_self;
    input [5:0]  low;
    input [12:0] index;
    reg   [14:0] pos;
    begin
      pos = {9'd0, low} + {1'b0, index, 1'b0};
      if (is_self) begin
        half_beat = slot * SELF_BEATS + {3'd0, pos[14:6]};
      end else begin
        half_beat = slot * COEF_BEATS + {3'd0, pos[14:6]};
      end
    end
  endfunction


  // Lanes of the last reads
  reg [3:0]  rowidx_lane_reg;
  reg [4:0]  coef_lane_reg;

  wire [31:0] rowidx_word = rowidx_rdata[rowidx_lane_reg * 32 +: 32];
  wire [15:0] coef_word   = coef_rdata[coef_lane_reg * 16 +: 16];

  // Column state RAM
  reg         col_we;
  reg  [9:0]  col_waddr;
  reg  [83:0] col_wdata;
  reg         col_re;
  reg  [9:0]  col_raddr;

  // Sampled work units: slots sorted per column
  wire        sort_rd_re;
  wire [11:0] sort_rd_raddr;
  wire        sort_col_we;
  wire [9:0]  sort_col_waddr;
  wire [83:0] sort_col_wdata;
  wire        sort_head_we;
  wire [9:0]  sort_head_waddr;
  wire [24:0] sort_head_wdata;
  wire        sort_fault;
  wire [12:0] sort_fault_index;
  wire        sort_done;
  reg         sorted_re;
  reg  [11:0] sorted_raddr;
  wire [31:0] sorted_rdata;

  bw_edge_sort u_sort (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (s_start_valid && s_start_ready),
    .enable       (state_reg == S_SORT),
    .slot         (slot_reg),
    .sidx_low     (rowidx_off[5:0]),
    .samples      (samples),
    .last_col     (num_v[9:0] - 10'd1),
    .first_v      (first_v),
    .nv           (nv),
    .self_loop    (self_loop),
    .rd_re        (sort_rd_re),
    .rd_raddr     (sort_rd_raddr),
    .rd_data      (rowidx_rdata),
    .col_we       (sort_col_we),
    .col_waddr    (sort_col_waddr),
    .col_wdata    (sort_col_wdata),
    .head_we      (sort_head_we),
    .head_waddr   (sort_head_waddr),
    .head_wdata   (sort_head_wdata),
    .fault        (sort_fault),
    .fault_index  (sort_fault_index),
    .done         (sort_done),
    .sorted_re    (sorted_re),
    .sorted_raddr (sorted_raddr),
    .sorted_rdata (sorted_rdata)
  );

  // Scan registers
  reg        hub_self_reg;
  reg [`BW_NCTX-1:0] self_done_reg;

  // The dedup bitmap needs only the low bits of the window start
  /* verilator lint_off UNUSEDSIGNAL */
  reg [24:0] window_start_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [24:0] window_end_reg;
  reg [24:0] window_min_reg;
  reg [9:0]  col_reg;
  reg [9:0]  next_col_reg;
  reg        next_valid_reg;
  reg [12:0] cursor_reg;
  reg [12:0] cursor_end_reg;
  reg        self_pend_reg;
  reg        started_reg;
  reg [15:0] selfcoef_reg;
  reg        run_first_reg;
  reg        have_prev_reg;
  reg [31:0] prev_row_reg;
  reg [1:0]  mask_pipe_reg;

  reg                    held_edge_valid_reg;
  reg [LANES*ITEM_W-1:0] held_edges_reg;
  reg [2:0]              held_count_reg;

  reg                   fault_valid_reg;
  reg [`BW_FAULT_W-1:0] fault_code_reg;
  reg [`BW_ADDR_W-1:0]  fault_addr_reg;

  // Deduplication stage
  reg               dedup_valid;
  reg  [2:0]        dedup_count;
  reg  [LANES*24-1:0] dedup_rows;
  reg               dedup_close;
  reg               dedup_marker;
  wire [`BW_NCTX-1:0] dedup_busy;
  wire              close_ready;
  reg  [3:0]        entry_reg;

  wire out_ready   = release_ready && row_space && close_ready;
  wire group_ready = out_ready;

  // The minimum above a window is ready three cycles after its mask
  wire wend_ready   = group_ready && !mask_pipe_reg[1];

  bw_edge_dedup u_dedup (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (dedup_valid),
    .s_count  (dedup_count),
    .s_rows   (dedup_rows),
    .s_base   (window_start_reg[10:0]),
    .s_close  (dedup_close),
    .s_marker (dedup_marker),
    .s_ctx    (ctx),
    .close_ready (close_ready),
    .m_push   (row_push),
    .m_count  (row_push_count),
    .m_items  (row_push_items),
    .m_ctx    (row_push_ctx),
    .busy     (dedup_busy)
  );

  assign s_start_ready = rst_n && (state_reg == S_IDLE) && out_start_ready;
  assign done          = ((state_reg == S_MARK) || ((state_reg == S_ABORT) && !held_edge_valid_reg)) && out_ready;
  assign region_done   = (state_reg == S_MARK) && out_ready;
  assign entry         = entry_reg;
  wire [1:0] held_last = held_count_reg[1:0] - 2'd1;
  assign done_slot     = slot_reg;

  assign fault_valid = fault_valid_reg;
  assign fault_ctx   = ctx;
  assign fault_code  = fault_code_reg;
  assign fault_addr  = fault_addr_reg;

  wire killed = ctx_kill[ctx];

  // Current column and edge
  wire [23:0] col_vertex   = first_v + {14'd0, col_reg};
  wire [24:0] col_vertex25 = {1'b0, col_vertex};
  wire        have_real    = (cursor_reg != cursor_end_reg);
  wire [31:0] row_value    = sampled ? sorted_rdata : rowidx_word;
  wire        row_in_range = (row_value < {8'd0, nv});
  wire        real_ok      = have_real && (row_value <= {7'd0, window_end_reg});
  wire        self_ok      = self_pend_reg && (col_vertex25 <= window_end_reg) &&
                             (!real_ok || ({8'd0, col_vertex} <= row_value));
  wire        order_bad    = have_prev_reg && (row_value < prev_row_reg);
  wire        can_emit     = row_space && close_ready;

  wire [15:0] fixed_self_coef = (agg == `BW_AGG_SUM) ? info_reg[`BW_D_SELF_WEIGHT] : 16'd0;
  wire [15:0] self_coef       = coef_on ? selfcoef_reg : fixed_self_coef;
  wire [9:0]  emit_dst  = col_vertex[9:0] - iv_base[9:0];
  wire        real_ok_first = real_ok && row_in_range && !order_bad;
  wire        emit_fault = (have_real && !row_in_range && (real_ok || !self_ok)) ||
                           (!self_ok && real_ok && order_bad);
  wire        emit_any  = (state_reg == S_EDGE) && !killed && can_emit && !emit_fault &&
                          (self_ok || real_ok_first);

  // Lanes of this cycle from the run and its self edge
  wire [2:0]              emit_count;
  wire [2:0]              real_count;
  wire [31:0]             emit_last_row;
  wire [LANES*ITEM_W-1:0] emit_closed;
  wire [LANES*ITEM_W-1:0] emit_final;
  wire [LANES*24-1:0]     emit_rows;
  wire                    self_taken;
  wire                    self_left;
  wire                    run_done;
  wire [23:0]             stop_row;
  wire [15:0]             stop_coef;
  wire [24:0]             done_head;
  wire [12:0]             cursor_next;

  bw_edge_pick u_pick (
    .rowidx_rdata      (rowidx_rdata),
    .rowidx_next_rdata (rowidx_next_rdata),
    .coef_rdata        (coef_rdata),
    .coef_next_rdata   (coef_next_rdata),
    .rowidx_base       (rowidx_lane_reg),
    .coef_base         (coef_lane_reg),
    .first_row         (row_value),
    .first_coef        (coef_word),
    .first_ok          (real_ok_first),
    .take              (emit_any),
    .sampled           (sampled),
    .coef_on           (coef_on),
    .nv                (nv),
    .window_end        (window_end_reg),
    .vertex            (col_vertex),
    .dst               (emit_dst),
    .self_pend         (self_pend_reg),
    .self_coef         (self_coef),
    .cursor            (cursor_reg),
    .cursor_end        (cursor_end_reg),
    .run_first         (run_first_reg),
    .started           (started_reg),
    .prev_row          (prev_row_reg),
    .emit_count        (emit_count),
    .real_count        (real_count),
    .emit_last_row     (emit_last_row),
    .emit_closed       (emit_closed),
    .emit_final        (emit_final),
    .emit_rows         (emit_rows),
    .self_taken        (self_taken),
    .self_left         (self_left),
    .run_done          (run_done),
    .stop_row          (stop_row),
    .stop_coef         (stop_coef),
    .done_head         (done_head),
    .cursor_next       (cursor_next)
  );

  // Column pass of a work unit with colptr
  wire init_self = self_loop && (!hub || hub_self_reg);

  wire                   init_colptr_re;
  wire [11:0]            init_colptr_raddr;
  wire                   init_rowidx_re;
  wire [11:0]            init_rowidx_raddr;
  wire                   init_self_re;
  wire [11:0]            init_self_raddr;
  wire                   init_coef_re;
  wire [11:0]            init_coef_raddr;
  wire                   init_col_we;
  wire [9:0]             init_col_waddr;
  wire [83:0]            init_col_wdata;
  wire                   init_head_we;
  wire [9:0]             init_head_waddr;
  wire [24:0]            init_head_wdata;
  wire                   init_fault;
  wire [`BW_FAULT_W-1:0] init_fault_code;
  wire [31:0]            init_fault_offset;
  wire                   init_done;

  bw_edge_init u_init (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (s_start_valid && s_start_ready),
    .enable       (state_reg == S_INIT),
    .slot         (slot_reg),
    .hub          (hub),
    .colptr_off   (colptr_off),
    .rowidx_off   (rowidx_off),
    .self_low     (self_off[5:0]),
    .coef_low     (coef_off[5:0]),
    .first_e      (first_e),
    .end_e        (end_e),
    .num_v        (num_v),
    .first_v      (first_v),
    .nv           (nv),
    .with_self    (init_self),
    .colptr_re    (init_colptr_re),
    .colptr_raddr (init_colptr_raddr),
    .colptr_rdata (colptr_rdata),
    .rowidx_re    (init_rowidx_re),
    .rowidx_raddr (init_rowidx_raddr),
    .rowidx_rdata (rowidx_rdata),
    .self_re      (init_self_re),
    .self_raddr   (init_self_raddr),
    .self_rdata   (self_rdata),
    .coef_re      (init_coef_re),
    .coef_raddr   (init_coef_raddr),
    .coef_rdata   (coef_rdata),
    .col_we       (init_col_we),
    .col_waddr    (init_col_waddr),
    .col_wdata    (init_col_wdata),
    .head_we      (init_head_we),
    .head_waddr   (init_head_waddr),
    .head_wdata   (init_head_wdata),
    .fault        (init_fault),
    .fault_code   (init_fault_code),
    .fault_offset (init_fault_offset),
    .done         (init_done)
  );


  // Effective head of every column: its next real row, or its vertex while the self edge waits
  wire [24:0] edge_real = have_real ? {1'b0, row_value[23:0]} : NONE;
  wire [24:0] edge_head = (self_pend_reg && (col_vertex25 < edge_real)) ? col_vertex25 : edge_real;

  wire run_end = (state_reg == S_EDGE) && !self_ok && !real_ok && !(have_real && !row_in_range);

  // State of the prefetched column, and its first term, sent in the cycle the current run ends
  wire [12:0]       column_cursor;
  wire [12:0]       column_end;
  wire [23:0]       column_head;
  wire              column_self;
  wire              column_started;
  wire [15:0]       column_selfcoef;
  wire              next_real_ok;
  wire              next_self_ok;
  wire [23:0]       next_src;
  wire [12:0]       next_cursor;
  wire [ITEM_W-1:0] next_item;

  bw_edge_column u_column (
    .clk             (clk),
    .col_re          (col_re),
    .col_raddr       (col_raddr),
    .col_we          (col_we),
    .col_waddr       (col_waddr),
    .col_wdata       (col_wdata),
    .column_cursor   (column_cursor),
    .column_end      (column_end),
    .column_head     (column_head),
    .column_self     (column_self),
    .column_started  (column_started),
    .column_selfcoef (column_selfcoef),
    .column          (next_col_reg),
    .first_v         (first_v),
    .iv_base         (iv_base[9:0]),
    .window_end      (window_end_reg),
    .coef_on         (coef_on),
    .fixed_self_coef (fixed_self_coef),
    .first_real_ok   (next_real_ok),
    .first_self_ok   (next_self_ok),
    .first_src       (next_src),
    .first_cursor    (next_cursor),
    .first_item      (next_item)
  );

  // Keep the bubble on sampled columns, whose rows come from the sorted RAM
  wire run_switch = run_end && !killed && next_valid_reg && !sampled && can_emit &&
                    (next_self_ok || next_real_ok);

  // Enter the next marked column from its state, in S_COL, after a run whose end was visible, or after
  // a run that closed without sending the next column's first term
  wire enter_column = (state_reg == S_COL) || (emit_any && run_done && next_valid_reg) ||
                      (run_end && !killed && !run_switch && next_valid_reg);

  // Held edges with the flags of the run that ends on the last one
  reg [LANES*ITEM_W-1:0] closed_edges;
  always @* begin
    closed_edges = held_edges_reg;
    if (!run_first_reg) begin
      closed_edges[held_last * ITEM_W + 3] = 1'b1;
      closed_edges[held_last * ITEM_W + 1] = !have_real && !self_pend_reg;
    end
  end

  reg        head_we;
  reg  [9:0] head_waddr;
  reg [24:0] head_wdata;
  always @* begin
    head_we    = 1'b0;
    head_waddr = col_reg;
    head_wdata = edge_head;
    if (state_reg == S_INIT) begin
      head_we    = init_head_we;
      head_waddr = init_head_waddr;
      head_wdata = init_head_wdata;
    end else if (state_reg == S_SORT) begin
      head_we    = sort_head_we;
      head_waddr = sort_head_waddr;
      head_wdata = sort_head_wdata;
    end else if (run_end) begin
      head_we = 1'b1;
    end else if (run_done) begin
      head_we    = 1'b1;
      head_wdata = done_head;
    end
  end

  wire [24:0] all_min;
  wire [24:0] next_start = (window_min_reg < all_min) ? window_min_reg : all_min;

  // A window whose only group closes its last run goes out whole in that cycle
  wire        fast_close  = run_done && !next_valid_reg && !held_edge_valid_reg &&
                            release_ready && close_ready;
  wire [24:0] close_start = (done_head < next_start) ? done_head : next_start;

  wire        next_any;
  wire [9:0]  next_col;
  wire        next_take = next_any && ((state_reg == S_FIRST) || (state_reg == S_COL) ||
                                       ((run_end || run_done) && next_valid_reg));

  bw_edge_heads u_heads (
    .clk        (clk),
    .clear      (s_start_valid && s_start_ready),
    .head_we    (head_we),
    .head_waddr (head_waddr),
    .head_wdata (head_wdata),
    .min_step   ((state_reg == S_MIN1) || (state_reg == S_MASK)),
    .min_above  (state_reg == S_MASK),
    .min_value  (all_min),
    .mask       (state_reg == S_MASK),
    .window_end (window_end_reg),
    .take       (next_take),
    .next_any   (next_any),
    .next_col   (next_col)
  );

  // Read ports and pushes
  always @* begin
    colptr_re     = 1'b0;
    colptr_raddr  = init_colptr_raddr;
    rowidx_re     = 1'b0;
    rowidx_raddr  = rowidx_beat(slot_reg, rowidx_off[5:0], cursor_next);
    coef_re       = 1'b0;
    coef_raddr    = half_beat(slot_reg, 1'b0, coef_off[5:0], cursor_next);
    self_re       = 1'b0;
    self_raddr    = init_self_raddr;
    col_re        = 1'b0;
    col_raddr     = next_col;
    col_we        = 1'b0;
    col_waddr     = init_col_waddr;
    col_wdata     = init_col_wdata;
    edge_push       = 1'b0;
    edge_push_count = held_count_reg;
    edge_push_items = held_edges_reg;
    dedup_valid     = 1'b0;
    dedup_count     = emit_count;
    dedup_rows      = emit_rows;
    dedup_close     = 1'b0;
    dedup_marker    = 1'b0;
    release_push      = 1'b0;
    sorted_re         = 1'b0;
    sorted_raddr      = cursor_next[11:0];

    case (state_reg)
      S_HUB: begin
        rowidx_re    = 1'b1;
        rowidx_raddr = rowidx_beat(slot_reg, rowidx_off[5:0], num_e - 13'd1);
      end
      S_INIT: begin
        colptr_re    = init_colptr_re;
        rowidx_re    = init_rowidx_re;
        rowidx_raddr = init_rowidx_raddr;
        self_re      = init_self_re;
        col_we       = init_col_we;
        coef_re      = init_coef_re;
        coef_raddr   = init_coef_raddr;
      end
      S_FIRST: begin
        col_re = next_any;
      end
      S_SORT: begin
        rowidx_re    = sort_rd_re;
        rowidx_raddr = sort_rd_raddr;
        col_we       = sort_col_we;
        col_waddr    = sort_col_waddr;
        col_wdata    = sort_col_wdata;
      end
      S_EDGE: begin
        if (emit_any) begin
          edge_push      = held_edge_valid_reg;
          dedup_valid    = 1'b1;
          if ((real_count != 3'd0) && (cursor_next != cursor_end_reg)) begin
            rowidx_re = 1'b1;
            coef_re   = 1'b1;
            sorted_re = sampled;
          end
          if (run_done) begin
            col_we    = 1'b1;
            col_waddr = col_reg;
            col_wdata = {stop_coef, selfcoef_reg, 1'b1, self_left, stop_row, cursor_end_reg, cursor_next};
            rowidx_re = 1'b0;
            coef_re   = 1'b0;
          end
          if (fast_close) begin
            edge_push         = 1'b1;
            edge_push_count   = emit_count;
            edge_push_items   = emit_final;
            dedup_close       = 1'b1;
            release_push      = 1'b1;
          end
        end else if (!killed && !self_ok && !real_ok && !(have_real && !row_in_range)) begin
          col_we    = 1'b1;
          col_waddr = col_reg;
          col_wdata = {coef_word, selfcoef_reg, !run_first_reg || started_reg, self_pend_reg, row_value[23:0], cursor_end_reg, cursor_reg};
          if (run_switch) begin
            edge_push       = held_edge_valid_reg;
            edge_push_items = closed_edges;
            dedup_valid  = 1'b1;
            dedup_count  = 3'd1;
            dedup_rows   = {{((LANES-1)*24){1'b0}}, next_src};
            rowidx_re    = (next_cursor != column_end);
            rowidx_raddr = rowidx_beat(slot_reg, rowidx_off[5:0], next_cursor);
            coef_re      = (next_cursor != column_end);
            coef_raddr   = half_beat(slot_reg, 1'b0, coef_off[5:0], next_cursor);
            col_re       = next_any;
          end
        end
      end
      S_WEND: begin
        edge_push      = wend_ready;
        edge_push_items[held_last * ITEM_W] = 1'b1;
        dedup_valid    = wend_ready;
        dedup_count    = 3'd0;
        dedup_close    = 1'b1;
        release_push   = wend_ready;
      end
      S_MARK: begin
        dedup_valid  = out_ready;
        dedup_count  = 3'd0;
        dedup_marker = 1'b1;
      end
      S_ABORT: begin
        if (held_edge_valid_reg) begin
          edge_push      = group_ready;
          edge_push_items[held_last * ITEM_W + 3] = 1'b1;
          edge_push_items[held_last * ITEM_W]     = 1'b1;
          dedup_valid    = group_ready;
          dedup_count    = 3'd0;
          dedup_close    = 1'b1;
          release_push   = group_ready;
        end else begin
          dedup_valid  = out_ready;
          dedup_count  = 3'd0;
          dedup_marker = 1'b1;
        end
      end
      default: begin
      end
    endcase

    // Read the entered column at its cursor and the state of the one after it
    if (enter_column) begin
      sorted_re    = sampled && (column_cursor != column_end);
      sorted_raddr = column_cursor[11:0];
      rowidx_re    = (column_cursor != column_end);
      rowidx_raddr = rowidx_beat(slot_reg, rowidx_off[5:0], column_cursor);
      coef_re      = (column_cursor != column_end);
      coef_raddr   = half_beat(slot_reg, 1'b0, coef_off[5:0], column_cursor);
      col_re       = next_any;
    end

  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= S_IDLE;
      held_edge_valid_reg  <= 1'b0;
      mask_pipe_reg   <= 2'b00;
      fault_valid_reg <= 1'b0;
      self_done_reg   <= {`BW_NCTX{1'b0}};
    end else begin
      fault_valid_reg <= 1'b0;
      self_done_reg   <= self_done_reg & ~ctx_kill;


      mask_pipe_reg <= {mask_pipe_reg[0], state_reg == S_MASK};

      // Track the smallest new head of the window's columns
      if (head_we && (state_reg == S_EDGE) && (head_wdata < window_min_reg)) begin
        window_min_reg <= head_wdata;
      end


      case (state_reg)
        S_IDLE: begin
          if (s_start_valid && s_start_ready) begin
            slot_reg  <= s_start_slot;
            entry_reg <= s_start_entry;
            info_reg  <= s_start_info;
            state_reg <= s_start_info[`BW_D_SAMPLED] ? S_SORT :
                         s_start_info[`BW_WUI_HUB] ? S_HUB : S_INIT;
            hub_self_reg <= 1'b0;
          end
        end

        // Place the self edge of a hub in the first piece that reaches its row
        S_HUB: begin
          rowidx_lane_reg <= rowidx_off[5:2] + num_e[3:0] - 4'd1;
          state_reg       <= S_HUB2;
        end
        S_HUB2: begin
          hub_self_reg <= self_loop && (info_reg[`BW_WUI_HUB_FIRST] || !self_done_reg[ctx]) &&
                          ((num_e == 13'd0) || info_reg[`BW_WUI_HUB_LAST] ||
                           ({8'd0, first_v} <= rowidx_word));
          self_done_reg[ctx] <= (self_done_reg[ctx] && !info_reg[`BW_WUI_HUB_FIRST]) ||
                                (self_loop && ((num_e == 13'd0) || info_reg[`BW_WUI_HUB_LAST] ||
                                               ({8'd0, first_v} <= rowidx_word)));
          state_reg <= S_INIT;
        end

        S_INIT: begin
          if (init_fault) begin
            fault_valid_reg <= 1'b1;
            fault_code_reg  <= init_fault_code;
            fault_addr_reg  <= graph_bus + {16'd0, init_fault_offset};
            state_reg       <= S_FAULT;
          end else if (init_done) begin
            state_reg <= S_MIN1;
          end
        end

        // Report a filled slot at or above nv, else start the windows
        S_SORT: begin
          if (sort_fault) begin
            fault_valid_reg <= 1'b1;
            fault_code_reg  <= `BW_FAULT_ROW_RANGE;
            fault_addr_reg  <= graph_bus + {16'd0, rowidx_off + {17'd0, sort_fault_index, 2'b00}};
            state_reg       <= S_FAULT;
          end else if (sort_done) begin
            state_reg <= S_MIN1;
          end
        end

        S_MIN1: begin
          state_reg <= S_MIN2;
        end
        S_MIN2: begin
          state_reg <= S_MIN3;
        end
        S_MIN3: begin
          state_reg <= S_MIN4;
        end

        // Start the next window at the smallest unconsumed row
        S_MIN4: begin
          if (all_min == NONE) begin
            state_reg <= S_MARK;
          end else begin
            window_start_reg <= all_min;
            window_end_reg   <= all_min + {13'd0, height} - 25'd1;
            state_reg        <= S_MASK;
          end
        end

        // Mark the columns with a term in the window
        S_MASK: begin
          window_min_reg <= NONE;
          state_reg      <= S_FIRST;
        end
        S_FIRST: begin
          if (next_any) begin
            next_col_reg          <= next_col;
            state_reg            <= S_COL;
          end else begin
            state_reg <= S_WEND;
          end
        end

        S_COL: begin
          state_reg <= S_EDGE;
        end

        S_EDGE: begin
          if (have_real && !row_in_range && (real_ok || !self_ok)) begin
            fault_valid_reg <= 1'b1;
            fault_code_reg  <= `BW_FAULT_ROW_RANGE;
            fault_addr_reg  <= graph_bus + {16'd0, rowidx_off + {17'd0, cursor_reg, 2'b00}};
            state_reg       <= S_FAULT;
          end else if (!self_ok && real_ok && order_bad) begin
            fault_valid_reg <= 1'b1;
            fault_code_reg  <= `BW_FAULT_ROW_ORDER;
            fault_addr_reg  <= graph_bus + {16'd0, rowidx_off + {17'd0, cursor_reg, 2'b00}};
            state_reg       <= S_FAULT;
          end else if (self_ok || real_ok) begin
            if (can_emit && !killed) begin
              held_edge_valid_reg <= 1'b1;
              held_edges_reg      <= emit_closed;
              held_count_reg      <= emit_count;
              run_first_reg  <= 1'b0;
              started_reg    <= 1'b1;
              if (self_taken) begin
                self_pend_reg <= 1'b0;
              end
              if (real_count != 3'd0) begin
                cursor_reg         <= cursor_next;
                have_prev_reg   <= 1'b1;
                prev_row_reg    <= emit_last_row;
                rowidx_lane_reg <= rowidx_off[5:2] + cursor_next[3:0];
                coef_lane_reg   <= coef_off[5:1] + cursor_next[4:0];
              end

              // Close the window after the last marked column
              if (run_done && !next_valid_reg) begin
                state_reg <= S_WEND;
              end

              // Close a window of one group at once and open the next
              if (fast_close) begin
                held_edge_valid_reg <= 1'b0;
                if (close_start == NONE) begin
                  state_reg <= S_MARK;
                end else begin
                  window_start_reg <= close_start;
                  window_end_reg   <= close_start + {13'd0, height} - 25'd1;
                  state_reg        <= S_MASK;
                end
              end
            end
          end else begin
            if (!run_first_reg) begin
              held_edges_reg[held_last * ITEM_W + 3] <= 1'b1;
              held_edges_reg[held_last * ITEM_W + 1] <= !have_real && !self_pend_reg;
            end
            if (run_switch) begin
              held_edge_valid_reg <= 1'b1;
              held_edges_reg      <= {{((LANES-1)*ITEM_W){1'b0}}, next_item};
              held_count_reg      <= 3'd1;
              col_reg         <= next_col_reg;
              cursor_reg      <= next_cursor;
              cursor_end_reg  <= column_end;
              self_pend_reg   <= column_self && !next_self_ok;
              started_reg     <= 1'b1;
              selfcoef_reg    <= column_selfcoef;
              run_first_reg   <= 1'b0;
              have_prev_reg   <= !next_self_ok;
              prev_row_reg    <= {8'd0, column_head};
              rowidx_lane_reg <= rowidx_off[5:2] + next_cursor[3:0];
              coef_lane_reg   <= coef_off[5:1] + next_cursor[4:0];
              next_valid_reg  <= next_any;
              if (next_any) begin
                next_col_reg <= next_col;
              end
            end else if (!next_valid_reg) begin
              state_reg <= S_WEND;
            end
          end
        end

        // Close the window and open the next one at the smaller of the two minima
        S_WEND: begin
          if (wend_ready) begin
            held_edge_valid_reg <= 1'b0;
            if (next_start == NONE) begin
              state_reg <= S_MARK;
            end else begin
              window_start_reg <= next_start;
              window_end_reg   <= next_start + {13'd0, height} - 25'd1;
              state_reg        <= S_MASK;
            end
          end
        end

        S_MARK: begin
          if (out_ready) begin
            state_reg <= S_IDLE;
          end
        end

        S_FAULT: begin
          if (killed) begin
            state_reg <= S_ABORT;
          end
        end

        // Close the open window on both streams, then queue a marker for the info
        S_ABORT: begin
          if (held_edge_valid_reg) begin
            if (group_ready) begin
              held_edge_valid_reg <= 1'b0;
            end
          end else if (out_ready) begin
            state_reg <= S_IDLE;
          end
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase

      // Enter the prefetched column from its state and prefetch the one after it
      if (enter_column) begin
        col_reg         <= next_col_reg;
        cursor_reg      <= column_cursor;
        cursor_end_reg  <= column_end;
        self_pend_reg   <= column_self;
        started_reg     <= column_started;
        selfcoef_reg    <= column_selfcoef;
        run_first_reg   <= 1'b1;
        have_prev_reg   <= 1'b0;
        rowidx_lane_reg <= rowidx_off[5:2] + column_cursor[3:0];
        coef_lane_reg   <= coef_off[5:1] + column_cursor[4:0];
        next_valid_reg  <= next_any;
        if (next_any) begin
          next_col_reg <= next_col;
        end
      end

      // Drop the work unit of a killed context wherever it stands
      if (killed && (state_reg != S_IDLE) && (state_reg != S_MARK) && (state_reg != S_ABORT)) begin
        state_reg <= S_ABORT;
      end
    end
  end

  // Contexts with work here or in the output queues
  reg [`BW_NCTX-1:0] busy_next;
  always @* begin
    busy_next = {`BW_NCTX{1'b0}};
    if (state_reg != S_IDLE) begin
      busy_next[ctx] = 1'b1;
    end
    busy_next = busy_next | dedup_busy;
  end

  assign busy = busy_next;

endmodule
