// Gather beat and read-ahead choice

module bw_gather_pick #(
    parameter POSITIONS = 12,
    parameter BANKS     = 16,
    parameter AHEAD     = 4
) (
    // Edges in stream order, the oldest unsent first
    input  wire [POSITIONS-1:0]       present,
    input  wire [POSITIONS-1:0]       chain,
    input  wire [POSITIONS-1:0]       staged,
    input  wire [POSITIONS-1:0]       ready,
    input  wire [POSITIONS-1:0]       readable,
    input  wire [POSITIONS*BANKS-1:0] banks,
    input  wire [POSITIONS-1:0]       run_last,
    input  wire [POSITIONS-1:0]       parity,

    // Beat form of the head entry
    input  wire                       beat_open,
    input  wire [2:0]                 limit,
    input  wire                       second_ok,

    output reg  [POSITIONS-1:0]       take,
    output reg  [2:0]                 take_count,
    output reg  [POSITIONS-1:0]       second_take,
    output reg  [1:0]                 second_count,
    output reg  [POSITIONS-1:0]       ahead,
    output reg  [BANKS-1:0]           banks_read
);

  integer p;

  // Walk the chain: the first run up to the first edge that does not fit, then the first one or two
  // edges of a second run, which goes on in the lower lanes of the next beat when it does not end
  reg             stop;
  reg             in_second;
  reg             last_seen;
  reg             first_parity;
  reg             fits;
  reg [BANKS-1:0] used;
  reg [BANKS-1:0] second_used;
  reg [BANKS-1:0] lane_banks;
  always @* begin
    take         = {POSITIONS{1'b0}};
    take_count   = 3'd0;
    second_take  = {POSITIONS{1'b0}};
    second_count = 2'd0;
    stop         = !beat_open;
    in_second    = 1'b0;
    last_seen    = 1'b0;
    first_parity = 1'b0;
    used         = {BANKS{1'b0}};
    second_used  = {BANKS{1'b0}};
    for (p = 0; p < POSITIONS; p = p + 1) begin
      lane_banks = banks[p*BANKS +: BANKS];
      fits       = staged[p] || (ready[p] && ((lane_banks & (used | second_used)) == {BANKS{1'b0}}));
      if (present[p] && chain[p] && !stop) begin
        if (!in_second) begin
          if (take_count == 3'd0 || (!last_seen && take_count < limit)) begin
            if (fits) begin
              take[p]      = 1'b1;
              take_count   = take_count + 3'd1;
              used         = used | (staged[p] ? {BANKS{1'b0}} : lane_banks);
              last_seen    = run_last[p];
              first_parity = (take_count == 3'd1) ? parity[p] : first_parity;
            end else begin
              stop = 1'b1;
            end
          end else if (last_seen && second_ok && take_count <= 3'd2 && parity[p] != first_parity && fits) begin
            in_second      = 1'b1;
            second_take[p] = 1'b1;
            second_count   = 2'd1;
            second_used    = staged[p] ? {BANKS{1'b0}} : lane_banks;
            stop           = run_last[p];
          end else begin
            stop = 1'b1;
          end
        end else begin
          if (fits) begin
            second_take[p] = 1'b1;
            second_count   = 2'd2;
            second_used    = second_used | (staged[p] ? {BANKS{1'b0}} : lane_banks);
          end
          stop = 1'b1;
        end
      end
    end
  end

  // Read ahead the first rows after the beat that are not staged, on banks the beat leaves free
  reg [2:0]       ahead_count;
  reg [BANKS-1:0] ahead_used;
  reg [BANKS-1:0] ahead_banks;
  always @* begin
    ahead       = {POSITIONS{1'b0}};
    ahead_count = 3'd0;
    ahead_used  = used | second_used;
    for (p = 0; p < POSITIONS; p = p + 1) begin
      ahead_banks = banks[p*BANKS +: BANKS];
      if (present[p] && readable[p] && !staged[p] && !take[p] && !second_take[p] && ready[p] &&
          ahead_count < AHEAD[2:0] && ((ahead_banks & ahead_used) == {BANKS{1'b0}})) begin
        ahead[p]    = 1'b1;
        ahead_count = ahead_count + 3'd1;
        ahead_used  = ahead_used | ahead_banks;
      end
    end
    banks_read = ahead_used;
  end

endmodule
