// One-read one-write RAM tiled from PDK register files

module bw_macro_1r1w #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_ADDR_W = 7;
  localparam ADDR_W = $clog2(DEPTH);
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_WIDTH = COLUMNS * MACRO_WIDTH;

  wire [MACRO_ADDR_W-1:0] macro_raddr;
  wire [MACRO_ADDR_W-1:0] macro_waddr;
  wire [       ROW_W-1:0] read_row;
  wire [       ROW_W-1:0] write_row;
  wire [   PAD_WIDTH-1:0] wdata_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, wdata};
  wire [   PAD_WIDTH-1:0] row_rdata                                         [0:ROWS-1];

  reg  [       ROW_W-1:0] read_row_reg;

  // Split the addresses into macro row and word
  generate
    if (ADDR_W > MACRO_ADDR_W) begin : g_rows
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign read_row    = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row   = waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_raddr = {{(MACRO_ADDR_W - ADDR_W){1'b0}}, raddr};
      assign macro_waddr = {{(MACRO_ADDR_W - ADDR_W){1'b0}}, waddr};
      assign read_row    = {ROW_W{1'b0}};
      assign write_row   = {ROW_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (re) begin
      read_row_reg <= read_row;
    end
  end

  assign rdata = row_rdata[read_row_reg][WIDTH-1:0];

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : g_row
      wire row_re = re && (read_row == r);
      wire row_we = we && (write_row == r);

      for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_re),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk),
            .wen_in   (row_we),
            .waddr_in (macro_waddr),
            .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
        );
      end
    end
  endgenerate

endmodule
