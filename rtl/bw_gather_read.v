// Input buffer and feature read path
`include "bw_defs.vh"

module bw_gather_read (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [5:0]                             geometry_stride,
    input  wire [11:0]                            geometry_mask,

    // Slot state from the row stage
    input  wire                                   window_ready,
    output wire [11:0]                            slot,
    input  wire                                   slot_ok,
    output wire                                   retire_window,
    output wire                                   retire_interval,
    output wire                                   retire_half,

    input  wire                                   s_edge_valid,
    output wire                                   s_edge_ready,
    input  wire                                   s_edge_marker,
    input  wire [`BW_VTX_W-1:0]                   s_edge_src,
    input  wire [`BW_VOFF_W-1:0]                  s_edge_dst,
    input  wire [15:0]                            s_edge_coef,
    input  wire                                   s_edge_self,
    input  wire                                   s_edge_run_first,
    input  wire                                   s_edge_run_last,
    input  wire                                   s_edge_dst_first,
    input  wire                                   s_edge_dst_last,
    input  wire                                   s_edge_win_last,
    input  wire [`BW_WUI_W-1:0]                   s_edge_info,

    // Buffer writes from the response queues
    input  wire                                   write0,
    input  wire [12:0]                            write0_addr,
    input  wire [`BW_DATA_W-1:0]                  write0_data,
    input  wire                                   write1,
    input  wire [12:0]                            write1_addr,
    input  wire [`BW_DATA_W-1:0]                  write1_data,

    output wire                                   m_feat_valid,
    input  wire                                   m_feat_ready,
    output wire                                   m_feat_marker,
    output wire [`BW_FEAT_BYTES*8-1:0]            m_feat_data,
    output wire [2:0]                             m_feat_chunk,
    output wire                                   m_feat_chunk_last,
    output wire [`BW_VTX_W-1:0]                   m_feat_src,
    output wire [`BW_VOFF_W-1:0]                  m_feat_dst,
    output wire [15:0]                            m_feat_coef,
    output wire                                   m_feat_self,
    output wire                                   m_feat_run_first,
    output wire                                   m_feat_run_last,
    output wire                                   m_feat_dst_first,
    output wire                                   m_feat_dst_last,
    output wire [`BW_WUI_W-1:0]                   m_feat_info,

    output wire [`BW_NCTX-1:0]                    busy_ctx
);

  localparam EDGE_W = `BW_VTX_W + `BW_VOFF_W + 16 + 5;
  localparam OUT_W  = `BW_FEAT_BYTES * 8;

  genvar g;
  integer i;

  // Edge register
  reg                 e1_valid_reg;
  reg                 e1_marker_reg;
  reg [EDGE_W-1:0]    e1_edge_reg;
  reg                 e1_win_last_reg;
  reg [`BW_WUI_W-1:0] e1_info_reg;
  reg [2:0]           e1_chunk_reg;

  // Slot, shift and chunk math need only the low bits of the row and offsets
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_VTX_W-1:0] e1_src    = e1_edge_reg[EDGE_W-1 -: `BW_VTX_W];
  wire [`BW_CTX_W-1:0] e1_ctx    = e1_info_reg[`BW_WUI_CTX];
  wire                 e1_killed = ctx_kill[e1_ctx];
  wire [11:0]          e1_bytes  = e1_info_reg[`BW_D_FMT] ? {e1_info_reg[`BW_D_FLEN_IN], 1'b0} :
                                                            {1'b0, e1_info_reg[`BW_D_FLEN_IN]};
  wire [11:0]          e1_bytes_up = e1_bytes + 12'd255;
  wire [3:0]           e1_chunk_max = e1_bytes_up[11:8] - 4'd1;
  wire [31:0]          e1_x_in   = e1_info_reg[`BW_D_X_IN];
  wire [11:0]          e1_left   = e1_bytes - {1'b0, e1_chunk_reg, 8'd0};
  wire [11:0]          e1_product = e1_src[5:0] * e1_bytes[5:0];
  wire [5:0]           e1_shift  = e1_product[5:0] + e1_x_in[5:0];
  wire [17:0]          e1_base_full = slot * geometry_stride;
  wire [12:0]          e1_start  = e1_base_full[12:0] + {8'd0, e1_chunk_reg, 2'b00};
  wire                 e1_chunk_last = ({1'b0, e1_chunk_reg} == e1_chunk_max);
  /* verilator lint_on UNUSEDSIGNAL */

  assign slot = e1_src[11:0] & geometry_mask;

  // Read stage and output register
  reg                 e2_valid_reg;
  reg                 e2_marker_reg;
  reg [EDGE_W-1:0]    e2_edge_reg;
  reg [`BW_WUI_W-1:0] e2_info_reg;
  reg [2:0]           e2_chunk_reg;
  reg                 e2_chunk_last_reg;
  reg [2:0]           e2_bank_reg;
  reg [5:0]           e2_shift_reg;
  reg [11:0]          e2_left_reg;

  reg                 e3_valid_reg;
  reg                 e3_marker_reg;
  reg [EDGE_W-1:0]    e3_edge_reg;
  reg [`BW_WUI_W-1:0] e3_info_reg;
  reg [2:0]           e3_chunk_reg;
  reg                 e3_chunk_last_reg;
  reg [OUT_W-1:0]     e3_data_reg;

  wire e2_move  = e2_valid_reg && (!e3_valid_reg || m_feat_ready);
  wire e2_free  = !e2_valid_reg || e2_move;

  // Issue a chunk once the row is in the buffer and its window's rows are placed
  wire edge_issue   = e1_valid_reg && !e1_marker_reg && !e1_killed && window_ready && slot_ok && e2_free;
  wire marker_issue = e1_valid_reg && e1_marker_reg && !e1_killed && e2_free;
  wire edge_drop    = e1_valid_reg && e1_killed && (!e1_win_last_reg || e1_marker_reg || window_ready);
  wire e1_finish    = (edge_issue && e1_chunk_last) || marker_issue || edge_drop;

  assign s_edge_ready    = rst_n && (!e1_valid_reg || e1_finish);
  assign retire_window   = e1_valid_reg && !e1_marker_reg && e1_win_last_reg &&
                           ((edge_issue && e1_chunk_last) || edge_drop);
  assign retire_interval = marker_issue && e1_info_reg[`BW_WUI_IV_CLOSE];
  assign retire_half     = e1_info_reg[`BW_WUI_HALF];

  // Buffer banks, eight beats wide so a chunk reads five consecutive beats at once
  wire [`BW_DATA_W-1:0] bank_rdata [0:7];

  generate
    for (g = 0; g < 8; g = g + 1) begin : g_bank
      wire [2:0]  lane  = g[2:0] - e1_start[2:0];
      /* verilator lint_off UNUSEDSIGNAL */
      wire [12:0] raddr = e1_start + {10'd0, lane};
      /* verilator lint_on UNUSEDSIGNAL */
      wire        we0   = write0 && (write0_addr[2:0] == g[2:0]);
      wire        we1   = write1 && (write1_addr[2:0] == g[2:0]);

      bw_ram_1r1w #(
        .WIDTH (`BW_DATA_W),
        .DEPTH (1024)
      ) u_bank (
        .clk   (clk),
        .re    (edge_issue && (lane <= 3'd4)),
        .raddr (raddr[12:3]),
        .rdata (bank_rdata[g]),
        .we    (we0 || we1),
        .waddr (we0 ? write0_addr[12:3] : write1_addr[12:3]),
        .wdata (we0 ? write0_data : write1_data)
      );
    end
  endgenerate

  // Rotate the five beats so the chunk starts at bit 0, and zero bytes past the row
  reg [5*`BW_DATA_W-1:0] e2_window;
  always @* begin
    for (i = 0; i < 5; i = i + 1) begin
      e2_window[i*`BW_DATA_W +: `BW_DATA_W] = bank_rdata[(e2_bank_reg + i[2:0]) & 3'd7];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [5*`BW_DATA_W-1:0] e2_shifted = e2_window >> {e2_shift_reg, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [OUT_W-1:0]        e2_keep;
  always @* begin
    for (i = 0; i < `BW_FEAT_BYTES; i = i + 1) begin
      e2_keep[i*8 +: 8] = (i < e2_left_reg) ? 8'hFF : 8'h00;
    end
  end
  wire [OUT_W-1:0] e2_data = e2_marker_reg ? {OUT_W{1'b0}} : (e2_shifted[OUT_W-1:0] & e2_keep);

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
      e3_valid_reg <= 1'b0;
    end else begin
      if (s_edge_valid && s_edge_ready) begin
        e1_valid_reg    <= 1'b1;
        e1_marker_reg   <= s_edge_marker;
        e1_edge_reg     <= {s_edge_src, s_edge_dst, s_edge_coef, s_edge_self, s_edge_run_first,
                            s_edge_run_last, s_edge_dst_first, s_edge_dst_last};
        e1_win_last_reg <= s_edge_win_last && !s_edge_marker;
        e1_info_reg     <= s_edge_info;
        e1_chunk_reg    <= 3'd0;
      end else if (e1_finish) begin
        e1_valid_reg <= 1'b0;
      end else if (edge_issue) begin
        e1_chunk_reg <= e1_chunk_reg + 3'd1;
      end

      if (edge_issue || marker_issue) begin
        e2_valid_reg      <= 1'b1;
        e2_marker_reg     <= e1_marker_reg;
        e2_edge_reg       <= e1_edge_reg;
        e2_info_reg       <= e1_info_reg;
        e2_chunk_reg      <= e1_marker_reg ? 3'd0 : e1_chunk_reg;
        e2_chunk_last_reg <= e1_marker_reg || e1_chunk_last;
        e2_bank_reg       <= e1_start[2:0];
        e2_shift_reg      <= e1_shift;
        e2_left_reg       <= e1_left;
      end else if (e2_move) begin
        e2_valid_reg <= 1'b0;
      end

      if (e2_move) begin
        e3_valid_reg      <= 1'b1;
        e3_marker_reg     <= e2_marker_reg;
        e3_edge_reg       <= e2_edge_reg;
        e3_info_reg       <= e2_info_reg;
        e3_chunk_reg      <= e2_chunk_reg;
        e3_chunk_last_reg <= e2_chunk_last_reg;
        e3_data_reg       <= e2_data;
      end else if (m_feat_ready) begin
        e3_valid_reg <= 1'b0;
      end
    end
  end

  assign m_feat_valid      = e3_valid_reg;
  assign m_feat_marker     = e3_marker_reg;
  assign m_feat_data       = e3_data_reg;
  assign m_feat_chunk      = e3_chunk_reg;
  assign m_feat_chunk_last = e3_chunk_last_reg;
  assign m_feat_src        = e3_edge_reg[EDGE_W-1 -: `BW_VTX_W];
  assign m_feat_dst        = e3_edge_reg[21 +: `BW_VOFF_W];
  assign m_feat_coef       = e3_edge_reg[5 +: 16];
  assign m_feat_self       = e3_edge_reg[4];
  assign m_feat_run_first  = e3_edge_reg[3];
  assign m_feat_run_last   = e3_edge_reg[2];
  assign m_feat_dst_first  = e3_edge_reg[1];
  assign m_feat_dst_last   = e3_edge_reg[0];
  assign m_feat_info       = e3_info_reg;

  // Contexts with an edge or marker in flight
  reg [`BW_NCTX-1:0] busy_next;
  always @* begin
    busy_next = {`BW_NCTX{1'b0}};
    if (e1_valid_reg) begin
      busy_next[e1_ctx] = 1'b1;
    end
    if (e2_valid_reg) begin
      busy_next[e2_info_reg[`BW_WUI_CTX]] = 1'b1;
    end
    if (e3_valid_reg) begin
      busy_next[e3_info_reg[`BW_WUI_CTX]] = 1'b1;
    end
  end

  assign busy_ctx = busy_next;

endmodule
