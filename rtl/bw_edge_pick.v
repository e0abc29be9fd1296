// Edge run lane pick
`include "bw_defs.vh"

module bw_edge_pick (
    // Beat at the cursor and the one after it
    input  wire [`BW_DATA_W-1:0]           rowidx_rdata,
    input  wire [`BW_DATA_W-1:0]           rowidx_next_rdata,
    input  wire [`BW_DATA_W-1:0]           coef_rdata,
    input  wire [`BW_DATA_W-1:0]           coef_next_rdata,
    input  wire [4:0]                      rowidx_base,
    input  wire [5:0]                      coef_base,

    // Edge at the cursor, checked by the scan
    input  wire [31:0]                     first_row,
    input  wire [15:0]                     first_coef,
    input  wire                            first_ok,
    input  wire                            take,

    // Work unit, window and run
    input  wire                            sampled,
    input  wire                            coef_on,
    input  wire [23:0]                     nv,
    input  wire [24:0]                     window_end,
    input  wire [23:0]                     vertex,
    input  wire [9:0]                      dst,
    input  wire                            self_pend,
    input  wire [15:0]                     self_coef,
    input  wire [12:0]                     cursor,
    input  wire [12:0]                     cursor_end,
    input  wire                            run_first,
    input  wire                            started,
    input  wire [31:0]                     prev_row,

    // Group of this cycle
    output reg  [2:0]                      emit_count,
    output reg  [2:0]                      real_count,
    output reg  [31:0]                     emit_last_row,
    output reg  [`BW_EDGE_LANES*57-1:0]    emit_closed,
    output reg  [`BW_EDGE_LANES*57-1:0]    emit_final,
    output reg  [`BW_EDGE_LANES*24-1:0]    emit_rows,
    output wire                            self_taken,
    output wire                            self_left,
    output wire                            run_done,
    output wire [23:0]                     stop_row,
    output wire [15:0]                     stop_coef,
    output wire [24:0]                     done_head,
    output wire [12:0]                     cursor_next
);

  localparam LANES  = `BW_EDGE_LANES;
  localparam ITEM_W = 57;
  localparam [24:0] NONE = 25'h1FF_FFFF;

  wire [24:0] vertex25 = {1'b0, vertex};

  // Candidate edges of the run: the next four rows, from this beat and the one after
  wire [12:0] run_left = cursor_end - cursor;
  reg  [31:0] cand_row  [0:LANES-1];
  reg  [15:0] cand_coef [0:LANES-1];
  reg  [LANES-1:0] cand_ok;
  reg  [4:0]  row_lane;
  reg  [5:0]  coef_lane;
  reg  [2:0]  self_at;
  integer     j;
  always @* begin
    cand_row[0]  = first_row;
    cand_coef[0] = coef_on ? first_coef : 16'd0;
    cand_ok[0]   = first_ok;
    for (j = 1; j < LANES; j = j + 1) begin
      row_lane     = rowidx_base + j[4:0];
      coef_lane    = coef_base + j[5:0];
      cand_row[j]  = row_lane[4] ? rowidx_next_rdata[row_lane[3:0] * 32 +: 32] :
                                   rowidx_rdata[row_lane[3:0] * 32 +: 32];
      cand_coef[j] = !coef_on ? 16'd0 :
                     coef_lane[5] ? coef_next_rdata[coef_lane[4:0] * 16 +: 16] :
                                    coef_rdata[coef_lane[4:0] * 16 +: 16];
      cand_ok[j]   = cand_ok[j-1] && !sampled && (run_left > {10'd0, j[2:0]}) &&
                     (cand_row[j] <= {7'd0, window_end}) && (cand_row[j] < {8'd0, nv}) &&
                     (cand_row[j] >= cand_row[j-1]);
    end

    // The self edge goes in front of the first real row at or above its own, or after the run
    self_at = 3'd4;
    for (j = LANES - 1; j >= 0; j = j - 1) begin
      if (((j == 0) || !sampled) &&
          ((run_left <= {10'd0, j[2:0]}) || ({8'd0, vertex} <= cand_row[j]))) begin
        self_at = j[2:0];
      end
    end
  end

  // Lanes of this cycle, with the self edge placed among the real edges
  wire        self_here = self_pend && (vertex25 <= window_end);
  reg  [31:0] lane_row  [0:LANES-1];
  reg  [15:0] lane_coef [0:LANES-1];
  reg  [LANES-1:0] lane_self;
  reg  [LANES-1:0] lane_take;
  reg  [LANES*ITEM_W-1:0] emit_group;
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      if (self_here && (j[2:0] == self_at)) begin
        lane_row[j]  = {8'd0, vertex};
        lane_coef[j] = self_coef;
        lane_self[j] = 1'b1;
        lane_take[j] = (j == 0) ? take : lane_take[j-1];
      end else if (self_here && (j[2:0] > self_at)) begin
        lane_row[j]  = cand_row[j-1];
        lane_coef[j] = cand_coef[j-1];
        lane_self[j] = 1'b0;
        lane_take[j] = lane_take[j-1] && cand_ok[j-1];
      end else begin
        lane_row[j]  = cand_row[j];
        lane_coef[j] = cand_coef[j];
        lane_self[j] = 1'b0;
        lane_take[j] = (j == 0) ? take : (lane_take[j-1] && cand_ok[j]);
      end
    end

    emit_count    = 3'd0;
    real_count    = 3'd0;
    emit_last_row = prev_row;
    emit_group    = {LANES*ITEM_W{1'b0}};
    emit_rows     = {LANES*24{1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      emit_rows[j * 24 +: 24] = lane_row[j][23:0];
      if (lane_take[j]) begin
        emit_count = emit_count + 3'd1;
        if (!lane_self[j]) begin
          real_count    = real_count + 3'd1;
          emit_last_row = lane_row[j];
        end
        emit_group[j * ITEM_W +: ITEM_W] = {1'b0, lane_row[j][23:0], dst, lane_coef[j], lane_self[j],
                                            (j == 0) && run_first, 1'b0, (j == 0) && !started,
                                            2'b00};
      end
    end
  end

  assign self_taken  = |(lane_take & lane_self);
  assign cursor_next = cursor + {10'd0, real_count};

  // A run whose end shows inside this group closes now, so the next column starts next cycle
  assign self_left = self_pend && !self_taken;
  wire [31:0] stop_value = cand_row[real_count[1:0]];
  assign      stop_row   = stop_value[23:0];
  assign stop_coef = cand_coef[real_count[1:0]];
  wire        run_spent = (run_left <= {10'd0, real_count});
  assign run_done  = take && !sampled && !(self_left && (vertex25 <= window_end)) &&
                          (run_spent || (!real_count[2] && (stop_value > {7'd0, window_end}) &&
                                         (stop_value < {8'd0, nv})));
  wire [24:0] done_real = run_spent ? NONE : {1'b0, stop_row};
  assign done_head = (self_left && (vertex25 < done_real)) ? vertex25 : done_real;
  wire [1:0]  emit_last = emit_count[1:0] - 2'd1;

  always @* begin
    emit_closed = emit_group;
    if (run_done) begin
      emit_closed[emit_last * ITEM_W + 3] = 1'b1;
      emit_closed[emit_last * ITEM_W + 1] = run_spent && !self_left;
    end
    emit_final = emit_closed;
    emit_final[emit_last * ITEM_W] = 1'b1;
  end

endmodule
