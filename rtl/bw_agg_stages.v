// Aggregation pipeline stage registers
`include "bw_defs.vh"

module bw_agg_stages #(
    parameter SLOT_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire flush,
    input wire advance,

    // Item accepted at the head
    input wire                  accept_item,
    input wire                  head_float,
    input wire [ `BW_CTX_W-1:0] head_ctx,
    input wire                  head_half,
    input wire [`BW_VOFF_W-1:0] head_dst,
    input wire [`BW_AGG_CHUNK_W-1:0] head_chunk,
    input wire [           1:0] head_kind,
    input wire [           1:0] head_op,
    input wire                  head_write,
    input wire                  head_final,
    input wire                  head_carry_write,
    input wire [`BW_LANES/16-1:0] head_mask,
    input wire [ `BW_VTX_W-1:0] head_count,
    input wire                  head_slot,
    input wire                  head_pair,
    input wire [           1:0] head_pair_kind,
    input wire [`BW_VOFF_W-1:0] head_pair_dst,
    input wire                  head_pair_final,
    input wire                  head_pair_run_last,
    input wire [ `BW_VTX_W-1:0] head_pair_count,

    // Destinations of the input item, checked against the writes still in the stages
    input wire [`BW_VOFF_W-1:0] probe_dst,
    input wire [`BW_VOFF_W-1:0] probe_pair_dst,

    output wire float_mode,
    output wire fold_valid,
    output wire stages_empty,
    output wire write_pending,
    output wire pair_write_pending,
    output wire [SLOT_W:0] partial_reserved,

    // Stage 1
    output wire                 s1_valid,
    output wire [`BW_CTX_W-1:0] s1_ctx,
    output wire [`BW_AGG_CHUNK_W-1:0] s1_chunk,
    output wire [          1:0] s1_kind,
    output wire [          1:0] s1_op,
    output wire                 s1_slot,
    output wire                 s1_pair,
    output wire [          1:0] s1_pair_kind,

    // Stages 2 and 3
    output wire       s2_valid,
    output wire [`BW_AGG_CHUNK_W-1:0] s2_chunk,
    output wire       s3_valid,
    output wire [`BW_AGG_CHUNK_W-1:0] s3_chunk,

    // The stage just ahead of the write stage
    output wire       ahead_valid,
    output wire [`BW_AGG_CHUNK_W-1:0] ahead_chunk,

    // The write stage
    output wire                  write_valid,
    output wire [ `BW_CTX_W-1:0] write_ctx,
    output wire                  write_half,
    output wire [`BW_VOFF_W-1:0] write_dst,
    output wire [`BW_AGG_CHUNK_W-1:0] write_chunk,
    output wire                  write_row,
    output wire                  write_final,
    output wire                  write_carry,
    output wire [`BW_LANES/16-1:0] write_mask,
    output wire [ `BW_VTX_W-1:0] write_count,
    output wire                  write_pair,
    output wire [`BW_VOFF_W-1:0] write_pair_dst,
    output wire                  write_pair_final,
    output wire [ `BW_VTX_W-1:0] write_pair_count,
    output wire                  s2_swap
);

  localparam STAGES = 5;

  // Fold stages ahead of stage 1, INT8 only
  // Second destination of a pair, in the INT8 stages only
  reg f1_slot_reg;
  reg f2_slot_reg;
  reg s1_slot_reg;
  reg [1:0] f1_pair_kind_reg;
  reg [1:0] f2_pair_kind_reg;
  reg [1:0] s1_pair_kind_reg;
  reg [STAGES-1:0] stage_pair_reg;
  reg [STAGES-1:0] stage_pair_write_reg;
  reg [STAGES-1:0] stage_swap_reg;
  reg [STAGES*`BW_VOFF_W-1:0] stage_pair_dst_reg;
  reg [STAGES-1:0] stage_pair_final_reg;
  reg [STAGES*`BW_VTX_W-1:0] stage_pair_count_reg;

  reg f1_valid_reg;
  reg [`BW_CTX_W-1:0] f1_ctx_reg;
  reg f1_half_reg;
  reg [`BW_VOFF_W-1:0] f1_dst_reg;
  reg [`BW_AGG_CHUNK_W-1:0] f1_chunk_reg;
  reg [1:0] f1_kind_reg;
  reg [1:0] f1_op_reg;
  reg f1_write_reg;
  reg f1_final_reg;
  reg f1_carry_write_reg;
  reg [`BW_LANES/16-1:0] f1_mask_reg;
  reg [`BW_VTX_W-1:0] f1_count_reg;
  reg f2_valid_reg;
  reg [`BW_CTX_W-1:0] f2_ctx_reg;
  reg f2_half_reg;
  reg [`BW_VOFF_W-1:0] f2_dst_reg;
  reg [`BW_AGG_CHUNK_W-1:0] f2_chunk_reg;
  reg [1:0] f2_kind_reg;
  reg [1:0] f2_op_reg;
  reg f2_write_reg;
  reg f2_final_reg;
  reg f2_carry_write_reg;
  reg [`BW_LANES/16-1:0] f2_mask_reg;
  reg [`BW_VTX_W-1:0] f2_count_reg;

  // Stage 1
  reg s1_valid_reg;
  reg [`BW_CTX_W-1:0] s1_ctx_reg;
  reg s1_half_reg;
  reg [`BW_VOFF_W-1:0] s1_dst_reg;
  reg [`BW_AGG_CHUNK_W-1:0] s1_chunk_reg;
  reg [1:0] s1_kind_reg;
  reg [1:0] s1_op_reg;
  reg s1_write_reg;
  reg s1_final_reg;
  reg s1_carry_write_reg;
  reg [`BW_LANES/16-1:0] s1_mask_reg;
  reg [`BW_VTX_W-1:0] s1_count_reg;

  // Stage 2
  reg s2_valid_reg;
  reg [`BW_CTX_W-1:0] s2_ctx_reg;
  reg s2_half_reg;
  reg [`BW_VOFF_W-1:0] s2_dst_reg;
  reg [`BW_AGG_CHUNK_W-1:0] s2_chunk_reg;
  reg s2_write_reg;
  reg s2_final_reg;
  reg s2_carry_write_reg;
  reg [`BW_LANES/16-1:0] s2_mask_reg;
  reg [`BW_VTX_W-1:0] s2_count_reg;

  // Stage 3
  reg s3_valid_reg;
  reg [`BW_CTX_W-1:0] s3_ctx_reg;
  reg s3_half_reg;
  reg [`BW_VOFF_W-1:0] s3_dst_reg;
  reg [`BW_AGG_CHUNK_W-1:0] s3_chunk_reg;
  reg s3_write_reg;
  reg s3_final_reg;
  reg s3_carry_write_reg;
  reg [`BW_LANES/16-1:0] s3_mask_reg;
  reg [`BW_VTX_W-1:0] s3_count_reg;

  // Stages 4 and 5, used by the BF16 adders
  reg float_mode_reg;
  reg s4_valid_reg;
  reg [`BW_CTX_W-1:0] s4_ctx_reg;
  reg s4_half_reg;
  reg [`BW_VOFF_W-1:0] s4_dst_reg;
  reg [`BW_AGG_CHUNK_W-1:0] s4_chunk_reg;
  reg s4_write_reg;
  reg s4_final_reg;
  reg s4_carry_write_reg;
  reg [`BW_LANES/16-1:0] s4_mask_reg;
  reg [`BW_VTX_W-1:0] s4_count_reg;
  reg s5_valid_reg;
  reg [`BW_CTX_W-1:0] s5_ctx_reg;
  reg s5_half_reg;
  reg [`BW_VOFF_W-1:0] s5_dst_reg;
  reg [`BW_AGG_CHUNK_W-1:0] s5_chunk_reg;
  reg s5_write_reg;
  reg s5_final_reg;
  reg s5_carry_write_reg;
  reg [`BW_LANES/16-1:0] s5_mask_reg;
  reg [`BW_VTX_W-1:0] s5_count_reg;

  // The stage that writes: stage 3 for INT8, stage 5 behind the three-stage BF16 adders
  assign write_valid = float_mode_reg ? s5_valid_reg : s3_valid_reg;
  assign write_ctx = float_mode_reg ? s5_ctx_reg : s3_ctx_reg;
  assign write_half = float_mode_reg ? s5_half_reg : s3_half_reg;
  assign write_dst = float_mode_reg ? s5_dst_reg : s3_dst_reg;
  assign write_chunk = float_mode_reg ? s5_chunk_reg : s3_chunk_reg;
  assign write_row = float_mode_reg ? s5_write_reg : s3_write_reg;
  assign write_final = float_mode_reg ? s5_final_reg : s3_final_reg;
  assign write_carry = float_mode_reg ? s5_carry_write_reg : s3_carry_write_reg;
  assign write_mask = float_mode_reg ? s5_mask_reg : s3_mask_reg;
  assign write_count = float_mode_reg ? s5_count_reg : s3_count_reg;

  // The INT8 write stage is the last of the pair stages
  assign write_pair = !float_mode_reg && stage_pair_write_reg[STAGES-1];
  // The lower lanes take the upper lanes' result when the pair's second run goes on
  assign s2_swap = !float_mode_reg && stage_swap_reg[STAGES-2];
  assign write_pair_dst = stage_pair_dst_reg[(STAGES-1)*`BW_VOFF_W+:`BW_VOFF_W];
  assign write_pair_final = stage_pair_final_reg[STAGES-1];
  assign write_pair_count = stage_pair_count_reg[(STAGES-1)*`BW_VTX_W+:`BW_VTX_W];

  // The stage just ahead of it
  assign ahead_valid = float_mode_reg ? s4_valid_reg : s2_valid_reg;
  assign ahead_chunk = float_mode_reg ? s4_chunk_reg : s2_chunk_reg;

  assign float_mode = float_mode_reg;
  assign fold_valid = f1_valid_reg || f2_valid_reg;
  assign stages_empty = !f1_valid_reg && !f2_valid_reg && !s1_valid_reg && !s2_valid_reg && !s3_valid_reg &&
                        !s4_valid_reg && !s5_valid_reg;

  assign s1_valid = s1_valid_reg;
  assign s1_ctx = s1_ctx_reg;
  assign s1_chunk = s1_chunk_reg;
  assign s1_kind = s1_kind_reg;
  assign s1_op = s1_op_reg;
  assign s1_slot = s1_slot_reg;
  assign s1_pair = stage_pair_reg[2];
  assign s1_pair_kind = s1_pair_kind_reg;
  assign s2_valid = s2_valid_reg;
  assign s2_chunk = s2_chunk_reg;
  assign s3_valid = s3_valid_reg;
  assign s3_chunk = s3_chunk_reg;

  // Check the pair destinations still in the stages
  wire [STAGES-1:0] stage_valid = {s3_valid_reg, s2_valid_reg, s1_valid_reg, f2_valid_reg, f1_valid_reg};
  reg stage_write_pending;
  reg stage_pair_write_pending;
  integer stage;
  always @* begin
    stage_write_pending      = 1'b0;
    stage_pair_write_pending = 1'b0;
    for (stage = 0; stage < STAGES; stage = stage + 1) begin
      if (stage_valid[stage] && stage_pair_reg[stage]) begin
        if (stage_pair_dst_reg[stage*`BW_VOFF_W+:`BW_VOFF_W] == probe_dst) begin
          stage_write_pending = 1'b1;
        end
        if (stage_pair_dst_reg[stage*`BW_VOFF_W+:`BW_VOFF_W] == probe_pair_dst) begin
          stage_pair_write_pending = 1'b1;
        end
      end
    end
  end

  // Check the first destinations still in the stages
  assign write_pending =
      (f1_valid_reg && f1_write_reg && (f1_dst_reg == probe_dst)) ||
      (f2_valid_reg && f2_write_reg && (f2_dst_reg == probe_dst)) ||
      (s1_valid_reg && s1_write_reg && (s1_dst_reg == probe_dst)) ||
      (s2_valid_reg && s2_write_reg && (s2_dst_reg == probe_dst)) ||
      (s3_valid_reg && s3_write_reg && (s3_dst_reg == probe_dst)) ||
      (s4_valid_reg && s4_write_reg && (s4_dst_reg == probe_dst)) ||
      (s5_valid_reg && s5_write_reg && (s5_dst_reg == probe_dst)) ||
      stage_write_pending;
  assign pair_write_pending =
      (f1_valid_reg && f1_write_reg && (f1_dst_reg == probe_pair_dst)) ||
      (f2_valid_reg && f2_write_reg && (f2_dst_reg == probe_pair_dst)) ||
      (s1_valid_reg && s1_write_reg && (s1_dst_reg == probe_pair_dst)) ||
      (s2_valid_reg && s2_write_reg && (s2_dst_reg == probe_pair_dst)) ||
      (s3_valid_reg && s3_write_reg && (s3_dst_reg == probe_pair_dst)) ||
      stage_pair_write_pending;

  // Count partial rows held for items not yet in stage 2
  assign partial_reserved = {{SLOT_W{1'b0}}, f1_valid_reg && f1_slot_reg} +
                            {{SLOT_W{1'b0}}, f2_valid_reg && f2_slot_reg} +
                            {{SLOT_W{1'b0}}, s1_valid_reg && s1_slot_reg};

  // Pipeline valids
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
    end else if (advance) begin
      f1_valid_reg <= accept_item && !head_float;
      f2_valid_reg <= f1_valid_reg;
      s1_valid_reg <= (accept_item && head_float) || f2_valid_reg;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg && float_mode_reg;
      s5_valid_reg <= s4_valid_reg;
    end
    if (!rst_n) begin
      float_mode_reg <= 1'b0;
    end else if (accept_item) begin
      float_mode_reg <= head_float;
    end
  end

  // Pipeline payload
  always @(posedge clk) begin
    if (accept_item) begin
      f1_ctx_reg         <= head_ctx;
      f1_half_reg        <= head_half;
      f1_dst_reg         <= head_dst;
      f1_chunk_reg       <= head_chunk;
      f1_kind_reg        <= head_kind;
      f1_op_reg          <= head_op;
      f1_write_reg       <= head_write;
      f1_final_reg       <= head_final;
      f1_carry_write_reg <= head_carry_write;
      f1_mask_reg        <= head_mask;
      f1_count_reg       <= head_count;
    end
    if (advance) begin
      f2_ctx_reg         <= f1_ctx_reg;
      f2_half_reg        <= f1_half_reg;
      f2_dst_reg         <= f1_dst_reg;
      f2_chunk_reg       <= f1_chunk_reg;
      f2_kind_reg        <= f1_kind_reg;
      f2_op_reg          <= f1_op_reg;
      f2_write_reg       <= f1_write_reg;
      f2_final_reg       <= f1_final_reg;
      f2_carry_write_reg <= f1_carry_write_reg;
      f2_mask_reg        <= f1_mask_reg;
      f2_count_reg       <= f1_count_reg;
    end
    if (accept_item && head_float) begin
      s1_ctx_reg         <= head_ctx;
      s1_half_reg        <= head_half;
      s1_dst_reg         <= head_dst;
      s1_chunk_reg       <= head_chunk;
      s1_kind_reg        <= head_kind;
      s1_op_reg          <= head_op;
      s1_write_reg       <= head_write;
      s1_final_reg       <= head_final;
      s1_carry_write_reg <= head_carry_write;
      s1_mask_reg        <= head_mask;
      s1_count_reg       <= head_count;
    end else if (advance && f2_valid_reg) begin
      s1_ctx_reg         <= f2_ctx_reg;
      s1_half_reg        <= f2_half_reg;
      s1_dst_reg         <= f2_dst_reg;
      s1_chunk_reg       <= f2_chunk_reg;
      s1_kind_reg        <= f2_kind_reg;
      s1_op_reg          <= f2_op_reg;
      s1_write_reg       <= f2_write_reg;
      s1_final_reg       <= f2_final_reg;
      s1_carry_write_reg <= f2_carry_write_reg;
      s1_mask_reg        <= f2_mask_reg;
      s1_count_reg       <= f2_count_reg;
    end
    if (advance) begin
      s2_ctx_reg         <= s1_ctx_reg;
      s2_half_reg        <= s1_half_reg;
      s2_dst_reg         <= s1_dst_reg;
      s2_chunk_reg       <= s1_chunk_reg;
      s2_write_reg       <= s1_write_reg;
      s2_final_reg       <= s1_final_reg;
      s2_carry_write_reg <= s1_carry_write_reg;
      s2_mask_reg        <= s1_mask_reg;
      s2_count_reg       <= s1_count_reg;
      s3_ctx_reg         <= s2_ctx_reg;
      s3_half_reg        <= s2_half_reg;
      s3_dst_reg         <= s2_dst_reg;
      s3_chunk_reg       <= s2_chunk_reg;
      s3_write_reg       <= s2_write_reg;
      s3_final_reg       <= s2_final_reg;
      s3_carry_write_reg <= s2_carry_write_reg;
      s3_mask_reg        <= s2_mask_reg;
      s3_count_reg       <= s2_count_reg;
      s4_ctx_reg         <= s3_ctx_reg;
      s4_half_reg        <= s3_half_reg;
      s4_dst_reg         <= s3_dst_reg;
      s4_chunk_reg       <= s3_chunk_reg;
      s4_write_reg       <= s3_write_reg;
      s4_final_reg       <= s3_final_reg;
      s4_carry_write_reg <= s3_carry_write_reg;
      s4_mask_reg        <= s3_mask_reg;
      s4_count_reg       <= s3_count_reg;
      s5_ctx_reg         <= s4_ctx_reg;
      s5_half_reg        <= s4_half_reg;
      s5_dst_reg         <= s4_dst_reg;
      s5_chunk_reg       <= s4_chunk_reg;
      s5_write_reg       <= s4_write_reg;
      s5_final_reg       <= s4_final_reg;
      s5_carry_write_reg <= s4_carry_write_reg;
      s5_mask_reg        <= s4_mask_reg;
      s5_count_reg       <= s4_count_reg;
    end
  end

  // Second destination of a pair through the INT8 stages
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_pair_reg       <= {STAGES{1'b0}};
      stage_pair_write_reg <= {STAGES{1'b0}};
      stage_swap_reg       <= {STAGES{1'b0}};
    end else if (advance) begin
      stage_pair_reg <= {
        stage_pair_reg[STAGES-2:2],
        f2_valid_reg && stage_pair_reg[1],
        stage_pair_reg[0],
        accept_item && !head_float && head_pair
      };
      stage_pair_write_reg <= {
        stage_pair_write_reg[STAGES-2:2],
        f2_valid_reg && stage_pair_write_reg[1],
        stage_pair_write_reg[0],
        accept_item && !head_float && head_pair && head_pair_run_last
      };
      stage_swap_reg <= {
        stage_swap_reg[STAGES-2:2],
        f2_valid_reg && stage_swap_reg[1],
        stage_swap_reg[0],
        accept_item && !head_float && head_pair && !head_pair_run_last
      };
    end
    if (accept_item) begin
      f1_slot_reg      <= head_slot;
      f1_pair_kind_reg <= head_pair_kind;
    end
    if (advance) begin
      f2_slot_reg          <= f1_slot_reg;
      f2_pair_kind_reg     <= f1_pair_kind_reg;
      stage_pair_dst_reg   <= {stage_pair_dst_reg[(STAGES-1)*`BW_VOFF_W-1:0], head_pair_dst};
      stage_pair_final_reg <= {stage_pair_final_reg[STAGES-2:0], head_pair_final};
      stage_pair_count_reg <= {stage_pair_count_reg[(STAGES-1)*`BW_VTX_W-1:0], head_pair_count};
    end
    if (accept_item && head_float) begin
      s1_slot_reg      <= head_slot;
      s1_pair_kind_reg <= head_pair_kind;
    end else if (advance && f2_valid_reg) begin
      s1_slot_reg      <= f2_slot_reg;
      s1_pair_kind_reg <= f2_pair_kind_reg;
    end
  end

endmodule
