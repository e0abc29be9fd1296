// Lowest key of several fault reports
`include "bw_defs.vh"

module bw_host_fault #(
    parameter N      = 8,
    parameter CODE_W = `BW_FAULT_W
) (
    input  wire [        N-1:0] s_valid,
    input  wire [ N*CODE_W-1:0] s_code,
    input  wire [N*`BW_ADDR_W-1:0] s_addr,
    output wire                 m_valid,
    output wire [   CODE_W-1:0] m_code,
    output wire [`BW_ADDR_W-1:0] m_addr
);

  localparam ADDR_W = `BW_ADDR_W;

  // Compare every pair of reports at once and pick the winner one-hot
  // A report wins when no valid report below it has a lower or equal code and none above
  // it has a lower code, so the lowest code wins and the lowest report breaks a tie. The
  // codes then meet one compare and an AND-OR select, instead of three compares in a row.
  wire [N-1:0] win;

  genvar i;
  genvar j;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_report
      wire [N-1:0] beaten;

      for (j = 0; j < N; j = j + 1) begin : g_other
        if (j < i) begin : g_below
          assign beaten[j] = s_valid[j] && (s_code[j*CODE_W+:CODE_W] <= s_code[i*CODE_W+:CODE_W]);
        end else if (j > i) begin : g_above
          assign beaten[j] = s_valid[j] && (s_code[j*CODE_W+:CODE_W] < s_code[i*CODE_W+:CODE_W]);
        end else begin : g_self
          assign beaten[j] = 1'b0;
        end
      end

      assign win[i] = s_valid[i] && (beaten == {N{1'b0}});
    end
  endgenerate

  // Select the winning code and address
  reg [CODE_W-1:0] code;
  reg [ADDR_W-1:0] addr;
  integer report;

  always @* begin
    code = {CODE_W{1'b0}};
    addr = {ADDR_W{1'b0}};
    for (report = 0; report < N; report = report + 1) begin
      code = code | ({CODE_W{win[report]}} & s_code[report*CODE_W+:CODE_W]);
      addr = addr | ({ADDR_W{win[report]}} & s_addr[report*ADDR_W+:ADDR_W]);
    end
  end

  assign m_valid = s_valid != {N{1'b0}};
  assign m_code  = code;
  assign m_addr  = addr;

endmodule
