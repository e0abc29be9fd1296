// Lowest fault code of eight reports
`include "bw_defs.vh"

module bw_host_fault (
    input  wire [              7:0] s_valid,
    input  wire [8*`BW_FAULT_W-1:0] s_code,
    input  wire [ 8*`BW_ADDR_W-1:0] s_addr,
    output wire                     m_valid,
    output wire [  `BW_FAULT_W-1:0] m_code,
    output wire [   `BW_ADDR_W-1:0] m_addr
);

  localparam CODE_W = `BW_FAULT_W;
  localparam ADDR_W = `BW_ADDR_W;

  // Compare in a balanced tree of three levels to keep the path short
  wire [         3:0] pair_valid;
  wire [4*CODE_W-1:0] pair_code;
  wire [4*ADDR_W-1:0] pair_addr;
  wire [         1:0] quad_valid;
  wire [2*CODE_W-1:0] quad_code;
  wire [2*ADDR_W-1:0] quad_addr;

  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_pair
      wire              low_valid = s_valid[2*i];
      wire              high_valid = s_valid[2*i+1];
      wire [CODE_W-1:0] low_code = s_code[2*i*CODE_W+:CODE_W];
      wire [CODE_W-1:0] high_code = s_code[(2*i+1)*CODE_W+:CODE_W];
      wire              take_high = high_valid && (!low_valid || (high_code < low_code));

      assign pair_valid[i] = low_valid || high_valid;
      assign pair_code[i*CODE_W+:CODE_W] = take_high ? high_code : low_code;
      assign pair_addr[i*ADDR_W +: ADDR_W] = take_high ? s_addr[(2*i+1)*ADDR_W +: ADDR_W]
                                                       : s_addr[2*i*ADDR_W +: ADDR_W];
    end

    for (i = 0; i < 2; i = i + 1) begin : g_quad
      wire              low_valid = pair_valid[2*i];
      wire              high_valid = pair_valid[2*i+1];
      wire [CODE_W-1:0] low_code = pair_code[2*i*CODE_W+:CODE_W];
      wire [CODE_W-1:0] high_code = pair_code[(2*i+1)*CODE_W+:CODE_W];
      wire              take_high = high_valid && (!low_valid || (high_code < low_code));

      assign quad_valid[i] = low_valid || high_valid;
      assign quad_code[i*CODE_W+:CODE_W] = take_high ? high_code : low_code;
      assign quad_addr[i*ADDR_W +: ADDR_W] = take_high ? pair_addr[(2*i+1)*ADDR_W +: ADDR_W]
                                                       : pair_addr[2*i*ADDR_W +: ADDR_W];
    end
  endgenerate

  wire take_upper = quad_valid[1] &&
                    (!quad_valid[0] || (quad_code[CODE_W +: CODE_W] < quad_code[0 +: CODE_W]));

  assign m_valid = quad_valid[0] || quad_valid[1];
  assign m_code  = take_upper ? quad_code[CODE_W+:CODE_W] : quad_code[0+:CODE_W];
  assign m_addr  = take_upper ? quad_addr[ADDR_W+:ADDR_W] : quad_addr[0+:ADDR_W];

endmodule
