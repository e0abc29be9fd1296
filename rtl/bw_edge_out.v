// Edge unit output queues
`include "bw_defs.vh"

module bw_edge_out (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Work unit being scanned
    input  wire [`BW_WUI_W-1:0]                   info,
    input  wire                                   start_push,
    input  wire [`BW_WUI_W-1:0]                   start_info,
    output wire                                   start_ready,

    // Items from the scan
    input  wire                                   edge_push,
    input  wire [56:0]                            edge_push_item,
    output wire                                   edge_ready,
    input  wire                                   row_push,
    input  wire [24:0]                            row_push_item,
    output wire                                   row_ready,
    input  wire                                   release_push,
    input  wire [13:0]                            release_push_item,
    output wire                                   release_ready,

    output wire                                   m_row_valid,
    input  wire                                   m_row_ready,
    output wire [`BW_VTX_W-1:0]                   m_row_index,
    output wire                                   m_row_win_last,
    output wire [`BW_WUI_W-1:0]                   m_row_info,

    output wire                                   m_edge_valid,
    input  wire                                   m_edge_ready,
    output wire                                   m_edge_marker,
    output wire [`BW_VTX_W-1:0]                   m_edge_src,
    output wire [`BW_VOFF_W-1:0]                  m_edge_dst,
    output wire [15:0]                            m_edge_coef,
    output wire                                   m_edge_self,
    output wire                                   m_edge_run_first,
    output wire                                   m_edge_run_last,
    output wire                                   m_edge_dst_first,
    output wire                                   m_edge_dst_last,
    output wire                                   m_edge_win_last,
    output wire [`BW_WUI_W-1:0]                   m_edge_info,

    output wire [`BW_NCTX-1:0]                    busy
);

  localparam ITEM_W     = 57;
  localparam EDGE_DEPTH = 4096;
  localparam ROW_DEPTH  = 8;
  localparam INFO_DEPTH = 4;

  integer i;

  wire              edge_fifo_valid;
  wire [ITEM_W-1:0] edge_fifo_item;
  wire              edge_pop;
  wire              row_fifo_valid;
  wire [`BW_WUI_W+24:0] row_fifo_item;
  wire              info_fifo_valid;
  wire [`BW_WUI_W-1:0] info_fifo_head;
  reg  [12:0]       released_reg;

  wire [12:0] edge_level_unused;
  wire [3:0]  row_level_unused;
  wire [2:0]  info_level_unused;

  bw_fifo #(
    .WIDTH (ITEM_W),
    .DEPTH (EDGE_DEPTH)
  ) u_edge_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (edge_push),
    .s_ready (edge_ready),
    .s_data  (edge_push_item),
    .m_valid (edge_fifo_valid),
    .m_ready (edge_pop),
    .m_data  (edge_fifo_item),
    .level   (edge_level_unused)
  );

  bw_fifo #(
    .WIDTH (`BW_WUI_W + 25),
    .DEPTH (ROW_DEPTH)
  ) u_row_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (row_push),
    .s_ready (row_ready),
    .s_data  ({info, row_push_item}),
    .m_valid (row_fifo_valid),
    .m_ready (m_row_ready),
    .m_data  (row_fifo_item),
    .level   (row_level_unused)
  );

  // Infos advance with the markers
  bw_fifo #(
    .WIDTH (`BW_WUI_W),
    .DEPTH (INFO_DEPTH)
  ) u_info_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (start_push),
    .s_ready (start_ready),
    .s_data  (start_info),
    .m_valid (info_fifo_valid),
    .m_ready (edge_pop && edge_fifo_item[56]),
    .m_data  (info_fifo_head),
    .level   (info_level_unused)
  );

  // Window releases wait for the window's last row to leave
  wire        release_valid;
  wire [13:0] release_head;
  wire [4:0]  release_level_unused;
  reg  [3:0]  rows_done_reg;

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

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_done_reg <= 4'd0;
      released_reg  <= 13'd0;
    end else begin
      rows_done_reg <= rows_done_reg + (row_win_pop ? 4'd1 : 4'd0) -
                       ((release_pop && release_head[13]) ? 4'd1 : 4'd0);
      released_reg  <= released_reg + (release_pop ? release_head[12:0] : 13'd0) -
                       (edge_pop ? 13'd1 : 13'd0);
    end
  end

  // Release only whole windows whose rows have left, so a row always goes out before its edges
  assign m_edge_valid     = edge_fifo_valid && info_fifo_valid && (released_reg != 13'd0);
  assign edge_pop         = m_edge_valid && m_edge_ready;
  assign m_edge_marker    = edge_fifo_item[56];
  assign m_edge_src       = edge_fifo_item[55:32];
  assign m_edge_dst       = edge_fifo_item[31:22];
  assign m_edge_coef      = edge_fifo_item[21:6];
  assign m_edge_self      = edge_fifo_item[5];
  assign m_edge_run_first = edge_fifo_item[4];
  assign m_edge_run_last  = edge_fifo_item[3];
  assign m_edge_dst_first = edge_fifo_item[2];
  assign m_edge_dst_last  = edge_fifo_item[1];
  assign m_edge_win_last  = edge_fifo_item[0];
  assign m_edge_info      = info_fifo_head;

  assign m_row_valid    = row_fifo_valid;
  assign m_row_index    = row_fifo_item[24:1];
  assign m_row_win_last = row_fifo_item[0];
  assign m_row_info     = row_fifo_item[`BW_WUI_W+24:25];

  // Items of each context in the queues
  reg  [12:0] edge_count_reg [0:`BW_NCTX-1];
  reg  [3:0]  row_count_reg [0:`BW_NCTX-1];
  reg  [`BW_NCTX-1:0] busy_next;
  wire [`BW_CTX_W-1:0] push_ctx     = info[`BW_WUI_CTX];
  wire [`BW_CTX_W-1:0] edge_pop_ctx = info_fifo_head[`BW_WUI_CTX];
  wire [`BW_CTX_W-1:0] row_pop_ctx  = row_fifo_item[25 + 512 +: `BW_CTX_W];
  wire row_pop    = m_row_valid && m_row_ready;
  wire edge_taken = edge_push && edge_ready;
  wire row_taken  = row_push && row_ready;

  always @* begin
    for (i = 0; i < `BW_NCTX; i = i + 1) begin
      busy_next[i] = (edge_count_reg[i] != 13'd0) || (row_count_reg[i] != 4'd0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        edge_count_reg[i] <= 13'd0;
        row_count_reg[i]  <= 4'd0;
      end
    end else begin
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        edge_count_reg[i] <= edge_count_reg[i] + ((edge_taken && (push_ctx == i[`BW_CTX_W-1:0])) ? 13'd1 : 13'd0) -
                             ((edge_pop && (edge_pop_ctx == i[`BW_CTX_W-1:0])) ? 13'd1 : 13'd0);
        row_count_reg[i]  <= row_count_reg[i] + ((row_taken && (push_ctx == i[`BW_CTX_W-1:0])) ? 4'd1 : 4'd0) -
                             ((row_pop && (row_pop_ctx == i[`BW_CTX_W-1:0])) ? 4'd1 : 4'd0);
      end
    end
  end

  assign busy = busy_next;

endmodule
