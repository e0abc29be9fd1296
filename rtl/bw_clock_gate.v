// Clock gate

module bw_clock_gate (
    input  wire clk,
    input  wire en,
    input  wire test_en,
    output wire gclk
);

  reg enable_latch;

  // Hold the enable through the high phase
  always @* begin
    if (!clk) begin
      enable_latch = en | test_en;
    end
  end

  assign gclk = clk & enable_latch;

endmodule
