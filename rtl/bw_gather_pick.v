// Gather beat and read-ahead choice

module bw_gather_pick #(
    parameter POSITIONS = 12,
    parameter BANKS     = 16,
    parameter AHEAD     = 4,
    parameter TERMS     = 4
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
    output reg  [TERMS*POSITIONS-1:0] term,
    output reg  [POSITIONS-1:0]       ahead,
    output reg  [AHEAD*POSITIONS-1:0] ahead_lane
);

  localparam COUNT_W = $clog2(POSITIONS + 1);

  integer p;
  integer q;

  // Count the set bits below a position
  function [COUNT_W-1:0] count_below;
    input [POSITIONS-1:0] bits;
    input integer         position;
    integer               b;
    begin
      count_below = {COUNT_W{1'b0}};
      for (b = 0; b < POSITIONS; b = b + 1) begin
        if (b < position && bits[b]) begin
          count_below = count_below + 1'b1;
        end
      end
    end
  endfunction

  // Positions below a position
  function [POSITIONS-1:0] below;
    input integer position;
    integer       b;
    begin
      below = {POSITIONS{1'b0}};
      for (b = 0; b < POSITIONS; b = b + 1) begin
        below[b] = (b < position);
      end
    end
  endfunction

  // Pair the rows that share a bank, staged rows sharing none. Every rule below is a function of
  // these pairs and of counts, so the choice takes no walk through the positions.
  reg [POSITIONS-1:0] clash [0:POSITIONS-1];
  always @* begin
    for (p = 0; p < POSITIONS; p = p + 1) begin
      for (q = 0; q < POSITIONS; q = q + 1) begin
        clash[p][q] = (p != q) && !staged[p] && !staged[q] &&
                      ((banks[p*BANKS +: BANKS] & banks[q*BANKS +: BANKS]) != {BANKS{1'b0}});
      end
    end
  end

  // First run: a prefix of the candidates, each on banks that no earlier candidate reads, up to
  // the limit or the end of the run
  reg [POSITIONS-1:0] candidate;
  reg [COUNT_W-1:0]   earlier [0:POSITIONS-1];
  reg [POSITIONS-1:0] end_earlier;
  reg [POSITIONS-1:0] fits;
  reg [POSITIONS-1:0] first_ok;
  reg [POSITIONS-1:0] all_earlier_ok;
  reg [POSITIONS-1:0] stop_at;
  reg [POSITIONS-1:0] lower;
  reg                 first_parity;
  always @* begin
    candidate    = present & chain;
    first_parity = 1'b0;
    for (p = 0; p < POSITIONS; p = p + 1) begin
      lower         = below(p);
      earlier[p]     = count_below(candidate, p);
      end_earlier[p] = (candidate & run_last & lower) != {POSITIONS{1'b0}};
      fits[p]       = staged[p] || (ready[p] && ((clash[p] & candidate & lower) == {POSITIONS{1'b0}}));
      first_ok[p]   = fits[p] && ((earlier[p] == {COUNT_W{1'b0}}) ||
                                  (!end_earlier[p] && earlier[p] < {{(COUNT_W-3){1'b0}}, limit}));
      if (candidate[p] && earlier[p] == {COUNT_W{1'b0}}) begin
        first_parity = parity[p];
      end
    end
    for (p = 0; p < POSITIONS; p = p + 1) begin
      all_earlier_ok[p] = ((candidate & ~first_ok & below(p)) == {POSITIONS{1'b0}});
      take[p]          = beat_open && candidate[p] && all_earlier_ok[p] && first_ok[p];
      stop_at[p]       = beat_open && candidate[p] && all_earlier_ok[p] && !first_ok[p];
    end
  end

  // Second run: the candidate where the first run ended at a run end, and the one after it unless
  // the first ends the second run too
  reg [POSITIONS-1:0] second_first;
  reg [POSITIONS-1:0] second_next;
  reg [POSITIONS-1:0] between;
  always @* begin
    for (p = 0; p < POSITIONS; p = p + 1) begin
      second_first[p] = stop_at[p] && end_earlier[p] && second_ok &&
                        (earlier[p] <= {{(COUNT_W-2){1'b0}}, 2'd2}) && (parity[p] != first_parity) && fits[p];
    end
    for (p = 0; p < POSITIONS; p = p + 1) begin
      second_next[p] = 1'b0;
      for (q = 0; q < POSITIONS; q = q + 1) begin
        between = below(p) & ~below(q + 1);
        if (q < p && second_first[q] && !run_last[q] && ((candidate & between) == {POSITIONS{1'b0}})) begin
          second_next[p] = candidate[p] && fits[p];
        end
      end
    end
    second_take  = second_first | second_next;
    second_count = (second_first == {POSITIONS{1'b0}}) ? 2'd0 :
                   (second_next == {POSITIONS{1'b0}}) ? 2'd1 : 2'd2;
  end

  // Terms of the beat: the first run from term 0, the second from term 2. At most four are taken.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [COUNT_W-1:0] taken;
  /* verilator lint_on UNUSEDSIGNAL */
  always @* begin
    taken = count_below(take, POSITIONS);
    take_count = taken[2:0];
    for (p = 0; p < POSITIONS; p = p + 1) begin
      for (q = 0; q < TERMS; q = q + 1) begin
        term[q*POSITIONS + p] = (take[p] && earlier[p] == q[COUNT_W-1:0]) ||
                                (q == 2 && second_first[p]) || (q == 3 && second_next[p]);
      end
    end
  end

  // Read ahead rows after the beat that are not staged, on banks that neither the beat nor an
  // earlier such row reads. An earlier row that is itself held back still holds back a later one
  // on its banks, which keeps the rule free of a walk.
  reg [POSITIONS-1:0] beat_rows;
  reg [POSITIONS-1:0] eligible;
  reg [POSITIONS-1:0] first_order;
  reg [COUNT_W-1:0]   ahead_earlier;
  always @* begin
    beat_rows = take | second_take;
    for (p = 0; p < POSITIONS; p = p + 1) begin
      eligible[p] = present[p] && readable[p] && !staged[p] && !beat_rows[p] && ready[p] &&
                    ((clash[p] & beat_rows) == {POSITIONS{1'b0}});
    end
    for (p = 0; p < POSITIONS; p = p + 1) begin
      first_order[p] = eligible[p] && ((clash[p] & eligible & below(p)) == {POSITIONS{1'b0}});
    end
    for (p = 0; p < POSITIONS; p = p + 1) begin
      ahead_earlier = count_below(first_order, p);
      ahead[p]     = first_order[p] && (ahead_earlier < AHEAD);
      for (q = 0; q < AHEAD; q = q + 1) begin
        ahead_lane[q*POSITIONS + p] = first_order[p] && (ahead_earlier == q[COUNT_W-1:0]);
      end
    end
  end

endmodule
