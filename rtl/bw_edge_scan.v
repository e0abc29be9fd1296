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
    input  wire [`BW_EDGE_SLOT_W-1:0]             s_start_slot,
    input  wire [`BW_WUI_W-1:0]                   s_start_info,
    output wire                                   s_start_own,
    input  wire                                   rows_turn,
    output wire                                   done,
    output wire [`BW_EDGE_SLOT_W-1:0]             done_slot,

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
  localparam S_FLAT  = 5'd17;


  reg [4:0]           state_reg;
  reg [`BW_EDGE_SLOT_W-1:0] slot_reg;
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
  wire [`BW_OFF_W-1:0] colptr_off = {{(`BW_OFF_W - `BW_PTR_W) {1'b0}}, info_reg[`BW_D_COLPTR]} +
                                    {{(`BW_OFF_W - 26) {1'b0}}, first_v, 2'b00};
  wire                 sampled    = info_reg[`BW_D_SAMPLED];
  wire [7:0]           samples    = info_reg[`BW_D_SAMPLES];
  wire [`BW_OFF_W-1:0] rowidx_off = {{(`BW_OFF_W - `BW_PTR_W) {1'b0}},
                                     (sampled ? info_reg[`BW_D_COEF] : info_reg[`BW_D_ROWIDX])} +
                                    {{(`BW_OFF_W - 34) {1'b0}}, first_e, 2'b00};
  wire [31:0]          coef_off   = info_reg[`BW_D_COEF] + {first_e[30:0], 1'b0};
  wire [31:0]          self_off   = info_reg[`BW_D_SELFCOEF] + {7'd0, first_v, 1'b0};
  wire                 coef_on    = (agg == `BW_AGG_SUM_COEF);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [`BW_GRAN_W-1:0] graph_base = cfg_win_base[(ctx * `BW_NWIN + 0) * `BW_GRAN_W +: `BW_GRAN_W];
  wire [`BW_ADDR_W-1:0] graph_bus  = {graph_base, 6'd0};

  `include "bw_edge_height.vh"

  wire [11:0] height = window_height(info_reg[`BW_D_FMT], info_reg[`BW_D_FLEN_IN]);

  // Every row of a work unit lies in one window when nv is at most the height, so whole columns
  // stream in storage order
  wire start_flat = single_window(s_start_info);

  // Scan registers
  reg        hub_self_reg;
  reg        rows_own_reg;
  reg [`BW_NCTX-1:0] self_done_reg;

  // The dedup bitmap needs only the low bits of the window start
  /* verilator lint_off UNUSEDSIGNAL */
  reg [24:0] window_start_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [24:0] window_end_reg;
  reg [24:0] window_min_reg;
  reg [1:0]  mask_pipe_reg;

  reg                   fault_valid_reg;
  reg [`BW_FAULT_W-1:0] fault_code_reg;
  reg [`BW_ADDR_W-1:0]  fault_addr_reg;

  // Deduplication stage
  wire              dedup_valid;
  wire [2:0]        dedup_count;
  wire [LANES*24-1:0] dedup_rows;
  wire              dedup_close;
  wire              dedup_marker;
  wire [`BW_NCTX-1:0] dedup_busy;
  wire              close_ready;
  reg  [3:0]        entry_reg;

  // Let a unit of the row pass emit its edges and marker without row-queue space, because the scan
  // writes no row for it. The row pass can fill the queue with a younger unit's rows, which
  // bw_gather holds at a geometry change until this unit's window has retired.
  wire row_out_ready = release_ready && row_space && close_ready;
  wire out_ready     = rows_own_reg || row_out_ready;
  wire group_ready   = out_ready;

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

  // A single-window unit gets its rows from the row pass, so the scan makes only its edges and may
  // take it at once. Other units wait for their turn in the row queue.
  assign s_start_own   = start_flat;
  assign s_start_ready = rst_n && (state_reg == S_IDLE) && (start_flat || (out_start_ready && rows_turn));
  assign region_done   = (state_reg == S_MARK) && out_ready;
  assign entry         = entry_reg;
  assign done_slot     = slot_reg;

  assign fault_valid = fault_valid_reg;
  assign fault_ctx   = ctx;
  assign fault_code  = fault_code_reg;
  assign fault_addr  = fault_addr_reg;

  // Take the kill one cycle late, because it comes from another unit late in the cycle and the
  // scan's response to it reaches the window registers. The work unit is dropped one cycle
  // later, and the edges of that cycle are dropped at the edge queue by the kill itself.
  reg [`BW_NCTX-1:0] kill_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      kill_reg <= {`BW_NCTX{1'b0}};
    end else begin
      kill_reg <= ctx_kill;
    end
  end

  wire killed = kill_reg[ctx];

  wire can_emit = rows_own_reg || (row_space && close_ready);
  wire [15:0] fixed_self_coef = (agg == `BW_AGG_SUM) ? info_reg[`BW_D_SELF_WEIGHT] : 16'd0;

  // Passes that start a work unit: column pass, sort of sampled columns and single-window pass
  wire                   pass_reads;
  wire                   pass_colptr_re;
  wire [11:0]            pass_colptr_raddr;
  wire                   pass_rowidx_re;
  wire [11:0]            pass_rowidx_raddr;
  wire                   pass_coef_re;
  wire [11:0]            pass_coef_raddr;
  wire                   pass_self_re;
  wire [11:0]            pass_self_raddr;
  wire                   sorted_re;
  wire [11:0]            sorted_raddr;
  wire [31:0]            sorted_rdata;
  wire                   pass_col_we;
  wire [9:0]             pass_col_waddr;
  wire [83:0]            pass_col_wdata;
  wire                   pass_head_we;
  wire [9:0]             pass_head_waddr;
  wire [24:0]            pass_head_wdata;
  wire                   flat_edge_push;
  wire [2:0]             flat_edge_push_count;
  wire [LANES*57-1:0]    flat_edge_push_items;
  wire                   flat_dedup_valid;
  wire [2:0]             flat_dedup_count;
  wire [LANES*24-1:0]    flat_dedup_rows;
  wire                   flat_dedup_close;
  wire                   flat_release_push;
  wire                   flat_held_valid;
  wire                   pass_fault;
  wire [`BW_FAULT_W-1:0] pass_fault_code;
  wire [`BW_OFF_W-1:0]   pass_fault_offset;
  wire                   pass_done;

  bw_edge_start u_start (
    .clk                  (clk),
    .rst_n                (rst_n),
    .start                (s_start_valid && s_start_ready),
    .start_flat           (start_flat),
    .in_init              (state_reg == S_INIT),
    .in_sort              (state_reg == S_SORT),
    .in_flat              (state_reg == S_FLAT),
    .in_abort             (state_reg == S_ABORT),
    .killed               (killed),
    .can_emit             (can_emit),
    .group_ready          (group_ready),
    .slot                 (slot_reg),
    .hub                  (hub),
    .self_loop            (self_loop),
    .column_self          (self_loop && (!hub || hub_self_reg)),
    .colptr_off           (colptr_off),
    .rowidx_off           (rowidx_off),
    .coef_low             (coef_off[5:0]),
    .self_low             (self_off[5:0]),
    .first_e              (first_e),
    .end_e                (end_e),
    .num_e                (num_e),
    .num_v                (num_v),
    .first_v              (first_v),
    .nv                   (nv),
    .iv_base              (iv_base[9:0]),
    .coef_on              (coef_on),
    .fixed_self_coef      (fixed_self_coef),
    .samples              (samples),
    .reads                (pass_reads),
    .colptr_re            (pass_colptr_re),
    .colptr_raddr         (pass_colptr_raddr),
    .colptr_rdata         (colptr_rdata),
    .rowidx_re            (pass_rowidx_re),
    .rowidx_raddr         (pass_rowidx_raddr),
    .rowidx_rdata         (rowidx_rdata),
    .rowidx_next_rdata    (rowidx_next_rdata),
    .coef_re              (pass_coef_re),
    .coef_raddr           (pass_coef_raddr),
    .coef_rdata           (coef_rdata),
    .coef_next_rdata      (coef_next_rdata),
    .self_re              (pass_self_re),
    .self_raddr           (pass_self_raddr),
    .self_rdata           (self_rdata),
    .sorted_re            (sorted_re),
    .sorted_raddr         (sorted_raddr),
    .sorted_rdata         (sorted_rdata),
    .col_we               (pass_col_we),
    .col_waddr            (pass_col_waddr),
    .col_wdata            (pass_col_wdata),
    .head_we              (pass_head_we),
    .head_waddr           (pass_head_waddr),
    .head_wdata           (pass_head_wdata),
    .flat_edge_push       (flat_edge_push),
    .flat_edge_push_count (flat_edge_push_count),
    .flat_edge_push_items (flat_edge_push_items),
    .flat_dedup_valid     (flat_dedup_valid),
    .flat_dedup_count     (flat_dedup_count),
    .flat_dedup_rows      (flat_dedup_rows),
    .flat_dedup_close     (flat_dedup_close),
    .flat_release_push    (flat_release_push),
    .flat_held_valid      (flat_held_valid),
    .fault                (pass_fault),
    .fault_code           (pass_fault_code),
    .fault_offset         (pass_fault_offset),
    .done                 (pass_done)
  );

  // Column being streamed
  wire                    run_rowidx_re;
  wire [11:0]             run_rowidx_raddr;
  wire [31:0]             rowidx_word;
  wire                    run_coef_re;
  wire [11:0]             run_coef_raddr;
  wire                    next_any;
  wire [9:0]              next_col;
  wire                    next_take;
  wire                    run_head_we;
  wire [9:0]              run_head_waddr;
  wire [24:0]             run_head_wdata;
  wire                    run_edge_push;
  wire [2:0]              run_edge_push_count;
  wire [LANES*57-1:0]     run_edge_push_items;
  wire                    run_dedup_valid;
  wire [2:0]              run_dedup_count;
  wire [LANES*24-1:0]     run_dedup_rows;
  wire                    run_dedup_close;
  wire                    run_release_push;
  wire                    range_fault;
  wire                    order_fault;
  wire                    emitting;
  wire                    run_done;
  wire                    run_switch;
  wire                    fast_close;
  wire                    end_close;
  wire                    next_valid;
  wire                    held_valid;
  wire [24:0]             done_head;
  wire [12:0]             cursor;

  bw_edge_run u_run (
    .clk                 (clk),
    .rst_n               (rst_n),
    .in_hub              (state_reg == S_HUB),
    .in_first            (state_reg == S_FIRST),
    .in_col              (state_reg == S_COL),
    .in_edge             (state_reg == S_EDGE),
    .in_wend             (state_reg == S_WEND),
    .in_abort            (state_reg == S_ABORT),
    .killed              (killed),
    .can_emit            (can_emit),
    .wend_ready          (wend_ready),
    .group_ready         (group_ready),
    .release_ready       (release_ready),
    .close_ready         (close_ready),
    .slot                (slot_reg),
    .rowidx_low          (rowidx_off[5:0]),
    .coef_low            (coef_off[5:0]),
    .hub_index           (num_e - 13'd1),
    .first_v             (first_v),
    .iv_base             (iv_base[9:0]),
    .nv                  (nv),
    .sampled             (sampled),
    .coef_on             (coef_on),
    .fixed_self_coef     (fixed_self_coef),
    .window_end          (window_end_reg),
    .rowidx_re           (run_rowidx_re),
    .rowidx_raddr        (run_rowidx_raddr),
    .rowidx_rdata        (rowidx_rdata),
    .rowidx_next_rdata   (rowidx_next_rdata),
    .rowidx_word         (rowidx_word),
    .coef_re             (run_coef_re),
    .coef_raddr          (run_coef_raddr),
    .coef_rdata          (coef_rdata),
    .coef_next_rdata     (coef_next_rdata),
    .sorted_re           (sorted_re),
    .sorted_raddr        (sorted_raddr),
    .sorted_rdata        (sorted_rdata),
    .pass_col_we         (pass_col_we),
    .pass_col_waddr      (pass_col_waddr),
    .pass_col_wdata      (pass_col_wdata),
    .next_any            (next_any),
    .next_col            (next_col),
    .next_take           (next_take),
    .head_we             (run_head_we),
    .head_waddr          (run_head_waddr),
    .head_wdata          (run_head_wdata),
    .edge_push           (run_edge_push),
    .edge_push_count     (run_edge_push_count),
    .edge_push_items     (run_edge_push_items),
    .dedup_valid         (run_dedup_valid),
    .dedup_count         (run_dedup_count),
    .dedup_rows          (run_dedup_rows),
    .dedup_close         (run_dedup_close),
    .release_push        (run_release_push),
    .range_fault         (range_fault),
    .order_fault         (order_fault),
    .emitting            (emitting),
    .run_done            (run_done),
    .run_switch          (run_switch),
    .fast_close          (fast_close),
    .end_close           (end_close),
    .next_valid          (next_valid),
    .held_valid          (held_valid),
    .done_head           (done_head),
    .cursor              (cursor)
  );

  // The pass drives the pushes in its state and while it closes the window of a killed unit
  wire use_flat = (state_reg == S_FLAT) || ((state_reg == S_ABORT) && flat_held_valid);
  wire open_window = held_valid || flat_held_valid;

  // Heads from the column pass, the sort and closed runs
  reg        head_we;
  reg  [9:0] head_waddr;
  reg [24:0] head_wdata;
  always @* begin
    head_we    = run_head_we;
    head_waddr = run_head_waddr;
    head_wdata = run_head_wdata;
    if ((state_reg == S_INIT) || (state_reg == S_SORT)) begin
      head_we    = pass_head_we;
      head_waddr = pass_head_waddr;
      head_wdata = pass_head_wdata;
    end
  end

  wire [24:0] all_min;
  wire [24:0] next_start = (window_min_reg < all_min) ? window_min_reg : all_min;

  // A window closed in the cycle of its last run opens the next at the smaller start
  wire [24:0] close_head  = fast_close ? done_head : run_head_wdata;
  wire [24:0] close_start = (close_head < next_start) ? close_head : next_start;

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

  assign done = ((state_reg == S_MARK) || ((state_reg == S_ABORT) && !open_window)) && out_ready;

  // Read ports and pushes of the states before and after the runs
  assign dedup_valid  = !rows_own_reg && ((use_flat ? flat_dedup_valid : run_dedup_valid) || (dedup_marker && out_ready));
  assign dedup_count  = dedup_marker ? 3'd0 : use_flat ? flat_dedup_count : run_dedup_count;
  assign dedup_rows   = use_flat ? flat_dedup_rows : run_dedup_rows;
  assign dedup_close  = use_flat ? flat_dedup_close : run_dedup_close;
  assign dedup_marker = (state_reg == S_MARK) || ((state_reg == S_ABORT) && !open_window);

  always @* begin
    colptr_re       = pass_colptr_re;
    colptr_raddr    = pass_colptr_raddr;
    self_re         = pass_self_re;
    self_raddr      = pass_self_raddr;
    rowidx_re       = pass_reads ? pass_rowidx_re : run_rowidx_re;
    rowidx_raddr    = pass_reads ? pass_rowidx_raddr : run_rowidx_raddr;
    coef_re         = pass_reads ? pass_coef_re : run_coef_re;
    coef_raddr      = pass_reads ? pass_coef_raddr : run_coef_raddr;
    edge_push       = run_edge_push;
    edge_push_count = run_edge_push_count;
    edge_push_items = run_edge_push_items;
    release_push    = run_release_push;

    if (use_flat) begin
      edge_push       = flat_edge_push;
      edge_push_count = flat_edge_push_count;
      edge_push_items = flat_edge_push_items;
      release_push    = flat_release_push;
    end
    if (rows_own_reg) begin
      release_push = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= S_IDLE;
      rows_own_reg    <= 1'b0;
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
            rows_own_reg <= start_flat;
            state_reg <= s_start_info[`BW_D_SAMPLED] ? S_SORT :
                         s_start_info[`BW_WUI_HUB] ? S_HUB :
                         start_flat ? S_FLAT : S_INIT;
            window_start_reg <= 25'd0;
            hub_self_reg <= 1'b0;
          end
        end

        // Place the self edge of a hub in the first piece that reaches its row
        S_HUB: begin
          state_reg <= S_HUB2;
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

        // Report a fault of the column pass, the sort or the single-window pass, else go on to the
        // windows, or to the marker after a single window
        S_INIT, S_SORT, S_FLAT: begin
          if (pass_fault) begin
            fault_valid_reg <= 1'b1;
            fault_code_reg  <= pass_fault_code;
            fault_addr_reg  <= graph_bus + {{(`BW_ADDR_W - `BW_OFF_W) {1'b0}}, pass_fault_offset};
            state_reg       <= S_FAULT;
          end else if (pass_done) begin
            state_reg <= (state_reg == S_FLAT) ? S_MARK : S_MIN1;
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
            state_reg <= S_COL;
          end else begin
            state_reg <= S_WEND;
          end
        end

        S_COL: begin
          state_reg <= S_EDGE;
        end

        S_EDGE: begin
          if (range_fault) begin
            fault_valid_reg <= 1'b1;
            fault_code_reg  <= `BW_FAULT_ROW_RANGE;
            fault_addr_reg  <= graph_bus + {{(`BW_ADDR_W - `BW_OFF_W) {1'b0}},
                                            rowidx_off + {{(`BW_OFF_W - 15) {1'b0}}, cursor, 2'b00}};
            state_reg       <= S_FAULT;
          end else if (order_fault) begin
            fault_valid_reg <= 1'b1;
            fault_code_reg  <= `BW_FAULT_ROW_ORDER;
            fault_addr_reg  <= graph_bus + {{(`BW_ADDR_W - `BW_OFF_W) {1'b0}},
                                            rowidx_off + {{(`BW_OFF_W - 15) {1'b0}}, cursor, 2'b00}};
            state_reg       <= S_FAULT;
          end else if (fast_close || end_close) begin
            // Close the window in the cycle of its last run and open the next
            if (close_start == NONE) begin
              state_reg <= S_MARK;
            end else begin
              window_start_reg <= close_start;
              window_end_reg   <= close_start + {13'd0, height} - 25'd1;
              state_reg        <= S_MASK;
            end
          end else if (emitting) begin
            // Close the window after the last marked column
            if (can_emit && !killed && run_done && !next_valid) begin
              state_reg <= S_WEND;
            end
          end else if (!run_switch && !next_valid) begin
            state_reg <= S_WEND;
          end
        end

        // Close the window and open the next one at the smaller of the two minima
        S_WEND: begin
          if (wend_ready) begin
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
          if (!open_window && out_ready) begin
            state_reg <= S_IDLE;
          end
        end

        default: begin
          state_reg <= S_IDLE;
        end
      endcase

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
