// Edge column heads
`include "bw_defs.vh"

module bw_edge_heads (
    input  wire        clk,

    // Effective head of each column
    input  wire        clear,
    input  wire        head_we,
    // Column bits above the column count stay zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [9:0]  head_waddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [24:0] head_wdata,

    // Smallest head, valid three cycles after min_step, of the heads above window_end when min_above
    input  wire        min_step,
    input  wire        min_above,
    output wire [24:0] min_value,

    // Columns with a head inside the window, taken in ascending order
    input  wire        mask,
    input  wire [24:0] window_end,
    input  wire        take,
    output wire        next_any,
    output wire [9:0]  next_col
);

  localparam [24:0] NONE = 25'h1FF_FFFF;

  // Columns in parts of 4, groups of 32 and up to four quarters of eight groups
  localparam COLUMNS  = `BW_EDGE_COLUMNS;
  localparam COL_W    = $clog2(COLUMNS);
  localparam PARTS    = COLUMNS / 4;
  localparam GROUPS   = COLUMNS / 32;
  localparam QUARTERS = (GROUPS + 7) / 8;
  localparam FINAL    = (GROUPS < 8) ? GROUPS : 8;

  integer i;
  integer k;

  reg [COLUMNS*25-1:0] head_reg;
  reg [COLUMNS-1:0] active_reg;

  // Heads at or below the window end leave the search while the window is marked
  reg [COLUMNS-1:0] below;
  always @* begin
    for (i = 0; i < COLUMNS; i = i + 1) begin
      below[i] = (head_reg[i * 25 +: 25] <= window_end);
    end
  end

  // Smallest of a group, from every pairwise compare at once, so a step costs one compare and a
  // one-hot select instead of a compare per tree level. Equal values pick the first.
  function [24:0] smallest;
    input [8*25-1:0] values;
    input integer    count;
    integer          a;
    integer          b;
    reg     [7:0]    wins;
    begin
      wins = 8'd0;
      for (a = 0; a < count; a = a + 1) begin
        wins[a] = 1'b1;
        for (b = 0; b < count; b = b + 1) begin
          if (b < a) begin
            wins[a] = wins[a] && (values[a * 25 +: 25] < values[b * 25 +: 25]);
          end else if (b > a) begin
            wins[a] = wins[a] && !(values[b * 25 +: 25] < values[a * 25 +: 25]);
          end
        end
      end
      smallest = 25'd0;
      for (a = 0; a < count; a = a + 1) begin
        if (wins[a]) begin
          smallest = smallest | values[a * 25 +: 25];
        end
      end
    end
  endfunction

  // Smallest head in three registered steps: minima of 4 heads, of 32 heads and of all.
  // min_value follows min_step by three cycles and holds until the next min_step.
  reg [24:0] part_min_reg  [0:PARTS-1];
  reg [24:0] group_min_reg [0:GROUPS-1];
  reg [24:0] min_reg;

  reg [24:0]    part_min   [0:PARTS-1];
  reg [24:0]    part_tree  [1:7];
  reg [24:0]    group_min  [0:GROUPS-1];
  reg [8*25-1:0] group_in;
  reg [8*25-1:0] final_in;
  reg [8*25-1:0] quarter_min;
  reg [24:0]    final_min;
  always @* begin
    for (i = 0; i < PARTS; i = i + 1) begin
      for (k = 0; k < 4; k = k + 1) begin
        part_tree[4 + k] = (min_above && below[i * 4 + k]) ? NONE : head_reg[(i * 4 + k) * 25 +: 25];
      end
      for (k = 3; k >= 1; k = k - 1) begin
        part_tree[k] = (part_tree[2 * k + 1] < part_tree[2 * k]) ? part_tree[2 * k + 1] : part_tree[2 * k];
      end
      part_min[i] = part_tree[1];
    end

    for (i = 0; i < GROUPS; i = i + 1) begin
      for (k = 0; k < 8; k = k + 1) begin
        group_in[k * 25 +: 25] = part_min_reg[i * 8 + k];
      end
      group_min[i] = smallest(group_in, 8);
    end

    // Take the last step as quarters of up to eight groups, then the smallest of the quarters
    quarter_min = {(8*25){1'b0}};
    for (i = 0; i < QUARTERS; i = i + 1) begin
      final_in = {(8*25){1'b0}};
      for (k = 0; k < FINAL; k = k + 1) begin
        final_in[k * 25 +: 25] = group_min_reg[i * FINAL + k];
      end
      quarter_min[i * 25 +: 25] = smallest(final_in, FINAL);
    end
    final_min = smallest(quarter_min, QUARTERS);
  end

  assign min_value = min_reg;

  // Next marked column, found in two steps of 32
  reg [GROUPS-1:0] group_any;
  reg [4:0]  group_first;
  reg [31:0] group_bits;
  reg [4:0]  bit_first;
  always @* begin
    for (i = 0; i < GROUPS; i = i + 1) begin
      group_any[i] = |active_reg[i * 32 +: 32];
    end
    group_first = 5'd0;
    for (i = GROUPS - 1; i >= 0; i = i - 1) begin
      if (group_any[i]) begin
        group_first = i[4:0];
      end
    end
    group_bits = active_reg[group_first[COL_W-6:0] * 32 +: 32];
    bit_first  = 5'd0;
    for (i = 31; i >= 0; i = i - 1) begin
      if (group_bits[i]) begin
        bit_first = i[4:0];
      end
    end
  end

  assign next_any = |group_any;
  assign next_col = {group_first, bit_first};

  // Heads, minima and the window mask hold no control state, because the scan
  // clears or recomputes each of them before it reads it
  always @(posedge clk) begin
    if (clear) begin
      head_reg <= {COLUMNS{NONE}};
    end else if (head_we) begin
      head_reg[head_waddr[COL_W-1:0] * 25 +: 25] <= head_wdata;
    end
    if (min_step) begin
      for (i = 0; i < PARTS; i = i + 1) begin
        part_min_reg[i] <= part_min[i];
      end
    end
    for (i = 0; i < GROUPS; i = i + 1) begin
      group_min_reg[i] <= group_min[i];
    end
    min_reg <= final_min;
    if (mask) begin
      for (i = 0; i < COLUMNS; i = i + 1) begin
        active_reg[i] <= below[i];
      end
    end else if (take) begin
      active_reg[next_col[COL_W-1:0]] <= 1'b0;
    end
  end

endmodule
