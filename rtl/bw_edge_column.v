// Edge column state
`include "bw_defs.vh"

module bw_edge_column (
    input  wire        clk,

    // Column state RAM
    // Column bits above the column count stay zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        col_re,
    input  wire [9:0]  col_raddr,
    input  wire        col_we,
    input  wire [9:0]  col_waddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [83:0] col_wdata,

    // State of the prefetched column, read the cycle before
    output wire [12:0] column_cursor,
    output wire [12:0] column_end,
    output wire [23:0] column_head,
    output wire        column_self,
    output wire        column_started,
    output wire [15:0] column_selfcoef,

    // First term of the prefetched column in the open window
    input  wire [9:0]  column,
    input  wire [23:0] first_v,
    input  wire [9:0]  iv_base,
    input  wire [24:0] window_end,
    input  wire        coef_on,
    input  wire [15:0] fixed_self_coef,
    output wire        first_real_ok,
    output wire        first_self_ok,
    output wire [23:0] first_src,
    output wire [12:0] first_cursor,
    output wire [56:0] first_item
);

  localparam COLUMNS = `BW_EDGE_COLUMNS;
  localparam COL_W   = $clog2(COLUMNS);

  wire [83:0] col_rdata;

  // Hold one entry per column of the largest work unit
  bw_ram_1r1w #(
    .WIDTH (84),
    .DEPTH (COLUMNS)
  ) u_column_ram (
    .clk   (clk),
    .re    (col_re),
    .raddr (col_raddr[COL_W-1:0]),
    .rdata (col_rdata),
    .we    (col_we),
    .waddr (col_waddr[COL_W-1:0]),
    .wdata (col_wdata)
  );

  wire [15:0] column_coef = col_rdata[83:68];

  assign column_cursor   = col_rdata[12:0];
  assign column_end      = col_rdata[25:13];
  assign column_head     = col_rdata[49:26];
  assign column_self     = col_rdata[50];
  assign column_started  = col_rdata[51];
  assign column_selfcoef = col_rdata[67:52];

  // Take the self edge first when it lies at or below the first real row
  wire [23:0] vertex    = first_v + {14'd0, column};
  wire        have_real = (column_cursor != column_end);
  assign first_real_ok = have_real && ({1'b0, column_head} <= window_end);
  assign first_self_ok = column_self && ({1'b0, vertex} <= window_end) &&
                         (!first_real_ok || (vertex <= column_head));

  wire [15:0] self_coef = coef_on ? column_selfcoef : fixed_self_coef;
  wire [15:0] coef      = first_self_ok ? self_coef : (coef_on ? column_coef : 16'd0);
  wire [9:0]  dst       = vertex[9:0] - iv_base;

  assign first_src    = first_self_ok ? vertex : column_head;
  assign first_cursor = first_self_ok ? column_cursor : column_cursor + 13'd1;
  assign first_item   = {1'b0, first_src, dst, coef, first_self_ok, 1'b1, 1'b0, !column_started, 1'b0, 1'b0};

endmodule
