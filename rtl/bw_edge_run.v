// Edge run stage
`include "bw_defs.vh"

module bw_edge_run (
    input  wire                          clk,
    input  wire                          rst_n,

    // Scan state and output room
    input  wire                          in_hub,
    input  wire                          in_first,
    input  wire                          in_col,
    input  wire                          in_edge,
    input  wire                          in_wend,
    input  wire                          in_abort,
    input  wire                          killed,
    input  wire                          can_emit,
    input  wire                          wend_ready,
    input  wire                          group_ready,
    input  wire                          release_ready,
    input  wire                          close_ready,

    // Work unit and window
    input  wire [`BW_EDGE_SLOT_W-1:0]    slot,
    input  wire [5:0]                    rowidx_low,
    input  wire [5:0]                    coef_low,
    input  wire [12:0]                   hub_index,
    input  wire [23:0]                   first_v,
    input  wire [9:0]                    iv_base,
    input  wire [23:0]                   nv,
    input  wire                          sampled,
    input  wire                          coef_on,
    input  wire [15:0]                   fixed_self_coef,
    input  wire [24:0]                   window_end,

    // Slot region reads
    output reg                           rowidx_re,
    output reg  [11:0]                   rowidx_raddr,
    input  wire [`BW_DATA_W-1:0]         rowidx_rdata,
    input  wire [`BW_DATA_W-1:0]         rowidx_next_rdata,
    output wire [31:0]                   rowidx_word,
    output reg                           coef_re,
    output reg  [11:0]                   coef_raddr,
    input  wire [`BW_DATA_W-1:0]         coef_rdata,
    input  wire [`BW_DATA_W-1:0]         coef_next_rdata,
    output reg                           sorted_re,
    output reg  [11:0]                   sorted_raddr,
    input  wire [31:0]                   sorted_rdata,

    // Column state writes of the column pass and the sort
    input  wire                          pass_col_we,
    input  wire [9:0]                    pass_col_waddr,
    input  wire [83:0]                   pass_col_wdata,

    // Marked columns
    input  wire                          next_any,
    input  wire [9:0]                    next_col,
    output wire                          next_take,

    // Head written back when a run closes
    output reg                           head_we,
    output wire [9:0]                    head_waddr,
    output reg  [24:0]                   head_wdata,

    // Edges and rows of the run
    output reg                           edge_push,
    output reg  [2:0]                    edge_push_count,
    output reg  [`BW_EDGE_LANES*57-1:0]  edge_push_items,
    output reg                           dedup_valid,
    output reg  [2:0]                    dedup_count,
    output reg  [`BW_EDGE_LANES*24-1:0]  dedup_rows,
    output reg                           dedup_close,
    output reg                           release_push,

    // Run status for the scan states
    output wire                          range_fault,
    output wire                          order_fault,
    output wire                          emitting,
    output wire                          run_done,
    output wire                          run_switch,
    output wire                          fast_close,
    output wire                          end_close,
    output wire                          next_valid,
    output wire                          held_valid,
    output wire [24:0]                   done_head,
    output wire [12:0]                   cursor
);

  localparam ROWIDX_BEATS = `BW_EDGE_ROWIDX_BEATS;
  localparam COEF_BEATS   = `BW_EDGE_COEF_BEATS;

  localparam ITEM_W     = 57;
  localparam LANES      = `BW_EDGE_LANES;
  localparam [24:0] NONE = 25'h1FF_FFFF;

  // The low bits of an element's position select its lane
  /* verilator lint_off UNUSEDSIGNAL */
  `include "bw_edge_beat.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  wire [11:0] rowidx_base = slot * ROWIDX_BEATS;
  wire [11:0] coef_base   = slot * COEF_BEATS;

  // Column being streamed and the next marked one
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
  // Position of the cursor in the two beats at the RAM outputs. A run reads the pairs at the
  // cursor's beat in every cycle, so that the read address never waits for the read data.
  reg [4:0]  rowidx_lane_reg;
  reg [5:0]  coef_lane_reg;

  reg                    held_edge_valid_reg;
  reg [LANES*ITEM_W-1:0] held_edges_reg;
  reg [2:0]              held_count_reg;

  wire [1:0] held_last = held_count_reg[1:0] - 2'd1;

  assign rowidx_word = rowidx_lane_reg[4] ? rowidx_next_rdata[rowidx_lane_reg[3:0] * 32 +: 32] :
                                            rowidx_rdata[rowidx_lane_reg[3:0] * 32 +: 32];
  wire [15:0] coef_word = coef_lane_reg[5] ? coef_next_rdata[coef_lane_reg[4:0] * 16 +: 16] :
                                            coef_rdata[coef_lane_reg[4:0] * 16 +: 16];

  assign next_valid = next_valid_reg;
  assign held_valid = held_edge_valid_reg;
  assign cursor     = cursor_reg;
  assign head_waddr = col_reg;

  // Current column and edge
  wire [23:0] col_vertex   = first_v + {14'd0, col_reg};
  wire [24:0] col_vertex25 = {1'b0, col_vertex};
  wire        have_real    = (cursor_reg != cursor_end_reg);
  wire [31:0] row_value    = sampled ? sorted_rdata : rowidx_word;
  wire        row_in_range = (row_value < {8'd0, nv});
  wire        real_ok      = have_real && (row_value <= {7'd0, window_end});
  wire        self_ok      = self_pend_reg && (col_vertex25 <= window_end) &&
                             (!real_ok || ({8'd0, col_vertex} <= row_value));
  wire        order_bad    = have_prev_reg && (row_value < prev_row_reg);

  wire [15:0] self_coef     = coef_on ? selfcoef_reg : fixed_self_coef;
  wire [9:0]  emit_dst      = col_vertex[9:0] - iv_base;
  wire        real_ok_first = real_ok && row_in_range && !order_bad;

  assign range_fault = have_real && !row_in_range && (real_ok || !self_ok);
  assign order_fault = !self_ok && real_ok && order_bad;
  assign emitting    = self_ok || real_ok;

  wire emit_any = in_edge && !killed && can_emit && !range_fault && !order_fault && (self_ok || real_ok_first);

  // Lanes of this cycle from the run and its self edge
  wire [2:0]              emit_count;
  wire [2:0]              real_count;
  wire [31:0]             emit_last_row;
  wire [LANES*ITEM_W-1:0] emit_closed;
  wire [LANES*ITEM_W-1:0] emit_final;
  wire [LANES*24-1:0]     emit_rows;
  wire                    self_taken;
  wire                    self_left;
  wire [23:0]             stop_row;
  wire [15:0]             stop_coef;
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
    .window_end        (window_end),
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

  // Effective head of the column: its next real row, or its vertex while the self edge waits
  wire [24:0] edge_real = have_real ? {1'b0, row_value[23:0]} : NONE;
  wire [24:0] edge_head = (self_pend_reg && (col_vertex25 < edge_real)) ? col_vertex25 : edge_real;

  wire run_end = in_edge && !self_ok && !real_ok && !(have_real && !row_in_range);

  // Column state RAM, written by the column pass, the sort and closed runs
  reg         col_we;
  reg  [9:0]  col_waddr;
  reg  [83:0] col_wdata;
  reg         col_re;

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
    .col_raddr       (next_col),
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
    .iv_base         (iv_base),
    .window_end      (window_end),
    .coef_on         (coef_on),
    .fixed_self_coef (fixed_self_coef),
    .first_real_ok   (next_real_ok),
    .first_self_ok   (next_self_ok),
    .first_src       (next_src),
    .first_cursor    (next_cursor),
    .first_item      (next_item)
  );

  // Send the first term of the prefetched column from its state, in S_COL and when a run ends, but keep
  // the bubble on sampled columns, whose rows come from the sorted RAM
  wire first_ok   = !killed && !sampled && can_emit && (next_self_ok || next_real_ok);
  wire col_switch = in_col && first_ok;
  assign run_switch = run_end && next_valid_reg && first_ok;
  wire take_first = col_switch || run_switch;

  // Enter the next marked column from its state without a term, in S_COL, after a run whose end was
  // visible, or after a run that closed without sending the next column's first term
  wire enter_column = (in_col && !col_switch) || (emit_any && run_done && next_valid_reg) ||
                      (run_end && !killed && !run_switch && next_valid_reg);
  wire [12:0] entry_cursor = take_first ? next_cursor : column_cursor;

  assign next_take = next_any && (in_first || in_col || ((run_end || run_done) && next_valid_reg));

  // A window whose only group closes its last run goes out whole in that cycle
  assign fast_close = run_done && !next_valid_reg && !held_edge_valid_reg && release_ready && close_ready;

  // A window whose last run ends without a term in this cycle closes with the held edges at once
  assign end_close = run_end && !killed && !next_valid_reg && held_edge_valid_reg && wend_ready;

  // Held edges with the flags of the run that ends on the last one
  reg [LANES*ITEM_W-1:0] closed_edges;
  always @* begin
    closed_edges = held_edges_reg;
    if (!run_first_reg) begin
      closed_edges[held_last * ITEM_W + 3] = 1'b1;
      closed_edges[held_last * ITEM_W + 1] = !have_real && !self_pend_reg;
    end
  end

  // Write back the head of a closed run
  always @* begin
    head_we    = 1'b0;
    head_wdata = edge_head;
    if (run_end) begin
      head_we = 1'b1;
    end else if (run_done) begin
      head_we    = 1'b1;
      head_wdata = done_head;
    end
  end

  // Reads and pushes of the run
  always @* begin
    rowidx_re       = 1'b0;
    rowidx_raddr    = element_beat(rowidx_base, rowidx_low, {cursor_reg, 2'b00});
    coef_re         = 1'b0;
    coef_raddr      = element_beat(coef_base, coef_low, {1'b0, cursor_reg, 1'b0});
    sorted_re       = 1'b0;
    sorted_raddr    = cursor_next[11:0];
    col_re          = 1'b0;
    col_we          = pass_col_we;
    col_waddr       = pass_col_waddr;
    col_wdata       = pass_col_wdata;
    edge_push       = 1'b0;
    edge_push_count = held_count_reg;
    edge_push_items = held_edges_reg;
    dedup_valid     = 1'b0;
    dedup_count     = emit_count;
    dedup_rows      = emit_rows;
    dedup_close     = 1'b0;
    release_push    = 1'b0;

    // Read the last row of a hub piece
    if (in_hub) begin
      rowidx_re    = 1'b1;
      rowidx_raddr = element_beat(rowidx_base, rowidx_low, {hub_index, 2'b00});
    end

    if (in_first) begin
      col_re = next_any;
    end

    if (in_edge) begin
      rowidx_re = 1'b1;
      coef_re   = 1'b1;
      if (emit_any) begin
        edge_push   = held_edge_valid_reg;
        dedup_valid = 1'b1;
        if ((real_count != 3'd0) && (cursor_next != cursor_end_reg)) begin
          sorted_re = sampled;
        end
        if (run_done) begin
          col_we    = 1'b1;
          col_waddr = col_reg;
          col_wdata = {stop_coef, selfcoef_reg, 1'b1, self_left, stop_row, cursor_end_reg, cursor_next};
        end
        if (fast_close) begin
          edge_push       = 1'b1;
          edge_push_count = emit_count;
          edge_push_items = emit_final;
          dedup_close     = 1'b1;
          release_push    = 1'b1;
        end
      end else if (run_end && !killed) begin
        col_we    = 1'b1;
        col_waddr = col_reg;
        col_wdata = {coef_word, selfcoef_reg, !run_first_reg || started_reg, self_pend_reg, row_value[23:0],
                     cursor_end_reg, cursor_reg};
        if (run_switch) begin
          edge_push       = held_edge_valid_reg;
          edge_push_items = closed_edges;
        end else if (end_close) begin
          edge_push                           = 1'b1;
          edge_push_items                     = closed_edges;
          edge_push_items[held_last * ITEM_W] = 1'b1;
          dedup_valid                         = 1'b1;
          dedup_count                         = 3'd0;
          dedup_close                         = 1'b1;
          release_push                        = 1'b1;
        end
      end
    end

    // Close the window with the held edges
    if (in_wend) begin
      edge_push                          = wend_ready;
      edge_push_items[held_last * ITEM_W] = 1'b1;
      dedup_valid                        = wend_ready;
      dedup_count                        = 3'd0;
      dedup_close                        = 1'b1;
      release_push                       = wend_ready;
    end

    // Close the open window of a killed work unit
    if (in_abort && held_edge_valid_reg) begin
      edge_push                              = group_ready;
      edge_push_items[held_last * ITEM_W + 3] = 1'b1;
      edge_push_items[held_last * ITEM_W]     = 1'b1;
      dedup_valid                            = group_ready;
      dedup_count                            = 3'd0;
      dedup_close                            = 1'b1;
      release_push                           = group_ready;
    end

    // Send the first term of the entered column
    if (take_first) begin
      dedup_valid = 1'b1;
      dedup_count = 3'd1;
      dedup_rows  = {{((LANES-1)*24){1'b0}}, next_src};
    end

    // Read the entered column at its cursor and the state of the one after it
    if (enter_column || take_first) begin
      sorted_re    = sampled && (entry_cursor != column_end);
      sorted_raddr = entry_cursor[11:0];
      rowidx_re    = (entry_cursor != column_end);
      rowidx_raddr = element_beat(rowidx_base, rowidx_low, {entry_cursor, 2'b00});
      coef_re      = (entry_cursor != column_end);
      coef_raddr   = element_beat(coef_base, coef_low, {1'b0, entry_cursor, 1'b0});
      col_re       = next_any;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_edge_valid_reg <= 1'b0;
    end else begin
      // Take the first marked column of a window
      if (in_first && next_any) begin
        next_col_reg <= next_col;
      end

      if (in_hub) begin
        rowidx_lane_reg <= {1'b0, rowidx_low[5:2] + hub_index[3:0]};
      end

      // Follow the cursor within the beats read at its beat this cycle
      if (in_edge) begin
        rowidx_lane_reg <= {1'b0, rowidx_low[5:2] + cursor_reg[3:0]} + {2'd0, emit_any ? real_count : 3'd0};
        coef_lane_reg   <= {1'b0, coef_low[5:1] + cursor_reg[4:0]} + {3'd0, emit_any ? real_count : 3'd0};
      end

      // Hold the lanes taken this cycle and move the cursor past them
      if (emit_any) begin
        held_edge_valid_reg <= 1'b1;
        held_edges_reg      <= emit_closed;
        held_count_reg      <= emit_count;
        run_first_reg       <= 1'b0;
        started_reg         <= 1'b1;
        if (self_taken) begin
          self_pend_reg <= 1'b0;
        end
        if (real_count != 3'd0) begin
          cursor_reg      <= cursor_next;
          have_prev_reg   <= 1'b1;
          prev_row_reg    <= emit_last_row;
        end
        if (fast_close) begin
          held_edge_valid_reg <= 1'b0;
        end
      end

      // Close the run on its last held edge
      if (run_end && !run_first_reg) begin
        held_edges_reg[held_last * ITEM_W + 3] <= 1'b1;
        held_edges_reg[held_last * ITEM_W + 1] <= !have_real && !self_pend_reg;
      end

      // Drop the held edges once the window close or abort sends them
      if ((in_wend && wend_ready) || (in_abort && held_edge_valid_reg && group_ready) || end_close) begin
        held_edge_valid_reg <= 1'b0;
      end

      // Enter the prefetched column from its state, with its first term held when it is sent at once,
      // and prefetch the one after it
      if (enter_column || take_first) begin
        col_reg         <= next_col_reg;
        cursor_reg      <= entry_cursor;
        cursor_end_reg  <= column_end;
        self_pend_reg   <= column_self && !(take_first && next_self_ok);
        started_reg     <= take_first || column_started;
        selfcoef_reg    <= column_selfcoef;
        run_first_reg   <= !take_first;
        have_prev_reg   <= take_first && !next_self_ok;
        prev_row_reg    <= {8'd0, column_head};
        rowidx_lane_reg <= {1'b0, rowidx_low[5:2] + entry_cursor[3:0]};
        coef_lane_reg   <= {1'b0, coef_low[5:1] + entry_cursor[4:0]};
        next_valid_reg  <= next_any;
        if (next_any) begin
          next_col_reg <= next_col;
        end
      end
      if (take_first) begin
        held_edge_valid_reg <= 1'b1;
        held_edges_reg      <= {{((LANES-1)*ITEM_W){1'b0}}, next_item};
        held_count_reg      <= 3'd1;
      end
    end
  end

endmodule
