// INT8 term fold
`include "bw_defs.vh"

module bw_agg_fold #(
    parameter LANES = 256
) (
    input wire clk,

    // Beat at the queue head
    input wire                 load,
    input wire [LANES*16-1:0]  data_in,
    // One bit per term held
    input wire [         3:0]  terms,
    input wire                 quad,
    input wire                 split,
    input wire [        63:0]  multiplier,
    input wire [         7:0]  shift,
    input wire [         1:0]  op,

    input wire advance,

    // Folded operands of each element, one word per lane
    output wire [LANES*`BW_FOLD_W-1:0] operand
);

  localparam HALF = LANES / 2;

  localparam [1:0] SHIFT_NONE = 2'd0;
  localparam [1:0] SHIFT_ONE = 2'd1;

  localparam [1:0] OP_ADD = 2'd0;
  localparam [1:0] OP_MAX = 2'd1;

  // Padding that no real term reaches, so a missing term leaves max and min alone
  localparam [24:0] TERM_LOW = 25'h100_0000;
  localparam [24:0] TERM_HIGH = 25'h0FF_FFFF;

  localparam [31:0] SAT_MAX = 32'h7FFF_FFFF;
  localparam [32:0] WIDE_MIN = 33'h1_8000_0000;
  localparam [32:0] WIDE_MAX = 33'h0_7FFF_FFFF;

  localparam PAIR_W = 26 + 32 + 32 + 33 + 33;

  // Fields of a pair word, high gap at bit 0
  localparam LOW_GAP_AT = 33;
  localparam HIGH_AT = 66;
  localparam LOW_AT = 98;

  // Input register
  reg [LANES*16-1:0] data_reg;
  reg [3:0] present_reg;
  reg join_reg;
  reg [63:0] multiplier_reg;
  reg [7:0] shift_reg;
  reg [1:0] op_f1_reg;
  reg join_f2_reg;

  // Keep one copy of the operation, quad and join flags per group of 16 lanes, because each
  // bit selects words of every lane, and keep stops synthesis from joining the copies again
  localparam GROUP = 16;
  localparam GROUPS = LANES / GROUP;
  (* keep *) reg [1:0] op_f2_reg[0:GROUPS-1];
  (* keep *) reg [1:0] op_s1_reg[0:GROUPS-1];
  (* keep *) reg join_s1_reg[0:GROUPS-1];
  (* keep *) reg quad_reg[0:GROUPS-1];
  integer group;

  always @(posedge clk) begin
    if (load) begin
      data_reg       <= data_in;
      present_reg    <= terms;
      for (group = 0; group < GROUPS; group = group + 1) begin
        quad_reg[group] <= quad;
      end
      join_reg       <= quad && !split;
      multiplier_reg <= multiplier;
      shift_reg      <= shift;
      op_f1_reg      <= op;
    end
    if (advance) begin
      join_f2_reg <= join_reg;
      for (group = 0; group < GROUPS; group = group + 1) begin
        op_f2_reg[group]   <= op_f1_reg;
        op_s1_reg[group]   <= op_f2_reg[group];
        join_s1_reg[group] <= join_f2_reg;
      end
    end
  end

  // Scaled term of one byte, or the padding of a missing term
  function [24:0] term;
    input [7:0] feature;
    input [15:0] coef;
    input [1:0] scale;
    input present;
    input [1:0] kind;
    reg signed [23:0] product;
    begin
      product = $signed(feature) * $signed(coef);
      if (!present) begin
        term = (kind == OP_ADD) ? 25'd0 : (kind == OP_MAX) ? TERM_LOW : TERM_HIGH;
      end else if (scale == SHIFT_NONE) begin
        term = {product[23], product};
      end else if (scale == SHIFT_ONE) begin
        term = {product, 1'b0};
      end else begin
        term = {{2{feature[7]}}, feature, 15'd0};
      end
    end
  endfunction

  // Two terms in order as (sum, low, high, low - sum, high - sum), or their max or min
  // Both gaps are formed for either sign of the second term and then selected, so the
  // sign picks a result instead of an operand in front of the three-way subtraction.
  function [PAIR_W-1:0] pair;
    input [24:0] first;
    input [24:0] second;
    input [1:0] kind;
    reg [25:0] sum;
    reg [31:0] low;
    reg [31:0] high;
    reg [32:0] first_wide;
    reg [32:0] second_wide;
    reg [32:0] low_gap;
    reg [32:0] high_gap;
    reg second_negative;
    begin
      second_negative = second[24];
      first_wide = {{8{first[24]}}, first};
      second_wide = {{8{second[24]}}, second};
      sum = {first[24], first} + {second[24], second};
      low = second_negative ? 32'h8000_0000 : {8'h80, second[23:0]};
      high = second_negative ? SAT_MAX + {{7{1'b1}}, second} : SAT_MAX;
      low_gap = second_negative ? WIDE_MIN - first_wide - second_wide : WIDE_MIN - first_wide;
      high_gap = second_negative ? WIDE_MAX - first_wide : WIDE_MAX - first_wide - second_wide;
      if (kind == OP_MAX) begin
        sum = ($signed(first) > $signed(second)) ? {first[24], first} : {second[24], second};
      end else if (kind != OP_ADD) begin
        sum = ($signed(first) < $signed(second)) ? {first[24], first} : {second[24], second};
      end
      pair = {sum, low, high, low_gap, high_gap};
    end
  endfunction

  // Terms of a lane: lane e holds terms 0 and 1 of element e in every mode, and in quad mode
  // lane e + HALF holds terms 2 and 3 of element e. A split beat has the quad layout, but its
  // terms 2 and 3 belong to a second destination, so its lanes are not joined.
  wire [PAIR_W-1:0] pair_next[0:LANES-1];
  reg  [PAIR_W-1:0] pair_reg [0:LANES-1];
  reg  [      49:0] term_reg [0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_term
      localparam UPPER = (lane >= HALF);
      wire [7:0] first_byte = (UPPER && quad_reg[lane/GROUP]) ? data_reg[(lane+HALF)*8+:8] : data_reg[lane*8+:8];
      wire [7:0] second_byte = (!UPPER && quad_reg[lane/GROUP]) ? data_reg[(lane+HALF)*8+:8] :
                                                       data_reg[(lane+LANES)*8+:8];
      wire [1:0] first_index = (UPPER && quad_reg[lane/GROUP]) ? 2'd2 : 2'd0;
      wire [1:0] second_index = (UPPER && quad_reg[lane/GROUP]) ? 2'd3 : 2'd1;

      always @(posedge clk) begin
        if (advance) begin
          term_reg[lane] <= {
            term(first_byte, multiplier_reg[first_index*16+:16], shift_reg[first_index*2+:2],
                 present_reg[first_index], op_f1_reg),
            term(second_byte, multiplier_reg[second_index*16+:16], shift_reg[second_index*2+:2],
                 present_reg[second_index], op_f1_reg)
          };
        end
      end

      assign pair_next[lane] = pair(term_reg[lane][49:25], term_reg[lane][24:0], op_f2_reg[lane/GROUP]);

      always @(posedge clk) begin
        if (advance) begin
          pair_reg[lane] <= pair_next[lane];
        end
      end
    end
  endgenerate

  // Join the pairs of a quad, or pass a lane's own pair
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_join
      wire [PAIR_W-1:0] own = pair_reg[lane];
      wire [25:0] own_sum = own[PAIR_W-1-:26];
      wire [31:0] own_low = own[LOW_AT+:32];
      wire [31:0] own_high = own[HIGH_AT+:32];
      wire [32:0] own_low_gap = own[LOW_GAP_AT+:33];
      wire [32:0] own_high_gap = own[32:0];
      reg [`BW_FOLD_W-1:0] operand_reg;

      assign operand[lane*`BW_FOLD_W+:`BW_FOLD_W] = operand_reg;

      if (lane < HALF) begin : g_quad
        wire [PAIR_W-1:0] next = pair_reg[lane+HALF];
        wire [25:0] next_sum = next[PAIR_W-1-:26];
        wire [31:0] next_low = next[LOW_AT+:32];
        wire [31:0] next_high = next[HIGH_AT+:32];
        wire [32:0] next_low_gap = next[LOW_GAP_AT+:33];
        wire [32:0] next_high_gap = next[32:0];

        // Compare against the second pair's bounds less its sum, so each result needs one add
        wire [26:0] sum = {own_sum[25], own_sum} + {next_sum[25], next_sum};
        wire [31:0] low_moved = own_low + {{6{next_sum[25]}}, next_sum};
        wire [31:0] high_moved = own_high + {{6{next_sum[25]}}, next_sum};
        wire [32:0] low_floor = next_low_gap - {{7{own_sum[25]}}, own_sum};
        wire [32:0] high_floor = next_high_gap - {{7{own_sum[25]}}, own_sum};
        wire low_under = $signed({own_low[31], own_low}) < $signed(next_low_gap);
        wire low_over = $signed({own_low[31], own_low}) > $signed(next_high_gap);
        wire high_under = $signed({own_high[31], own_high}) < $signed(next_low_gap);
        wire high_over = $signed({own_high[31], own_high}) > $signed(next_high_gap);

        wire [31:0] low = low_under ? next_low : low_over ? next_high : low_moved;
        wire [31:0] high = high_under ? next_low : high_over ? next_high : high_moved;
        wire [32:0] low_gap = low_under ? low_floor : low_over ? high_floor : own_low_gap;
        wire [32:0] high_gap = high_under ? low_floor : high_over ? high_floor : own_high_gap;

        wire [26:0] extreme = (op_s1_reg[lane/GROUP] == OP_MAX) ?
            (($signed(own_sum) > $signed(next_sum)) ? {own_sum[25], own_sum} : {next_sum[25], next_sum}) :
            (($signed(own_sum) < $signed(next_sum)) ? {own_sum[25], own_sum} : {next_sum[25], next_sum});

        always @(posedge clk) begin
          if (advance) begin
            if (!join_s1_reg[lane/GROUP]) begin
              operand_reg <= {own_sum[25], own_sum, own_low, own_high, own_low_gap, own_high_gap};
            end else if (op_s1_reg[lane/GROUP] == OP_ADD) begin
              operand_reg <= {sum, low, high, low_gap, high_gap};
            end else begin
              operand_reg <= {extreme, own_low, own_high, own_low_gap, own_high_gap};
            end
          end
        end
      end else begin : g_pass
        always @(posedge clk) begin
          if (advance) begin
            operand_reg <= {own_sum[25], own_sum, own_low, own_high, own_low_gap, own_high_gap};
          end
        end
      end
    end
  endgenerate

endmodule
