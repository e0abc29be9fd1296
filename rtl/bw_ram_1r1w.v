// One-read one-write RAM wrapper

module bw_ram_1r1w #(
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

`ifdef BW_MACROS
  localparam USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      bw_macro_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_macro (
          .clk  (clk),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata)
      );
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      // Read before write on a shared address
      always @(posedge clk) begin
        if (re) begin
          rdata_reg <= mem[raddr];
        end
        if (we) begin
          mem[waddr] <= wdata;
        end
      end
    end
  endgenerate

endmodule
