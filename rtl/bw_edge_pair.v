// Edge region RAM with paired beat reads

module bw_edge_pair #(
    parameter WIDTH = 512,
    parameter DEPTH = 2112
) (
    input  wire                     clk,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata,
    output wire [        WIDTH-1:0] rdata_next,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam HALF   = DEPTH / 2;
  localparam HALF_W = $clog2(HALF);
  localparam [31:0] HALF_WORD = HALF;
  localparam [HALF_W:0] HALF_ADDR = HALF_WORD[HALF_W:0];

  // Even beats in one bank and odd beats in the other, so any two neighbours read together
  wire [HALF_W:0]   even_full  = raddr[ADDR_W-1:1] + {{(HALF_W){1'b0}}, raddr[0]};
  wire [HALF_W-1:0] odd_addr   = raddr[ADDR_W-1:1];
  wire [HALF_W-1:0] write_addr = waddr[ADDR_W-1:1];

  // Wrap the beat after the last one to the first, which the reader never uses
  wire [HALF_W-1:0] even_addr = (even_full == HALF_ADDR) ? {HALF_W{1'b0}} : even_full[HALF_W-1:0];

  wire [WIDTH-1:0] even_rdata;
  wire [WIDTH-1:0] odd_rdata;
  reg              odd_first_reg;

  bw_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (HALF)
  ) u_even (
    .clk   (clk),
    .re    (re),
    .raddr (even_addr),
    .rdata (even_rdata),
    .we    (we && !waddr[0]),
    .waddr (write_addr),
    .wdata (wdata)
  );

  bw_ram_1r1w #(
    .WIDTH (WIDTH),
    .DEPTH (HALF)
  ) u_odd (
    .clk   (clk),
    .re    (re),
    .raddr (odd_addr),
    .rdata (odd_rdata),
    .we    (we && waddr[0]),
    .waddr (write_addr),
    .wdata (wdata)
  );

  // Track which bank holds the addressed beat
  always @(posedge clk) begin
    if (re) begin
      odd_first_reg <= raddr[0];
    end
  end

  assign rdata      = odd_first_reg ? odd_rdata : even_rdata;
  assign rdata_next = odd_first_reg ? even_rdata : odd_rdata;

endmodule
