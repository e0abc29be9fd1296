// SIMD16 aggregation core
`include "bw_defs.vh"

module bw_agg_core #(
    parameter LANES = 16,
    parameter CHUNK_W = 3,
    parameter PARTIAL_SLOTS = 8
) (
    input wire clk,

    // BF16 lanes in use, the result one lane per element in the low half
    input wire float_mode,

    // Stage 1 load and BF16 operands, registered here on load
    input wire               load,
    input wire [LANES*8-1:0] feature_in,
    input wire               advance,
    input wire [       15:0] multiplier_in,

    // Folded INT8 terms, seen in stage 2
    input wire [LANES*`BW_FOLD_W-1:0] operand,

    // Stage 1 reads, data seen in stage 2
    input wire       acc_re,
    input wire [CHUNK_W-1:0] acc_raddr,
    input wire       partial_re,
    input wire [$clog2(PARTIAL_SLOTS)-1:0] partial_raddr,
    input wire       carry_re,
    input wire [`BW_CTX_W+CHUNK_W-2:0] carry_raddr,
    input wire       carry_rupper,

    // Stage 2 operand select and operation, registered here on advance
    input wire [5:0] select_next,
    input wire [1:0] op_next,

    // Writes of the write-stage results
    input wire       acc_we,
    input wire [CHUNK_W-1:0] acc_waddr,
    input wire [1:0] carry_we,
    input wire [`BW_CTX_W+CHUNK_W-2:0] carry_waddr,

    // Partial rows from the buffer
    input wire                partial_we,
    input wire [$clog2(PARTIAL_SLOTS)-1:0] partial_waddr,
    input wire [LANES*32-1:0] partial_wdata,

    // Result of the matching upper core, taken after a pair whose second run goes on
    input wire                swap_next,
    input wire [LANES*32-1:0] partner_sum,

    output wire [LANES*32-1:0] sum
);

  // One-hot source select
  localparam START = 0;
  localparam PARTIAL = 1;
  localparam CARRY = 2;
  localparam RESULT = 3;
  localparam WRITTEN = 4;
  localparam ACC = 5;

  localparam FLOATS = LANES / 2;
  localparam HALF_W = LANES * 16;

  reg [LANES*8-1:0] feature_reg;
  reg carry_upper_reg;
  reg [LANES*32-1:0] written_reg;
  wire [LANES*32-1:0] acc_in;
  wire [HALF_W-1:0] float_acc_in;

  wire [LANES*32-1:0] acc_rdata;
  wire [LANES*32-1:0] partial_rdata;
  wire [HALF_W-1:0] carry_lower_rdata;
  wire [HALF_W-1:0] carry_upper_rdata;
  wire [LANES*32-1:0] integer_sum;
  wire [HALF_W-1:0] float_sum;

  assign sum = float_mode ? {{HALF_W{1'b0}}, float_sum} : integer_sum;

  // Take the partner's result as this core's own after a pair whose second run goes on
  // The row write still carries this core's sum, which is the first run's row. The result
  // bypass takes the partner's sum as a source of its own, so no select sits in series
  // with the running-value select in front of the add.
  (* keep *) reg [LANES-1:0] swap_reg;
  (* keep *) reg [LANES-1:0] partner_select_reg;
  reg [LANES*32-1:0] integer_result;
  integer swap_lane;
  always @* begin
    for (swap_lane = 0; swap_lane < LANES; swap_lane = swap_lane + 1) begin
      integer_result[swap_lane*32+:32] = swap_reg[swap_lane] ? partner_sum[swap_lane*32+:32] :
                                                               integer_sum[swap_lane*32+:32];
    end
  end
  wire [LANES*32-1:0] result = float_mode ? {{HALF_W{1'b0}}, float_sum} : integer_result;

  // Accumulators of the current row, one word per chunk
  bw_ram_1r1w #(
      .WIDTH(LANES * 32),
      .DEPTH(1 << CHUNK_W)
  ) u_acc (
      .clk  (clk),
      .re   (acc_re),
      .raddr(acc_raddr),
      .rdata(acc_rdata),
      .we   (acc_we),
      .waddr(acc_waddr),
      .wdata(result)
  );

  // Partial rows read back from the buffer
  bw_ram_1r1w #(
      .WIDTH(LANES * 32),
      .DEPTH(PARTIAL_SLOTS)
  ) u_partial (
      .clk  (clk),
      .re   (partial_re),
      .raddr(partial_raddr),
      .rdata(partial_rdata),
      .we   (partial_we),
      .waddr(partial_waddr),
      .wdata(partial_wdata)
  );

  // Hub carry rows, one word per INT8 chunk of each context
  bw_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(`BW_NCTX << (CHUNK_W - 1))
  ) u_carry_lower (
      .clk  (clk),
      .re   (carry_re),
      .raddr(carry_raddr),
      .rdata(carry_lower_rdata),
      .we   (carry_we[0]),
      .waddr(carry_waddr),
      .wdata(sum[HALF_W-1:0])
  );

  bw_ram_1r1w #(
      .WIDTH(HALF_W),
      .DEPTH(`BW_NCTX << (CHUNK_W - 1))
  ) u_carry_upper (
      .clk  (clk),
      .re   (carry_re),
      .raddr(carry_raddr),
      .rdata(carry_upper_rdata),
      .we   (carry_we[1]),
      .waddr(carry_waddr),
      .wdata(float_mode ? sum[HALF_W-1:0] : sum[LANES*32-1:HALF_W])
  );

  // Register the select and operation, one copy per lane
  // The copies keep them off a tree of buffers in front of the first adder stage, and keep
  // stops synthesis from joining them into one register again.
  (* keep *) reg [5:0] select_reg[0:LANES-1];
  (* keep *) reg [1:0] op_reg[0:LANES-1];
  (* keep *) reg [5:0] float_select_reg[0:FLOATS-1];
  (* keep *) reg [1:0] float_op_reg[0:FLOATS-1];
  reg [15:0] multiplier_reg;

  integer copy;
  always @(posedge clk) begin
    if (advance) begin
      for (copy = 0; copy < LANES; copy = copy + 1) begin
        swap_reg[copy]           <= swap_next;
        partner_select_reg[copy] <= swap_next && select_next[RESULT];
        select_reg[copy]         <= select_next & ~({5'd0, swap_next} << RESULT);
        op_reg[copy]     <= op_next;
      end
      for (copy = 0; copy < FLOATS; copy = copy + 1) begin
        float_select_reg[copy] <= select_next;
        float_op_reg[copy]     <= op_next;
      end
    end
    if (load) begin
      multiplier_reg <= multiplier_in;
    end
  end

  // Select the running value of each lane kind
  // The mode select stays out of these paths, because the mode register would otherwise reach
  // every lane input in the stage that adds. A BF16 chunk fills the low half of a carry word,
  // so the carry halves are written apart.
  wire [LANES*32-1:0] carry_words = {carry_upper_rdata, carry_lower_rdata};

  genvar int_lane;
  generate
    for (int_lane = 0; int_lane < LANES; int_lane = int_lane + 1) begin : g_int_select
      wire [5:0] choice = select_reg[int_lane];
      assign acc_in[int_lane*32+:32] =
          ({32{choice[PARTIAL]}} & partial_rdata[int_lane*32+:32]) |
          ({32{choice[CARRY]}} & carry_words[int_lane*32+:32]) |
          ({32{choice[RESULT]}} & integer_sum[int_lane*32+:32]) |
          ({32{partner_select_reg[int_lane]}} & partner_sum[int_lane*32+:32]) |
          ({32{choice[WRITTEN]}} & written_reg[int_lane*32+:32]) |
          ({32{choice[ACC]}} & acc_rdata[int_lane*32+:32]);
    end
  endgenerate

  wire [HALF_W-1:0] carry_rdata = carry_upper_reg ? carry_upper_rdata : carry_lower_rdata;

  genvar float_lane;
  generate
    for (float_lane = 0; float_lane < FLOATS; float_lane = float_lane + 1) begin : g_float_select
      wire [5:0] choice = float_select_reg[float_lane];
      assign float_acc_in[float_lane*32+:32] =
          ({32{choice[PARTIAL]}} & partial_rdata[float_lane*32+:32]) |
          ({32{choice[CARRY]}} & carry_rdata[float_lane*32+:32]) |
          ({32{choice[RESULT]}} & float_sum[float_lane*32+:32]) |
          ({32{choice[WRITTEN]}} & written_reg[float_lane*32+:32]) |
          ({32{choice[ACC]}} & acc_rdata[float_lane*32+:32]);
    end
  endgenerate

  always @(posedge clk) begin
    if (load) begin
      feature_reg <= feature_in;
    end
    if (advance) begin
      written_reg <= result;
    end
    if (carry_re) begin
      carry_upper_reg <= carry_rupper;
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      bw_agg_lane u_lane (
          .clk       (clk),
          .advance   (advance),
          .operand   (operand[lane*`BW_FOLD_W+:`BW_FOLD_W]),
          .acc_in    (acc_in[lane*32+:32]),
          .start     (select_reg[lane][START]),
          .op        (op_reg[lane]),
          .sum       (integer_sum[lane*32+:32])
      );
    end

    for (lane = 0; lane < FLOATS; lane = lane + 1) begin : g_float
      bw_agg_float u_float (
          .clk       (clk),
          .advance   (advance),
          .feature   (feature_reg[lane*16+:16]),
          .multiplier(multiplier_reg),
          .acc_in    (float_acc_in[lane*32+:32]),
          .start     (float_select_reg[lane][START]),
          .op        (float_op_reg[lane]),
          .sum       (float_sum[lane*32+:32])
      );
    end
  endgenerate

endmodule
