// Edge unit output queues
`include "bw_defs.vh"

module bw_edge_out (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Work unit being scanned
    input  wire [`BW_CTX_W-1:0]                   ctx,
    input  wire                                   start_push,
    input  wire [`BW_WUI_W-1:0]                   start_info,
    output wire                                   start_ready,

    // Consecutive items from the scan, lane 0 first
    input  wire                                   edge_push,
    input  wire [2:0]                             edge_push_count,
    input  wire [`BW_EDGE_LANES*57-1:0]           edge_push_items,
    output wire                                   edge_ready,
    output reg  [2:0]                             edge_room,
    input  wire                                   row_push,
    input  wire [2:0]                             row_push_count,
    input  wire [`BW_EDGE_LANES*27-1:0]           row_push_items,
    input  wire [`BW_CTX_W-1:0]                   row_ctx,
    output wire                                   row_space,
    input  wire                                   release_push,
    input  wire [13:0]                            release_push_item,
    output wire                                   release_ready,

    output wire                                   m_row_valid,
    input  wire                                   m_row_ready,
    output wire [2:0]                             m_row_count,
    output wire [`BW_ROW_LANES*`BW_VTX_W-1:0]     m_row_index,
    output wire                                   m_row_win_last,
    output wire [`BW_WUI_W-1:0]                   m_row_info,

    output wire                                   m_edge_valid,
    input  wire                                   m_edge_ready,
    output wire                                   m_edge_marker,
    output wire [2:0]                             m_edge_count,
    output wire [`BW_EDGE_LANES*`BW_VTX_W-1:0]    m_edge_src,
    output wire [`BW_EDGE_LANES*`BW_VOFF_W-1:0]   m_edge_dst,
    output wire [`BW_EDGE_LANES*16-1:0]           m_edge_coef,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_self,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_run_first,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_run_last,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_dst_first,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_dst_last,
    output wire                                   m_edge_win_last,
    output wire [`BW_WUI_W-1:0]                   m_edge_info,

    output wire [`BW_NCTX-1:0]                    busy
);

  localparam LANES      = `BW_EDGE_LANES;
  localparam ITEM_W     = 57;
  localparam ROW_W      = 27;
  localparam EDGE_DEPTH = 1024;
  localparam ROW_DEPTH  = 512;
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

  reg [1:0] edge_wr_lane_reg;
  reg [1:0] edge_rd_lane_reg;
  reg [1:0] row_wr_lane_reg;
  reg [1:0] row_rd_lane_reg;

  // Edge lanes: item k of the stream sits in lane k mod 4
  wire [LANES-1:0]  edge_lane_ready;
  wire [LANES-1:0]  edge_lane_valid;
  wire [ITEM_W-1:0] edge_lane_head [0:LANES-1];
  reg  [LANES-1:0]  edge_lane_push;
  reg  [ITEM_W-1:0] edge_lane_data [0:LANES-1];
  reg  [LANES-1:0]  edge_lane_pop;

  // Room for consecutive items from the write lane on
  always @* begin
    edge_room = 3'd0;
    for (i = LANES - 1; i >= 0; i = i - 1) begin
      if (edge_lane_ready[lane_at(edge_wr_lane_reg, i[1:0])]) begin
        edge_room = edge_room + 3'd1;
      end else begin
        edge_room = 3'd0;
      end
    end
  end

  assign edge_ready = edge_lane_ready[edge_wr_lane_reg];

  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      edge_lane_push[i] = 1'b0;
      edge_lane_data[i] = edge_push_items[0 +: ITEM_W];
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (edge_push && (i < edge_push_count)) begin
        edge_lane_push[lane_at(edge_wr_lane_reg, i[1:0])] = 1'b1;
        edge_lane_data[lane_at(edge_wr_lane_reg, i[1:0])] = edge_push_items[i * ITEM_W +: ITEM_W];
      end
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_edge_lane
      wire [$clog2(EDGE_DEPTH+1)-1:0] level_unused;
      bw_fifo #(
        .WIDTH (ITEM_W),
        .DEPTH (EDGE_DEPTH)
      ) u_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (edge_lane_push[g]),
        .s_ready (edge_lane_ready[g]),
        .s_data  (edge_lane_data[g]),
        .m_valid (edge_lane_valid[g]),
        .m_ready (edge_lane_pop[g]),
        .m_data  (edge_lane_head[g]),
        .level   (level_unused)
      );
    end
  endgenerate

  // Infos advance with the markers
  wire                 info_fifo_valid;
  wire [`BW_WUI_W-1:0] info_fifo_head;
  wire [2:0]           info_level_unused;
  wire                 marker_pop;
  wire                 edge_info_ready;
  wire                 row_info_ready;

  assign start_ready = edge_info_ready && row_info_ready;

  bw_fifo #(
    .WIDTH (`BW_WUI_W),
    .DEPTH (INFO_DEPTH)
  ) u_info_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (start_push && row_info_ready),
    .s_ready (edge_info_ready),
    .s_data  (start_info),
    .m_valid (info_fifo_valid),
    .m_ready (marker_pop),
    .m_data  (info_fifo_head),
    .level   (info_level_unused)
  );

  // Window releases wait for the window's last row to leave
  wire        release_valid;
  wire [13:0] release_head;
  wire [4:0]  release_level_unused;
  reg  [3:0]  rows_done_reg;
  reg  [12:0] released_reg;

  wire row_win_pop = m_row_valid && m_row_ready && m_row_win_last;
  wire release_pop = release_valid && (!release_head[13] || (rows_done_reg != 4'd0));

  bw_fifo #(
    .WIDTH (14),
    .DEPTH (16)
  ) u_release_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (release_push),
    .s_ready (release_ready),
    .s_data  (release_push_item),
    .m_valid (release_valid),
    .m_ready (release_pop),
    .m_data  (release_head),
    .level   (release_level_unused)
  );

  // Gather consecutive released edges of one window into a transfer
  reg [ITEM_W-1:0] lane_item [0:LANES-1];
  reg [LANES-1:0]  lane_have;
  reg [LANES-1:0]  lane_take;
  reg [2:0]        take_count;
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_item[i] = edge_lane_head[lane_at(edge_rd_lane_reg, i[1:0])];
      lane_have[i] = edge_lane_valid[lane_at(edge_rd_lane_reg, i[1:0])] && (released_reg > {10'd0, i[2:0]});
    end
    lane_take[0] = lane_have[0] && info_fifo_valid;
    for (i = 1; i < LANES; i = i + 1) begin
      lane_take[i] = lane_take[i-1] && lane_have[i] && !lane_item[i][56] &&
                     !lane_item[i-1][56] && !lane_item[i-1][0];
    end
    take_count = 3'd0;
    for (i = 0; i < LANES; i = i + 1) begin
      take_count = take_count + {2'd0, lane_take[i]};
    end
  end

  // Transfer register, loaded whole so a shown transfer never grows
  reg                       out_valid_reg;
  reg                       out_marker_reg;
  reg [2:0]                 out_count_reg;
  reg [LANES*ITEM_W-1:0]    out_items_reg;

  wire edge_pop = m_edge_valid && m_edge_ready;
  wire load     = lane_take[0] && (!out_valid_reg || edge_pop);

  assign marker_pop = edge_pop && out_marker_reg;

  always @* begin
    edge_lane_pop = {LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (load && lane_take[i]) begin
        edge_lane_pop[lane_at(edge_rd_lane_reg, i[1:0])] = 1'b1;
      end
    end
  end

  // Keep the window flag of the last lane taken
  reg last_win;
  always @* begin
    last_win = lane_item[0][0];
    for (i = 1; i < LANES; i = i + 1) begin
      if (lane_take[i]) begin
        last_win = lane_item[i][0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (load) begin
      out_valid_reg <= 1'b1;
    end else if (edge_pop) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_marker_reg <= lane_item[0][56];
      out_count_reg  <= lane_item[0][56] ? 3'd0 : take_count;
      for (i = 0; i < LANES; i = i + 1) begin
        out_items_reg[i * ITEM_W +: ITEM_W] <= {lane_item[i][ITEM_W-1:1], last_win};
      end
    end
  end

  assign m_edge_valid    = out_valid_reg;
  assign m_edge_marker   = out_marker_reg;
  assign m_edge_count    = out_count_reg;
  assign m_edge_win_last = out_items_reg[0];
  assign m_edge_info     = info_fifo_head;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_edge_fields
      assign m_edge_src[g * `BW_VTX_W +: `BW_VTX_W]    = out_items_reg[g * ITEM_W + 32 +: 24];
      assign m_edge_dst[g * `BW_VOFF_W +: `BW_VOFF_W]  = out_items_reg[g * ITEM_W + 22 +: 10];
      assign m_edge_coef[g * 16 +: 16]                 = out_items_reg[g * ITEM_W + 6 +: 16];
      assign m_edge_self[g]                            = out_items_reg[g * ITEM_W + 5];
      assign m_edge_run_first[g]                       = out_items_reg[g * ITEM_W + 4];
      assign m_edge_run_last[g]                        = out_items_reg[g * ITEM_W + 3];
      assign m_edge_dst_first[g]                       = out_items_reg[g * ITEM_W + 2];
      assign m_edge_dst_last[g]                        = out_items_reg[g * ITEM_W + 1];
    end
  endgenerate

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
  wire [2:0]           row_info_level_unused;
  wire                 row_end_pop;

  bw_fifo #(
    .WIDTH (`BW_WUI_W),
    .DEPTH (INFO_DEPTH)
  ) u_row_info_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (start_push && edge_info_ready),
    .s_ready (row_info_ready),
    .s_data  (start_info),
    .m_valid (row_info_valid),
    .m_ready (row_end_pop),
    .m_data  (row_info_head),
    .level   (row_info_level_unused)
  );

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

  // Row transfer register, loaded whole like the edge transfer
  reg                        row_out_valid_reg;
  reg [2:0]                  row_out_count_reg;
  reg [LANES*`BW_VTX_W-1:0]  row_out_index_reg;
  reg                        row_out_last_reg;
  reg [`BW_WUI_W-1:0]        row_out_info_reg;

  wire row_out_pop = row_out_valid_reg && m_row_ready;
  wire row_load    = row_take[0] && (!row_out_valid_reg || row_out_pop);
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

  assign row_end_pop = row_end;

  reg [LANES-1:0] row_pop_lanes;
  always @* begin
    row_pop_lanes = {LANES{1'b0}};
    if (row_end) begin
      row_pop_lanes[row_rd_lane_reg] = 1'b1;
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (row_load && row_take[i]) begin
        row_pop_lanes[lane_at(row_rd_lane_reg, i[1:0])] = 1'b1;
      end
    end
  end

  assign row_lane_pop = row_pop_lanes;

  wire [2:0] row_pop_count = row_end ? 3'd1 : (row_load ? row_take_count : 3'd0);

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

  // Items of each context in the queues
  reg  [12:0] edge_count_reg [0:`BW_NCTX-1];
  reg  [11:0] row_count_reg [0:`BW_NCTX-1];
  reg  [`BW_NCTX-1:0] busy_next;
  wire [`BW_CTX_W-1:0] push_ctx     = ctx;
  wire [`BW_CTX_W-1:0] edge_pop_ctx = info_fifo_head[`BW_WUI_CTX];
  wire [`BW_CTX_W-1:0] row_pop_ctx  = row_info_head[`BW_WUI_CTX];
  wire [`BW_CTX_W-1:0] row_out_ctx  = row_out_info_reg[`BW_WUI_CTX];
  wire edge_taken = edge_push && edge_ready;
  wire [2:0] edge_pop_items = out_marker_reg ? 3'd1 : out_count_reg;
  wire row_taken  = row_push && row_lane_ready[row_wr_lane_reg];

  always @* begin
    for (i = 0; i < `BW_NCTX; i = i + 1) begin
      busy_next[i] = (edge_count_reg[i] != 13'd0) || (row_count_reg[i] != 12'd0) ||
                     (row_out_valid_reg && (row_out_ctx == i[`BW_CTX_W-1:0]));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      edge_wr_lane_reg <= 2'd0;
      edge_rd_lane_reg <= 2'd0;
      row_wr_lane_reg  <= 2'd0;
      row_rd_lane_reg  <= 2'd0;
      rows_done_reg    <= 4'd0;
      released_reg     <= 13'd0;
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        edge_count_reg[i] <= 13'd0;
        row_count_reg[i]  <= 12'd0;
      end
    end else begin
      if (edge_taken) begin
        edge_wr_lane_reg <= edge_wr_lane_reg + edge_push_count[1:0];
      end
      if (load) begin
        edge_rd_lane_reg <= edge_rd_lane_reg + take_count[1:0];
      end
      if (row_taken) begin
        row_wr_lane_reg <= row_wr_lane_reg + row_push_count[1:0];
      end
      row_rd_lane_reg <= row_rd_lane_reg + row_pop_count[1:0];

      rows_done_reg <= rows_done_reg + (row_win_pop ? 4'd1 : 4'd0) -
                       ((release_pop && release_head[13]) ? 4'd1 : 4'd0);
      released_reg  <= released_reg + (release_pop ? release_head[12:0] : 13'd0) -
                       (load ? {10'd0, take_count} : 13'd0);

      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        edge_count_reg[i] <= edge_count_reg[i] +
                             ((edge_taken && (push_ctx == i[`BW_CTX_W-1:0])) ? {10'd0, edge_push_count} : 13'd0) -
                             ((edge_pop && (edge_pop_ctx == i[`BW_CTX_W-1:0])) ? {10'd0, edge_pop_items} : 13'd0);
        row_count_reg[i]  <= row_count_reg[i] +
                             ((row_taken && (row_ctx == i[`BW_CTX_W-1:0])) ? {9'd0, row_push_count} : 12'd0) -
                             ((row_pop_ctx == i[`BW_CTX_W-1:0]) ? {9'd0, row_pop_count} : 12'd0);
      end
    end
  end

  assign busy = busy_next;

endmodule
