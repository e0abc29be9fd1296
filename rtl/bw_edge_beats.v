// Edge region beat window
`include "bw_defs.vh"

module bw_edge_beats #(
    parameter BEAT_W = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,

    // Start over at a beat, and move the window on by one beat
    input  wire                    restart,
    input  wire [BEAT_W-1:0]       restart_beat,
    input  wire                    shift,

    // Region RAM
    output wire                    re,
    output wire [BEAT_W-1:0]       raddr,
    input  wire [`BW_DATA_W-1:0]   rdata,

    // Two beats at hand, the lower first
    output wire                    ready,
    output wire [2*`BW_DATA_W-1:0] window
);

  // Three beats: two at hand and one fetched ahead
  reg [`BW_DATA_W-1:0] beat_reg [0:2];
  reg [1:0]            valid_reg;
  reg                  pending_reg;
  reg [BEAT_W-1:0]     next_beat_reg;

  wire       arrive  = pending_reg && !restart;
  wire [1:0] kept    = valid_reg - {1'b0, shift};
  wire [1:0] owed    = kept + {1'b0, arrive};

  // Fetch without regard to the shift of this cycle, which comes late. A shift then waits one
  // cycle for its refill, and the reader shifts at most once in four cycles.
  wire [1:0] held    = valid_reg + {1'b0, arrive};

  assign re     = !restart && (held != 2'd3);
  assign raddr  = next_beat_reg;
  assign ready  = (valid_reg >= 2'd2);
  assign window = {beat_reg[1], beat_reg[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 2'd0;
      pending_reg <= 1'b0;
    end else if (restart) begin
      valid_reg     <= 2'd0;
      pending_reg   <= 1'b0;
      next_beat_reg <= restart_beat;
    end else begin
      // Move the window, then put the arriving beat behind the kept ones
      if (shift) begin
        beat_reg[0] <= beat_reg[1];
        beat_reg[1] <= beat_reg[2];
      end
      if (arrive) begin
        beat_reg[kept] <= rdata;
      end
      valid_reg   <= owed;
      pending_reg <= re;
      if (re) begin
        next_beat_reg <= next_beat_reg + {{(BEAT_W-1){1'b0}}, 1'b1};
      end
    end
  end

endmodule
