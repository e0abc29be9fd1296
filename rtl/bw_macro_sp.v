// Single-port RAM tiled from PDK macros

module bw_macro_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // Pick the macro: wide words, deep narrow words, or the rest
  localparam KIND_WIDE = 0;
  localparam KIND_DEEP = 1;
  localparam KIND_NARROW = 2;
  localparam KIND = (WIDTH >= 128) ? KIND_WIDE : (DEPTH >= 1024) ? KIND_DEEP : KIND_NARROW;

  localparam MACRO_WIDTH = (KIND == KIND_WIDE) ? 256 : (KIND == KIND_DEEP) ? 39 : 32;
  localparam MACRO_DEPTH = (KIND == KIND_DEEP) ? 2048 : 256;
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ADDR_W = $clog2(DEPTH);
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLUMNS * MACRO_WIDTH;

  wire [MACRO_ADDR_W-1:0] macro_addr;
  wire [       ROW_W-1:0] row;
  wire [   PAD_WIDTH-1:0] wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
  wire [   PAD_WIDTH-1:0] row_rdata                                         [0:ROWS-1];

  reg  [       ROW_W-1:0] read_row_reg;

  // Split the address into macro row and word
  generate
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row        = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
      assign row        = {ROW_W{1'b0}};
    end
  endgenerate

  // Hold the row of the last read, so a write leaves rdata unchanged
  always @(posedge clk) begin
    if (en && !we) begin
      read_row_reg <= row;
    end
  end

  assign rdata = row_rdata[read_row_reg][WIDTH-1:0];

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_en = en && (row == r);

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        if (KIND == KIND_WIDE) begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == KIND_DEEP) begin : g_deep
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end
  endgenerate

endmodule
