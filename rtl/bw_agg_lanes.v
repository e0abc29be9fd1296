// Aggregation fold and cores
`include "bw_defs.vh"

module bw_agg_lanes #(
    parameter PARTIAL_SLOTS = 8
) (
    input wire clk,

    input wire float_mode,
    input wire advance,

    // Head item loaded into the fold or the BF16 lanes
    input wire                         load_fold,
    input wire                         load_float,
    input wire [ `BW_BEAT_BYTES*8-1:0] data,
    input wire [                  3:0] present,
    input wire                         quad,
    input wire                         split,
    input wire [`BW_BEAT_TERMS*16-1:0] term_multiplier,
    input wire [ `BW_BEAT_TERMS*2-1:0] term_shift,
    input wire [                  1:0] op,
    input wire [                 15:0] multiplier,

    // Stage 1
    input wire                 s1_valid,
    input wire [`BW_CTX_W-1:0] s1_ctx,
    input wire [`BW_AGG_CHUNK_W-1:0] s1_chunk,
    input wire [          1:0] s1_kind,
    input wire [          1:0] s1_op,
    input wire                 s1_pair,
    input wire [          1:0] s1_pair_kind,

    // Stages behind stage 1
    input wire                 ahead_valid,
    input wire [`BW_AGG_CHUNK_W-1:0] ahead_chunk,
    input wire                 write_valid,
    input wire [`BW_CTX_W-1:0] write_ctx,
    input wire [`BW_AGG_CHUNK_W-1:0] write_chunk,
    input wire                 write_carry,
    input wire                 s2_swap,

    // Partial rows
    input wire                             partial_re,
    input wire [$clog2(PARTIAL_SLOTS)-1:0] partial_raddr,
    input wire                             partial_we,
    input wire [$clog2(PARTIAL_SLOTS)-1:0] partial_waddr,
    input wire [  `BW_LANES*`BW_ACC_W-1:0] partial_data,

    output wire [`BW_LANES*`BW_ACC_W-1:0] row
);

  localparam CORE_LANES = 16;
  localparam CORES = `BW_LANES / CORE_LANES;
  localparam CHUNK_W = `BW_AGG_CHUNK_W;

  // Stage 1 start kinds
  localparam [1:0] KIND_START = 2'd0;
  localparam [1:0] KIND_PARTIAL = 2'd1;
  localparam [1:0] KIND_CARRY = 2'd2;

  // Stage 2 sources, as decoded by bw_agg_core
  localparam [2:0] SOURCE_START = 3'd0;
  localparam [2:0] SOURCE_PARTIAL = 3'd1;
  localparam [2:0] SOURCE_CARRY = 3'd2;
  localparam [2:0] SOURCE_RESULT = 3'd3;
  localparam [2:0] SOURCE_WRITTEN = 3'd4;
  localparam [2:0] SOURCE_ACC = 3'd5;

  wire [`BW_LANES*32-1:0] sum;
  wire [`BW_LANES*`BW_FOLD_W-1:0] operand;
  reg [`BW_LANES*32-1:0] float_sum;
  reg [`BW_LANES*32-1:0] float_partial;

  // Stage 2 source, resolved against the items ahead
  reg [2:0] s1_source;
  always @* begin
    case (s1_kind)
      KIND_START:   s1_source = SOURCE_START;
      KIND_PARTIAL: s1_source = SOURCE_PARTIAL;
      KIND_CARRY:   s1_source = SOURCE_CARRY;
      default: begin
        if (ahead_valid && ahead_chunk == s1_chunk) begin
          s1_source = SOURCE_RESULT;
        end else if (write_valid && write_chunk == s1_chunk) begin
          s1_source = SOURCE_WRITTEN;
        end else begin
          s1_source = SOURCE_ACC;
        end
      end
    endcase
  end

  // Hand the source to the cores one-hot, because each select bit reaches every lane
  wire [5:0] s1_select = {
    s1_source == SOURCE_ACC,
    s1_source == SOURCE_WRITTEN,
    s1_source == SOURCE_RESULT,
    s1_source == SOURCE_CARRY,
    s1_source == SOURCE_PARTIAL,
    s1_source == SOURCE_START
  };

  // Upper cores of a pair start from the first term or from the partial row
  wire [5:0] s1_pair_select = {4'd0, s1_pair_kind == KIND_PARTIAL, s1_pair_kind == KIND_START};
  wire [5:0] s1_core_select = s1_pair ? s1_pair_select : s1_select;

  // Carry halves written by a BF16 chunk
  wire carry_write = advance && write_valid && write_carry;
  wire [1:0] carry_we    = !float_mode ? {2{carry_write}} :
                           {carry_write && write_chunk[0], carry_write && !write_chunk[0]};

  // BF16 element 8k + j sits in lane j of core k
  integer lane;
  always @* begin
    float_sum     = {`BW_LANES * 32{1'b0}};
    float_partial = {`BW_LANES * 32{1'b0}};
    for (lane = 0; lane < `BW_LANES / 2; lane = lane + 1) begin
      float_sum[lane*32+:32] = sum[((lane/8)*CORE_LANES+lane%8)*32+:32];
      float_partial[((lane/8)*CORE_LANES+lane%8)*32+:32] = partial_data[lane*32+:32];
    end
  end

  // INT8 terms fold ahead of stage 2
  bw_agg_fold #(
      .LANES(`BW_LANES)
  ) u_fold (
      .clk       (clk),
      .load      (load_fold),
      .data_in   (data),
      .terms     (present),
      .quad      (quad),
      .split     (split),
      .multiplier(term_multiplier),
      .shift     (term_shift),
      .op        (op),
      .advance   (advance),
      .operand   (operand)
  );

  // Lanes
  genvar core;
  generate
    for (core = 0; core < CORES; core = core + 1) begin : g_core
      // Lower core k takes the result of the upper core CORES / 2 places above after a pair whose second run goes on
      wire [CORE_LANES*32-1:0] partner_sum;
      if (core < CORES / 2) begin : g_lower
        assign partner_sum = sum[(core+CORES/2)*CORE_LANES*32+:CORE_LANES*32];
      end else begin : g_upper
        assign partner_sum = {CORE_LANES * 32{1'b0}};
      end

      bw_agg_core #(
          .LANES        (CORE_LANES),
          .CHUNK_W      (CHUNK_W),
          .PARTIAL_SLOTS(PARTIAL_SLOTS)
      ) u_core (
          .clk(clk),
          .float_mode(float_mode),
          .load(load_float),
          .feature_in(data[core*CORE_LANES*8+:CORE_LANES*8]),
          .advance(advance),
          .multiplier_in(multiplier),
          .operand(operand[core*CORE_LANES*`BW_FOLD_W+:CORE_LANES*`BW_FOLD_W]),
          .acc_re(advance && s1_valid),
          .acc_raddr(s1_chunk),
          .partial_re(partial_re),
          .partial_raddr(partial_raddr),
          .carry_re(advance && s1_valid && (s1_kind == KIND_CARRY)),
          .carry_raddr({s1_ctx, float_mode ? s1_chunk[CHUNK_W-1:1] : s1_chunk[CHUNK_W-2:0]}),
          .carry_rupper(s1_chunk[0]),
          .select_next((core >= CORES / 2) ? s1_core_select : s1_select),
          .op_next(s1_op),
          .acc_we(advance && write_valid),
          .acc_waddr(write_chunk),
          .carry_we(carry_we),
          .carry_waddr({write_ctx, float_mode ? write_chunk[CHUNK_W-1:1] : write_chunk[CHUNK_W-2:0]}),
          .partial_we(partial_we),
          .partial_waddr(partial_waddr),
          .partial_wdata (float_mode ? float_partial[core*CORE_LANES*32+:CORE_LANES*32] :
                                       partial_data[core*CORE_LANES*32+:CORE_LANES*32]),
          .swap_next(core < CORES / 2 ? s2_swap : 1'b0),
          .partner_sum(partner_sum),
          .sum(sum[core*CORE_LANES*32+:CORE_LANES*32])
      );
    end
  endgenerate

  assign row = float_mode ? float_sum : sum;

endmodule
