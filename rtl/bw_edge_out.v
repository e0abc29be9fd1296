// Edge unit row queue
`include "bw_defs.vh"

module bw_edge_out (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [15:0]                            entry_drop,

    // Work unit taken by the scan
    input  wire                                   start_push,
    input  wire [3:0]                             start_entry,
    input  wire [`BW_WUI_W-1:0]                   start_info,
    output wire                                   start_ready,

    // Consecutive rows from the deduplication stage, lane 0 first
    input  wire                                   row_push,
    input  wire [2:0]                             row_push_count,
    input  wire [`BW_EDGE_LANES*27-1:0]           row_push_items,
    input  wire [`BW_CTX_W-1:0]                   row_ctx,
    output wire                                   row_space,

    // Window ends and work unit ends for the edge queue
    output wire                                   row_win_load,
    output wire                                   row_win_drop,
    output wire                                   row_win_taken,
    output wire                                   row_hold_valid,
    output wire [3:0]                             row_hold_entry,
    output wire                                   rows_done_valid,
    output wire [3:0]                             rows_done_entry,

    output wire                                   m_row_valid,
    input  wire                                   m_row_ready,
    output wire [2:0]                             m_row_count,
    output wire [`BW_ROW_LANES*`BW_VTX_W-1:0]     m_row_index,
    output wire                                   m_row_win_last,
    output wire [`BW_WUI_W-1:0]                   m_row_info,

    output wire [`BW_NCTX-1:0]                    busy
);

  localparam LANES      = `BW_EDGE_LANES;
  localparam ROW_W      = 27;
  localparam ROW_DEPTH  = `BW_EDGE_ROW_DEPTH;
  localparam INFO_DEPTH = 4;

  genvar g;
  integer i;

  // Lane that holds item offset of a stream position
  function [1:0] lane_at;
    input [1:0] base;
    input [1:0] offset;
    begin
      lane_at = base + offset;
    end
  endfunction

  reg [1:0] row_wr_lane_reg;
  reg [1:0] row_rd_lane_reg;

  // Row lanes, with an end-of-unit item that pops the row info without a transfer
  wire [LANES-1:0] row_lane_ready;
  wire [LANES-1:0] row_lane_valid;
  wire [ROW_W-1:0] row_lane_head [0:LANES-1];
  reg  [LANES-1:0] row_lane_push;
  reg  [ROW_W-1:0] row_lane_data [0:LANES-1];
  wire [LANES-1:0] row_lane_pop;

  wire [$clog2(ROW_DEPTH+1)-1:0] row_lane_level [0:LANES-1];

  // Keep room for eight groups of rows, because the deduplication stage writes up to six cycles after the scan checks
  reg [LANES-1:0] row_lane_room;
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      row_lane_room[i] = (row_lane_level[i] <= ROW_DEPTH - 8);
    end
  end

  assign row_space = &row_lane_room;

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      row_lane_push[i] = 1'b0;
      row_lane_data[i] = row_push_items[0 +: ROW_W];
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (row_push && (i < row_push_count)) begin
        row_lane_push[lane_at(row_wr_lane_reg, i[1:0])] = 1'b1;
        row_lane_data[lane_at(row_wr_lane_reg, i[1:0])] = row_push_items[i * ROW_W +: ROW_W];
      end
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_row_lane
      bw_fifo #(
        .WIDTH (ROW_W),
        .DEPTH (ROW_DEPTH)
      ) u_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (row_lane_push[g]),
        .s_ready (row_lane_ready[g]),
        .s_data  (row_lane_data[g]),
        .m_valid (row_lane_valid[g]),
        .m_ready (row_lane_pop[g]),
        .m_data  (row_lane_head[g]),
        .level   (row_lane_level[g])
      );
    end
  endgenerate

  wire                 row_info_valid;
  wire [`BW_WUI_W-1:0] row_info_head;
  wire [3:0]           row_info_entry;
  wire [2:0]           row_info_level_unused;
  wire                 row_end_pop;

  bw_fifo #(
    .WIDTH (`BW_WUI_W + 4),
    .DEPTH (INFO_DEPTH)
  ) u_row_info_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (start_push),
    .s_ready (start_ready),
    .s_data  ({start_entry, start_info}),
    .m_valid (row_info_valid),
    .m_ready (row_end_pop),
    .m_data  ({row_info_entry, row_info_head}),
    .level   (row_info_level_unused)
  );

  // Rows of a dropped work unit leave the queue head without a transfer
  wire row_drop = entry_drop[row_info_entry];

  // Gather the rows of one queued group into a transfer. Each group arrives sorted from the
  // deduplication stage, so a transfer that stops at the next group's first row is ascending.
  reg [ROW_W-1:0] row_item [0:LANES-1];
  reg [LANES-1:0] row_have;
  reg [LANES-1:0] row_take;
  reg [2:0]       row_take_count;
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      row_item[i] = row_lane_head[lane_at(row_rd_lane_reg, i[1:0])];
      row_have[i] = row_lane_valid[lane_at(row_rd_lane_reg, i[1:0])];
    end
    row_take[0] = row_have[0] && row_info_valid && !row_item[0][25];
    for (i = 1; i < LANES; i = i + 1) begin
      row_take[i] = row_take[i-1] && row_have[i] && !row_item[i][26] && !row_item[i][25] && !row_item[i-1][0];
    end
    row_take_count = 3'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      row_take_count = row_take_count + {2'd0, row_take[i]};
    end
  end

  // Row transfer register, loaded whole so a shown transfer never changes
  reg                        row_out_valid_reg;
  reg [2:0]                  row_out_count_reg;
  reg [LANES*`BW_VTX_W-1:0]  row_out_index_reg;
  reg                        row_out_last_reg;
  reg [`BW_WUI_W-1:0]        row_out_info_reg;
  reg [3:0]                  row_out_entry_reg;

  wire row_out_pop = row_out_valid_reg && m_row_ready;
  wire row_load    = row_take[0] && !row_drop && (!row_out_valid_reg || row_out_pop);
  wire row_discard = row_take[0] && row_drop;
  wire row_end     = row_have[0] && row_info_valid && row_item[0][25];

  // Keep the window flag of the last row taken
  reg row_last_win;
  always @* begin
    row_last_win = row_item[0][0];
    for (i = 1; i < LANES; i = i + 1) begin
      if (row_take[i]) begin
        row_last_win = row_item[i][0];
      end
    end
  end

  assign row_end_pop     = row_end;
  assign rows_done_valid = row_end;
  assign rows_done_entry = row_info_entry;
  assign row_win_load    = row_load && row_last_win;
  assign row_win_drop    = row_discard && row_last_win;
  assign row_win_taken   = row_out_pop && row_out_last_reg;
  assign row_hold_valid  = row_out_valid_reg;
  assign row_hold_entry  = row_out_entry_reg;

  reg [LANES-1:0] row_pop_lanes;
  always @* begin
    row_pop_lanes = {LANES{1'b0}};
    if (row_end) begin
      row_pop_lanes[row_rd_lane_reg] = 1'b1;
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if ((row_load || row_discard) && row_take[i]) begin
        row_pop_lanes[lane_at(row_rd_lane_reg, i[1:0])] = 1'b1;
      end
    end
  end

  assign row_lane_pop = row_pop_lanes;

  wire [2:0] row_pop_count = row_end ? 3'd1 : ((row_load || row_discard) ? row_take_count : 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      row_out_valid_reg <= 1'b0;
    end else if (row_load) begin
      row_out_valid_reg <= 1'b1;
    end else if (row_out_pop) begin
      row_out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (row_load) begin
      row_out_count_reg <= row_take_count;
      row_out_last_reg  <= row_last_win;
      row_out_info_reg  <= row_info_head;
      row_out_entry_reg <= row_info_entry;
      for (i = 0; i < LANES; i = i + 1) begin
        row_out_index_reg[i * `BW_VTX_W +: `BW_VTX_W] <= row_take[i] ? row_item[i][24:1] : {`BW_VTX_W{1'b0}};
      end
    end
  end

  assign m_row_valid    = row_out_valid_reg;
  assign m_row_count    = row_out_count_reg;
  assign m_row_index    = row_out_index_reg;
  assign m_row_win_last = row_out_last_reg;
  assign m_row_info     = row_out_info_reg;

  // Rows of each context in the queue. Rows of a killed context are no longer counted, because they
  // hold nothing for anyone and leave at the head without a transfer.
  reg  [11:0] row_count_reg [0:`BW_NCTX-1];
  reg  [`BW_NCTX-1:0] busy_next;
  wire [`BW_CTX_W-1:0] row_pop_ctx  = row_info_head[`BW_WUI_CTX];
  wire [`BW_CTX_W-1:0] row_out_ctx  = row_out_info_reg[`BW_WUI_CTX];
  wire row_taken  = row_push && row_lane_ready[row_wr_lane_reg];

  always @* begin
    for (i = 0; i < `BW_NCTX; i = i + 1) begin
      busy_next[i] = (row_count_reg[i] != 12'd0) ||
                     (row_out_valid_reg && (row_out_ctx == i[`BW_CTX_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      row_wr_lane_reg  <= 2'd0;
      row_rd_lane_reg  <= 2'd0;
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        row_count_reg[i]  <= 12'd0;
      end
    end else begin
      if (row_taken) begin
        row_wr_lane_reg <= row_wr_lane_reg + row_push_count[1:0];
      end
      row_rd_lane_reg <= row_rd_lane_reg + row_pop_count[1:0];

      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        row_count_reg[i] <= row_count_reg[i] +
                            ((row_taken && !ctx_kill[i] && (row_ctx == i[`BW_CTX_W-1:0])) ?
                             {9'd0, row_push_count} : 12'd0) -
                            ((!row_drop && (row_pop_ctx == i[`BW_CTX_W-1:0])) ? {9'd0, row_pop_count} : 12'd0);
        if (ctx_kill[i]) begin
          row_count_reg[i] <= 12'd0;
        end
      end
    end
  end

  assign busy = busy_next;

endmodule
