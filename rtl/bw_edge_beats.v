// Edge region beat window
`include "bw_defs.vh"

module bw_edge_beats #(
    parameter BEAT_W = 12,
    parameter WIDTH  = `BW_DATA_W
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
    input  wire [WIDTH-1:0]        rdata,

    // Two beats at hand, the lower first
    output wire                    ready,
    output wire [2*WIDTH-1:0]      window
);

  // Three beats in a ring: two at hand and one fetched ahead. A shift moves only the head, so the
  // late shift of the reader never reaches the beat registers.
  reg [WIDTH-1:0]      beat_reg [0:2];
  reg [1:0]            head_reg;
  reg [1:0]            valid_reg;
  reg                  pending_reg;
  reg [BEAT_W-1:0]     next_beat_reg;

  wire       arrive  = pending_reg && !restart;
  wire [1:0] kept    = valid_reg - {1'b0, shift};
  wire [1:0] owed    = kept + {1'b0, arrive};

  // Fetch without regard to the shift of this cycle, which comes late. A shift then waits one
  // cycle for its refill, and the reader shifts at most once in four cycles.
  wire [1:0] held    = valid_reg + {1'b0, arrive};

  // Ring positions of the second beat and of the arriving beat
  wire [1:0] second  = (head_reg == 2'd2) ? 2'd0 : head_reg + 2'd1;
  wire [2:0] fill    = {1'b0, head_reg} + {1'b0, valid_reg};
  wire [1:0] slot    = (fill >= 3'd3) ? fill[1:0] - 2'd3 : fill[1:0];

  assign re     = !restart && (held != 2'd3);
  assign raddr  = next_beat_reg;
  assign ready  = (valid_reg >= 2'd2);
  assign window = {beat_reg[second], beat_reg[head_reg]};

  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg    <= 2'd0;
      valid_reg   <= 2'd0;
      pending_reg <= 1'b0;
    end else if (restart) begin
      head_reg      <= 2'd0;
      valid_reg     <= 2'd0;
      pending_reg   <= 1'b0;
      next_beat_reg <= restart_beat;
    end else begin
      if (shift) begin
        head_reg <= second;
      end
      valid_reg   <= owed;
      pending_reg <= re;
      if (re) begin
        next_beat_reg <= next_beat_reg + {{(BEAT_W-1){1'b0}}, 1'b1};
      end
    end
  end

  // Put the arriving beat behind the ones at hand
  always @(posedge clk) begin
    if (arrive) begin
      beat_reg[slot] <= rdata;
    end
  end

endmodule
