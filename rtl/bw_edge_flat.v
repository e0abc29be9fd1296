// Edge single-window pass
`include "bw_defs.vh"

module bw_edge_flat (
    input  wire                          clk,
    input  wire                          rst_n,

    // Scan state and output room
    input  wire                          start,
    input  wire                          enable,
    input  wire                          in_abort,
    input  wire                          killed,
    input  wire                          can_emit,
    input  wire                          group_ready,

    // Work unit
    input  wire [`BW_EDGE_SLOT_W-1:0]    slot,
    input  wire [`BW_OFF_W-1:0]          colptr_off,
    input  wire [`BW_OFF_W-1:0]          rowidx_off,
    input  wire [5:0]                    coef_low,
    input  wire [4:0]                    self_first_lane,
    input  wire [31:0]                   first_e,
    input  wire [12:0]                   num_e,
    input  wire [10:0]                   num_v,
    input  wire [23:0]                   first_v,
    input  wire [23:0]                   nv,
    input  wire [9:0]                    iv_base,
    input  wire                          with_self,
    input  wire                          coef_on,
    input  wire [15:0]                   fixed_self_coef,

    // Slot region reads
    output wire                          colptr_re,
    output wire [11:0]                   colptr_raddr,
    input  wire [`BW_DATA_W-1:0]         colptr_rdata,
    output wire                          self_re,
    output wire [11:0]                   self_raddr,
    input  wire [`BW_DATA_W-1:0]         self_rdata,
    output reg                           rowidx_re,
    output reg  [11:0]                   rowidx_raddr,
    input  wire [`BW_DATA_W-1:0]         rowidx_rdata,
    input  wire [`BW_DATA_W-1:0]         rowidx_next_rdata,
    output reg                           coef_re,
    output reg  [11:0]                   coef_raddr,
    input  wire [`BW_DATA_W-1:0]         coef_rdata,
    input  wire [`BW_DATA_W-1:0]         coef_next_rdata,

    // Edges and rows of the window
    output reg                           edge_push,
    output reg  [2:0]                    edge_push_count,
    output reg  [`BW_EDGE_LANES*57-1:0]  edge_push_items,
    output reg                           dedup_valid,
    output reg  [2:0]                    dedup_count,
    output reg  [`BW_EDGE_LANES*24-1:0]  dedup_rows,
    output reg                           dedup_close,
    output reg                           release_push,
    output wire                          held_valid,

    output reg                           fault,
    output reg  [`BW_FAULT_W-1:0]        fault_code,
    output reg  [`BW_OFF_W-1:0]          fault_offset,
    output wire                          done
);

  localparam COLPTR_BEATS = `BW_EDGE_COLPTR_BEATS;
  localparam ROWIDX_BEATS = `BW_EDGE_ROWIDX_BEATS;
  localparam COEF_BEATS   = `BW_EDGE_COEF_BEATS;
  localparam SELF_BEATS   = `BW_EDGE_SELF_BEATS;

  localparam ITEM_W = 57;
  localparam LANES  = `BW_EDGE_LANES;

  localparam P_IDLE  = 3'd0;
  localparam P_LAST  = 3'd1;
  localparam P_CHECK = 3'd2;
  localparam P_LOAD  = 3'd3;
  localparam P_RUN   = 3'd4;
  localparam P_CLOSE = 3'd5;

  integer j;
  integer k;
  integer n;

  // The low bits of an element's position select its lane
  /* verilator lint_off UNUSEDSIGNAL */
  `include "bw_edge_beat.vh"
  /* verilator lint_on UNUSEDSIGNAL */

  wire [11:0] rowidx_base = slot * ROWIDX_BEATS;
  wire [11:0] coef_base   = slot * COEF_BEATS;

  reg [2:0]  phase_reg;
  reg        last_bad_reg;

  // Stream position
  reg [12:0] cursor_reg;
  reg [10:0] col_reg;
  reg [12:0] col_end_reg;
  reg        self_pend_reg;
  reg        started_reg;
  reg        have_prev_reg;
  reg [31:0] prev_row_reg;
  reg [3:0]  colptr_lane_reg;
  reg [4:0]  self_lane_reg;
  reg [3:0]  rowidx_lane_reg;
  reg [4:0]  coef_lane_reg;

  // Position of the cursor in the two beats at the RAM outputs. The RAMs are read at the cursor's
  // beat every cycle of the run, so that the read address never waits for the read data, and the
  // two beats then hold the cursor and the four terms after it however far the cursor moved.
  // The position is kept once per lane, so that each copy drives the select of one lane only.
  reg [4:0]  rowidx_pick_reg [0:LANES-1];
  reg [5:0]  coef_pick_reg   [0:LANES-1];

  // Positions of the first five column ends in the clamped colptr window, one copy per end
  reg [4:0]  bound_pick_reg  [0:LANES];

  // Edges of the last group, sent when the next one is taken or the window closes
  reg                    held_valid_reg;
  reg [LANES*ITEM_W-1:0] held_edges_reg;
  reg [2:0]              held_count_reg;

  wire [1:0] held_last = held_count_reg[1:0] - 2'd1;

  assign held_valid = held_valid_reg;

  // Colptr and self coefficient windows at the current column
  /* verilator lint_off UNUSEDSIGNAL */
  wire [13:0] first_pos = {8'd0, colptr_off[5:0]};
  wire [13:0] last_pos  = {8'd0, colptr_off[5:0]} + {1'b0, num_v, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] colptr_first_beat = slot * COLPTR_BEATS + {4'd0, first_pos[13:6]};
  wire [11:0] colptr_last_beat  = slot * COLPTR_BEATS + {4'd0, last_pos[13:6]};
  wire [11:0] self_first_beat   = slot * SELF_BEATS;

  // Colptr beats travel with their entries clamped to the work unit
  localparam BOUNDS_W = 16 * 13;
  localparam RING_W   = `BW_DATA_W + BOUNDS_W;

  reg  [BOUNDS_W-1:0]       colptr_bounds;
  wire                      colptr_ready;
  wire [2*RING_W-1:0]       colptr_ring;
  wire [2*`BW_DATA_W-1:0]   colptr_window = {colptr_ring[RING_W +: `BW_DATA_W], colptr_ring[0 +: `BW_DATA_W]};
  wire [2*BOUNDS_W-1:0]     bound_window  = {colptr_ring[RING_W + `BW_DATA_W +: BOUNDS_W],
                                             colptr_ring[`BW_DATA_W +: BOUNDS_W]};
  wire                      colptr_buffer_re;
  wire [11:0]               colptr_buffer_raddr;
  wire                      self_ready;
  wire [2*`BW_DATA_W-1:0]   self_window;
  wire                      colptr_shift;
  wire                      self_shift;

  bw_edge_beats #(
    .WIDTH (RING_W)
  ) u_colptr_beats (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (phase_reg == P_LAST),
    .restart_beat (colptr_first_beat),
    .shift        (colptr_shift),
    .re           (colptr_buffer_re),
    .raddr        (colptr_buffer_raddr),
    .rdata        ({colptr_bounds, colptr_rdata}),
    .ready        (colptr_ready),
    .window       (colptr_ring)
  );

  bw_edge_beats u_self_beats (
    .clk          (clk),
    .rst_n        (rst_n),
    .restart      (phase_reg == P_LAST),
    .restart_beat (self_first_beat),
    .shift        (self_shift),
    .re           (self_re),
    .raddr        (self_raddr),
    .rdata        (self_rdata),
    .ready        (self_ready),
    .window       (self_window)
  );

  // Read the last colptr entry first, then let the window fill
  assign colptr_re    = (phase_reg == P_LAST) || colptr_buffer_re;
  assign colptr_raddr = (phase_reg == P_LAST) ? colptr_last_beat : colptr_buffer_raddr;

  wire [3:0]  last_lane  = colptr_off[5:2] + num_v[3:0];
  wire [31:0] last_entry = colptr_rdata[last_lane * 32 +: 32];
  wire [31:0] end_e      = first_e + {19'd0, num_e};

  // Clamp an entry to the work unit's edges, relative to its first edge
  function [12:0] edge_bound;
    input [31:0] value;
    input [31:0] first;
    input [31:0] last;
    input [12:0] count;
    begin
      if (value >= last) begin
        edge_bound = count;
      end else if (value <= first) begin
        edge_bound = 13'd0;
      end else begin
        edge_bound = value[12:0] - first[12:0];
      end
    end
  endfunction

  // Clamp every entry of an arriving colptr beat, so that the steps need no wide compare
  always @* begin
    for (j = 0; j < 16; j = j + 1) begin
      colptr_bounds[j * 13 +: 13] = edge_bound(colptr_rdata[j * 32 +: 32], first_e, end_e, num_e);
    end
  end

  // Ends of the columns from the current one on, relative to the work unit and clamped to it
  reg [12:0] column_bound [0:4];
  reg [12:0] column_end   [0:4];
  reg        bound_wins;
  integer    a;
  integer    b;
  always @* begin
    column_bound[0] = col_end_reg;
    for (j = 1; j < 5; j = j + 1) begin
      column_bound[j] = bound_window[bound_pick_reg[j] * 13 +: 13];
    end

    // Take the largest bound so far, from every pairwise compare at once
    for (j = 0; j < 5; j = j + 1) begin
      column_end[j] = 13'd0;
      for (a = 0; a <= j; a = a + 1) begin
        bound_wins = 1'b1;
        for (b = 0; b <= j; b = b + 1) begin
          if (b < a) begin
            bound_wins = bound_wins && (column_bound[a] > column_bound[b]);
          end else if (b > a) begin
            bound_wins = bound_wins && (column_bound[a] >= column_bound[b]);
          end
        end
        if (bound_wins) begin
          column_end[j] = column_end[j] | column_bound[a];
        end
      end
    end
  end

  // The first column's end, clamped like the others
  wire [12:0] first_end  = bound_window[bound_pick_reg[0] * 13 +: 13];

  // Next four real edges and the self coefficients of the next four columns
  reg [31:0] cand_row   [0:LANES-1];
  reg [15:0] cand_coef  [0:LANES-1];
  reg [15:0] self_coef  [0:LANES-1];
  reg [4:0]  row_lane;
  reg [5:0]  coef_lane;
  reg [5:0]  self_lane;
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      row_lane     = rowidx_pick_reg[j];
      coef_lane    = coef_pick_reg[j];
      self_lane    = {1'b0, self_lane_reg} + j[5:0];
      cand_row[j]  = row_lane[4] ? rowidx_next_rdata[row_lane[3:0] * 32 +: 32] :
                                   rowidx_rdata[row_lane[3:0] * 32 +: 32];
      cand_coef[j] = !coef_on ? 16'd0 :
                     coef_lane[5] ? coef_next_rdata[coef_lane[4:0] * 16 +: 16] :
                                    coef_rdata[coef_lane[4:0] * 16 +: 16];
      self_coef[j] = coef_on ? self_window[self_lane * 16 +: 16] : fixed_self_coef;
    end
  end

  // Compare every candidate row with every column at once, so that the four steps below only
  // select among ready results
  reg [23:0]              col_vertex [0:LANES-1];
  reg [9:0]               col_dst    [0:LANES-1];
  reg [LANES:0]           col_finished;
  reg [LANES*(LANES+1)-1:0] col_have_real;
  reg [LANES*LANES-1:0]   self_ahead;
  reg [LANES-1:0]         row_in_range;
  reg [LANES-1:0]         row_ordered;
  always @* begin
    for (j = 0; j <= LANES; j = j + 1) begin
      col_finished[j] = ((col_reg + j[10:0]) == num_v);
    end
    for (j = 0; j < LANES; j = j + 1) begin
      col_vertex[j]   = first_v + {13'd0, col_reg} + {21'd0, j[2:0]};
      col_dst[j]      = col_vertex[j][9:0] - iv_base;
      row_in_range[j] = (cand_row[j] < {8'd0, nv});
      row_ordered[j]  = (j == 0) ? (cand_row[0] >= prev_row_reg) : (cand_row[j] >= cand_row[(j+LANES-1)%LANES]);
      for (k = 0; k <= LANES; k = k + 1) begin
        col_have_real[j * (LANES + 1) + k] = ((cursor_reg + k[12:0]) != column_end[j]);
      end
      for (k = 0; k < LANES; k = k + 1) begin
        self_ahead[j * LANES + k] = ({8'd0, col_vertex[j]} <= cand_row[k]);
      end
    end
  end

  // Walk four steps through the terms in storage order, each step taking one term or passing an
  // empty column, and move to the next column as soon as a column's last term is taken. The
  // column, real edge and group positions are one-hot, so each step only selects ready results.
  reg [LANES:0]          step_col_hot;
  reg [LANES:0]          step_real_hot;
  reg [LANES:0]          step_count_hot;
  reg                    step_self;
  reg                    step_started;
  reg                    step_have_prev;
  reg [31:0]             step_prev;
  reg                    step_stop;
  reg                    step_finished;
  reg                    step_bad;
  reg                    step_range_bad;
  reg                    step_have_real;
  reg                    step_self_ahead;
  reg                    step_row_ok;
  reg                    step_is_self;
  reg                    step_take;
  reg                    step_col_done;
  reg [31:0]             step_row;
  reg [31:0]             step_real_row;
  reg [15:0]             step_coef;
  reg [15:0]             step_real_coef;
  reg [15:0]             step_self_coef;
  reg [23:0]             step_vertex;
  reg [9:0]              step_dst;
  reg [ITEM_W-1:0]       step_item;
  reg [LANES*ITEM_W-1:0] group_items;
  reg [LANES*24-1:0]     group_rows;
  integer                c;
  integer                r;
  always @* begin
    step_col_hot   = {{LANES{1'b0}}, 1'b1};
    step_real_hot  = {{LANES{1'b0}}, 1'b1};
    step_count_hot = {{LANES{1'b0}}, 1'b1};
    step_self      = self_pend_reg;
    step_started   = started_reg;
    step_have_prev = have_prev_reg;
    step_prev      = prev_row_reg;
    step_stop      = 1'b0;
    step_finished  = col_finished[0];
    step_bad       = 1'b0;
    step_range_bad = 1'b0;
    group_items    = {LANES*ITEM_W{1'b0}};
    group_rows     = {LANES*24{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      // Select the results of this step's column and real edge
      step_have_real  = 1'b0;
      step_self_ahead = 1'b0;
      step_row_ok     = 1'b0;
      step_real_row   = 32'd0;
      step_real_coef  = 16'd0;
      step_self_coef  = 16'd0;
      step_vertex     = 24'd0;
      step_dst        = 10'd0;
      step_item       = {ITEM_W{1'b0}};
      for (c = 0; c < LANES; c = c + 1) begin
        for (r = 0; r <= LANES; r = r + 1) begin
          step_have_real = step_have_real | (step_col_hot[c] & step_real_hot[r] & col_have_real[c * (LANES + 1) + r]);
        end
        for (r = 0; r < LANES; r = r + 1) begin
          step_self_ahead = step_self_ahead | (step_col_hot[c] & step_real_hot[r] & self_ahead[c * LANES + r]);
        end
        step_self_coef = step_self_coef | ({16{step_col_hot[c]}} & self_coef[c]);
        step_vertex    = step_vertex | ({24{step_col_hot[c]}} & col_vertex[c]);
        step_dst       = step_dst | ({10{step_col_hot[c]}} & col_dst[c]);
      end
      for (r = 0; r < LANES; r = r + 1) begin
        step_row_ok    = step_row_ok | (step_real_hot[r] & row_in_range[r] & (!step_have_prev | row_ordered[r]));
        step_real_row  = step_real_row | ({32{step_real_hot[r]}} & cand_row[r]);
        step_real_coef = step_real_coef | ({16{step_real_hot[r]}} & cand_coef[r]);
      end

      step_row      = step_real_row;
      step_is_self  = step_self && (!step_have_real || step_self_ahead);
      step_take     = 1'b0;
      step_col_done = 1'b0;
      step_coef     = step_is_self ? step_self_coef : step_real_coef;
      if (!step_stop && !step_finished) begin
        if (!step_have_real && !step_self) begin
          step_col_done = 1'b1;
        end else if (step_is_self) begin
          step_take = 1'b1;
          step_self = 1'b0;
          step_row  = {8'd0, step_vertex};
        end else if (step_row_ok) begin
          step_take      = 1'b1;
          step_real_hot  = {step_real_hot[LANES-1:0], 1'b0};
          step_have_prev = 1'b1;
          step_prev      = step_row;
        end else begin
          // Stop at a bad row, which is reported when it reaches the first step
          step_stop      = 1'b1;
          step_bad       = step_count_hot[0];
          step_range_bad = !(|(step_real_hot[LANES-1:0] & row_in_range));
        end
      end
      if (step_take) begin
        step_col_done = !step_self;
        for (c = 0; c < LANES; c = c + 1) begin
          for (r = 0; r <= LANES; r = r + 1) begin
            if (step_col_hot[c] && step_real_hot[r] && col_have_real[c * (LANES + 1) + r]) begin
              step_col_done = 1'b0;
            end
          end
        end
        step_item = {1'b0, step_row[23:0], step_dst, step_coef, step_is_self, !step_started, step_col_done,
                     !step_started, step_col_done, 1'b0};
        for (c = 0; c < LANES; c = c + 1) begin
          if (step_count_hot[c]) begin
            group_items[c * ITEM_W +: ITEM_W] = step_item;
            group_rows[c * 24 +: 24]          = step_row[23:0];
          end
        end
        step_count_hot = {step_count_hot[LANES-1:0], 1'b0};
        step_started   = 1'b1;
      end

      // Enter the next column
      if (step_col_done) begin
        step_col_hot   = {step_col_hot[LANES-1:0], 1'b0};
        step_self      = with_self;
        step_started   = 1'b0;
        step_have_prev = 1'b0;
        step_finished  = |(step_col_hot & col_finished);
      end
    end
  end

  // Return the positions to binary for the state and the counts
  reg [2:0] step_col;
  reg [2:0] step_real;
  reg [2:0] step_count;
  always @* begin
    step_col   = 3'd0;
    step_real  = 3'd0;
    step_count = 3'd0;
    for (j = 1; j <= LANES; j = j + 1) begin
      if (step_col_hot[j]) begin
        step_col = j[2:0];
      end
      if (step_real_hot[j]) begin
        step_real = j[2:0];
      end
      if (step_count_hot[j]) begin
        step_count = j[2:0];
      end
    end
  end

  wire [12:0] step_end = column_end[step_col];

  wire in_run  = enable && (phase_reg == P_RUN);
  wire running = in_run && colptr_ready && self_ready;
  wire take    = running && can_emit && !killed && !step_bad;

  wire [12:0] cursor_next = cursor_reg + {10'd0, step_real};
  wire [2:0]  cursor_move = take ? step_real : 3'd0;
  wire [10:0] col_next    = col_reg + {8'd0, step_col};
  wire [4:0]  colptr_move = {1'b0, colptr_lane_reg} + {2'd0, step_col};
  wire [5:0]  self_move   = {1'b0, self_lane_reg} + {3'd0, step_col};

  assign colptr_shift = take && colptr_move[4];
  assign self_shift   = take && self_move[5];

  wire closing    = enable && (phase_reg == P_CLOSE) && (!held_valid_reg || group_ready);
  wire close_held = held_valid_reg && (closing || (in_abort && group_ready));
  assign done     = closing;

  // Faults of the pass
  wire first_bad = (colptr_window[colptr_lane_reg * 32 +: 32] != first_e);
  always @* begin
    fault        = 1'b0;
    fault_code   = `BW_FAULT_SLICE;
    fault_offset = colptr_off;
    if (enable && (phase_reg == P_LOAD) && colptr_ready && self_ready) begin
      if (first_bad) begin
        fault = 1'b1;
      end else if (last_bad_reg) begin
        fault        = 1'b1;
        fault_offset = colptr_off + {{(`BW_OFF_W - 13) {1'b0}}, num_v, 2'b00};
      end
    end
    if (running && step_bad) begin
      fault        = 1'b1;
      fault_code   = step_range_bad ? `BW_FAULT_ROW_RANGE : `BW_FAULT_ROW_ORDER;
      fault_offset = rowidx_off + {{(`BW_OFF_W - 15) {1'b0}}, cursor_reg, 2'b00};
    end
  end

  wire loaded = enable && (phase_reg == P_LOAD) && colptr_ready && self_ready && !first_bad && !last_bad_reg;

  // Reads and pushes
  always @* begin
    rowidx_re       = in_run;
    rowidx_raddr    = element_beat(rowidx_base, rowidx_off[5:0], {cursor_reg, 2'b00});
    coef_re         = in_run;
    coef_raddr      = element_beat(coef_base, coef_low, {1'b0, cursor_reg, 1'b0});
    edge_push       = 1'b0;
    edge_push_count = held_count_reg;
    edge_push_items = held_edges_reg;
    dedup_valid     = 1'b0;
    dedup_count     = step_count;
    dedup_rows      = group_rows;
    dedup_close     = 1'b0;
    release_push    = 1'b0;

    // Read the first edges
    if (loaded) begin
      rowidx_re    = 1'b1;
      rowidx_raddr = element_beat(rowidx_base, rowidx_off[5:0], 15'd0);
      coef_re      = 1'b1;
      coef_raddr   = element_beat(coef_base, coef_low, 15'd0);
    end

    // Send the held group when the next one is taken
    if (take && (step_count != 3'd0)) begin
      edge_push   = held_valid_reg;
      dedup_valid = 1'b1;
    end

    // Close the window with the held group after the last column, or cut it when the unit is killed
    if (close_held) begin
      edge_push                               = 1'b1;
      edge_push_items[held_last * ITEM_W + 3] = 1'b1;
      edge_push_items[held_last * ITEM_W]     = 1'b1;
      dedup_valid                             = 1'b1;
      dedup_count                             = 3'd0;
      dedup_close                             = 1'b1;
      release_push                            = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg      <= P_IDLE;
      held_valid_reg <= 1'b0;
    end else begin
      if (start) begin
        phase_reg <= P_LAST;
      end else if (enable) begin
        case (phase_reg)
          P_LAST: begin
            phase_reg <= P_CHECK;
          end

          // Check the last colptr entry while the window fills
          P_CHECK: begin
            last_bad_reg <= (last_entry != end_e);
            phase_reg    <= P_LOAD;
          end

          // Check the first entry and start at the first column
          P_LOAD: begin
            if (fault) begin
              phase_reg <= P_IDLE;
            end else if (loaded) begin
              cursor_reg      <= 13'd0;
              col_reg         <= 11'd0;
              col_end_reg     <= first_end;
              self_pend_reg   <= with_self;
              started_reg     <= 1'b0;
              have_prev_reg   <= 1'b0;
              rowidx_lane_reg  <= rowidx_off[5:2];
              coef_lane_reg    <= coef_low[5:1];
              for (n = 0; n < LANES; n = n + 1) begin
                rowidx_pick_reg[n] <= {1'b0, rowidx_off[5:2]} + n[4:0];
                coef_pick_reg[n]   <= {1'b0, coef_low[5:1]} + n[5:0];
              end
              phase_reg       <= ((num_v == 11'd0) || ((num_e == 13'd0) && !with_self)) ? P_CLOSE : P_RUN;
            end
          end

          P_RUN: begin
            for (n = 0; n < LANES; n = n + 1) begin
              rowidx_pick_reg[n] <= {1'b0, rowidx_lane_reg} + n[4:0] + {2'd0, cursor_move};
              coef_pick_reg[n]   <= {1'b0, coef_lane_reg} + n[5:0] + {3'd0, cursor_move};
            end
            if (fault) begin
              phase_reg <= P_IDLE;
            end else if (take) begin
              cursor_reg      <= cursor_next;
              col_reg         <= col_next;
              col_end_reg     <= step_end;
              self_pend_reg   <= step_self;
              started_reg     <= step_started;
              have_prev_reg   <= step_have_prev;
              prev_row_reg    <= step_prev;
              colptr_lane_reg <= colptr_move[3:0];
              for (n = 0; n <= LANES; n = n + 1) begin
                bound_pick_reg[n] <= {1'b0, colptr_move[3:0]} + n[4:0] + 5'd1;
              end
              self_lane_reg   <= self_move[4:0];
              rowidx_lane_reg <= rowidx_off[5:2] + cursor_next[3:0];
              coef_lane_reg   <= coef_low[5:1] + cursor_next[4:0];
              if (step_finished) begin
                phase_reg <= P_CLOSE;
              end
            end
          end

          P_CLOSE: begin
            if (closing) begin
              phase_reg <= P_IDLE;
            end
          end

          default: begin
            phase_reg <= P_IDLE;
          end
        endcase
      end

      // Window position of the first colptr entry and self coefficient
      if (phase_reg == P_LAST) begin
        colptr_lane_reg <= colptr_off[5:2];
        for (n = 0; n <= LANES; n = n + 1) begin
          bound_pick_reg[n] <= {1'b0, colptr_off[5:2]} + n[4:0] + 5'd1;
        end
        self_lane_reg   <= self_first_lane;
      end

      // Hold the group taken this cycle
      if (take && (step_count != 3'd0)) begin
        held_valid_reg <= 1'b1;
        held_edges_reg <= group_items;
        held_count_reg <= step_count;
      end
      if (close_held) begin
        held_valid_reg <= 1'b0;
      end
    end
  end

endmodule
