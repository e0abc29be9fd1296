// Single-port RAM wrapper

module bw_ram_sp #(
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

`ifdef BW_MACROS
  localparam USE_MACROS = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macro
      bw_macro_sp #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_macro (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      assign rdata = rdata_reg;

      // Write or read one word
      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end
    end
  endgenerate

endmodule
