// Work-unit estimates and queues
`include "bw_defs.vh"
`include "bw_cmd_wu.vh"

module bw_cmd_plan_est (
    input wire clk,
    input wire rst_n,

    input wire [   `BW_NCTX-1:0] ctx_clear,
    input wire [`BW_NCTX*16-1:0] cfg_rd_depth,

    // Emitted work unit of the active context
    input wire                  emit,
    input wire [ `BW_CTX_W-1:0] emit_ctx,
    input wire [`BW_CMDQ_W-1:0] emit_entry,
    input wire [          12:0] emit_terms,
    input wire [          23:0] emit_vfirst,
    input wire [          23:0] emit_vend,
    input wire [          23:0] emit_vlast,
    input wire [          30:0] emit_efirst,
    input wire [          30:0] emit_elast,
    input wire [          12:0] emit_ecount,

    // Layer constants and graph arrays of the active context
    input wire [                 3:0] k_agg,
    input wire [                16:0] k_comb,
    input wire [                 5:0] k_row_beats,
    input wire [`BW_CMDQ_BEATS_W-1:0] k_keep,
    input wire                        k_self,
    input wire                        k_sampled,
    input wire                        k_coef,
    input wire [                31:0] a_colptr,
    input wire [                31:0] a_rowidx,
    input wire [                31:0] a_coef,
    input wire [                31:0] a_self,

    // Work-unit queues
    output wire [           `BW_NCTX-1:0] room,
    output wire [           `BW_NCTX-1:0] stage_busy,
    input  wire [           `BW_NCTX-1:0] q_pop,
    output wire [           `BW_NCTX-1:0] q_valid,
    output wire [`BW_NCTX*`BW_CMDQ_W-1:0] q_data
);

  localparam NCTX = `BW_NCTX;
  localparam CW = `BW_CTX_W;
  localparam QW = `BW_CMDQ_W;
  localparam LW = `BW_CMDQ_LEVEL_W;
  localparam BW = `BW_CMDQ_BEATS_W;

  integer range_index;
  genvar g;

  reg est_valid_reg;
  reg [CW-1:0] est_ctx_reg;
  reg [QW-1:0] est_entry_reg;

  reg span_valid_reg;
  reg [CW-1:0] span_ctx_reg;

  reg push_valid_reg;
  reg [CW-1:0] push_ctx_reg;
  reg [QW-1:0] push_entry_reg;

  wire [LW-1:0] level_of[0:NCTX-1];
  wire [QW-1:0] q_in;

  // Count the entries in the stages against the queue room
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_room
      wire est_here = est_valid_reg && (est_ctx_reg == g);
      wire span_here = span_valid_reg && (span_ctx_reg == g);
      wire push_here = push_valid_reg && (push_ctx_reg == g);
      wire [LW+1:0] used = {2'b0, level_of[g]} + {{(LW + 1) {1'b0}}, est_here} +
                           {{(LW + 1) {1'b0}}, span_here} + {{(LW + 1) {1'b0}}, push_here};
      assign room[g] = (used < `BW_CMDQ_DEPTH);
      assign stage_busy[g] = est_here || span_here || push_here;
    end
  endgenerate

  // Estimate stage
  wire coef_on = k_coef && !k_sampled;
  reg [12:0] est_terms_reg;
  reg [3:0] est_k_reg;
  reg [16:0] est_comb_k_reg;
  reg [5:0] est_row_beats_reg;
  reg [BW-1:0] est_keep_reg;
  reg [23:0] est_vfirst_reg;
  reg [23:0] est_vlast_reg;
  reg [23:0] est_vend_reg;
  reg [30:0] est_efirst_reg;
  reg [30:0] est_elast_reg;
  reg [31:0] est_colptr_reg;
  reg [31:0] est_rowidx_reg;
  reg [31:0] est_coef_reg;
  reg [31:0] est_self_reg;
  reg [3:0] est_on_reg;
  wire [16:0] est_agg_full = est_terms_reg * est_k_reg;
  wire [10:0] est_vertices = est_entry_reg[`BW_CMDQ_NUM_VERTEX];
  wire [5:0] est_groups = est_vertices[10:5] + {5'd0, |est_vertices[4:0]};
  wire [22:0] est_comb_full = est_groups * est_comb_k_reg;

  // Start and last byte of colptr, rowidx or sidx, coef and selfcoef
  wire [31:0] est_start[0:3];
  wire [31:0] est_last[0:3];
  assign est_start[0] = est_colptr_reg + {6'd0, est_vfirst_reg, 2'b00};
  assign est_last[0]  = est_colptr_reg + {6'd0, est_vend_reg, 2'b11};
  assign est_start[1] = est_rowidx_reg + {est_efirst_reg[29:0], 2'b00};
  assign est_last[1]  = est_rowidx_reg + {est_elast_reg[29:0], 2'b11};
  assign est_start[2] = est_coef_reg + {est_efirst_reg[30:0], 1'b0};
  assign est_last[2]  = est_coef_reg + {est_elast_reg[30:0], 1'b1};
  assign est_start[3] = est_self_reg + {7'd0, est_vfirst_reg, 1'b0};
  assign est_last[3]  = est_self_reg + {7'd0, est_vlast_reg, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      est_valid_reg <= 1'b0;
    end else begin
      est_valid_reg <= emit;
    end
    if (emit) begin
      est_ctx_reg <= emit_ctx;
      est_entry_reg <= emit_entry;
      est_terms_reg <= emit_terms;
      est_k_reg <= k_agg;
      est_comb_k_reg <= k_comb;
      est_row_beats_reg <= k_row_beats;
      est_keep_reg <= k_keep;
      est_vfirst_reg <= emit_vfirst;
      est_vlast_reg <= emit_vlast;
      est_vend_reg <= emit_vend;
      est_efirst_reg <= emit_efirst;
      est_elast_reg <= emit_elast;
      est_colptr_reg <= a_colptr;
      est_rowidx_reg <= k_sampled ? a_coef : a_rowidx;
      est_coef_reg <= a_coef;
      est_self_reg <= a_self;
      est_on_reg <= {
        coef_on && k_self, coef_on && (emit_ecount != 13'd0), emit_ecount != 13'd0, !k_sampled
      };
    end
  end

  // Span stage: beats of each range and feature beats of every term
  reg [25:0] span_beats_reg[0:3];
  reg [3:0] span_on_reg;
  reg [18:0] span_feat_reg;
  reg [16:0] span_agg_reg;
  reg [22:0] span_comb_reg;
  reg [QW-1:0] span_entry_reg;
  reg [BW-1:0] span_keep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      span_valid_reg <= 1'b0;
    end else begin
      span_valid_reg <= est_valid_reg && !ctx_clear[est_ctx_reg];
    end
    span_ctx_reg   <= est_ctx_reg;
    span_entry_reg <= est_entry_reg;
    span_on_reg    <= est_on_reg;
    span_feat_reg  <= est_terms_reg * est_row_beats_reg;
    span_agg_reg   <= est_agg_full;
    span_comb_reg  <= est_comb_full;
    span_keep_reg  <= est_keep_reg;
    for (range_index = 0; range_index < 4; range_index = range_index + 1) begin
      span_beats_reg[range_index] <= est_last[range_index][31:6] - est_start[range_index][31:6];
    end
  end

  // Queue push carries the larger estimate as the charge and the bound of read beats
  wire [BW-1:0] span_sum = (span_on_reg[0] ? span_beats_reg[0][BW-1:0] + 20'd1 : {BW{1'b0}}) +
                           (span_on_reg[1] ? span_beats_reg[1][BW-1:0] + 20'd1 : {BW{1'b0}}) +
                           (span_on_reg[2] ? span_beats_reg[2][BW-1:0] + 20'd1 : {BW{1'b0}}) +
                           (span_on_reg[3] ? span_beats_reg[3][BW-1:0] + 20'd1 : {BW{1'b0}});
  wire span_bound = ({6'd0, span_agg_reg} >= span_comb_reg);
  wire [BW-1:0] span_total = span_sum + {1'b0, span_feat_reg};
  wire [BW-1:0] span_need = span_total + 20'd8;
  wire [15:0] span_depth = cfg_rd_depth[span_ctx_reg*16+:16];
  always @(posedge clk) begin
    if (!rst_n) begin
      push_valid_reg <= 1'b0;
    end else begin
      push_valid_reg <= span_valid_reg && !ctx_clear[span_ctx_reg];
    end
    push_ctx_reg <= span_ctx_reg;
    push_entry_reg <= span_entry_reg;
    push_entry_reg[`BW_CMDQ_AGG_EST] <= {3'd0, span_agg_reg};
    push_entry_reg[`BW_CMDQ_AGG_BOUND] <= span_bound;
    push_entry_reg[`BW_CMDQ_CHARGE] <= span_bound ? {3'd0, span_agg_reg} : span_comb_reg[19:0];
    push_entry_reg[`BW_CMDQ_RD_BEATS] <= span_total;
    push_entry_reg[`BW_CMDQ_RD_KEEP] <= span_keep_reg;
    push_entry_reg[`BW_CMDQ_RD_NEED]   <= (span_need > {4'd0, span_depth}) ? {4'd0, span_depth} : span_need;
  end
  assign q_in = push_entry_reg;

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_queue
      wire pushed_here = push_valid_reg && (push_ctx_reg == g) && !ctx_clear[g];
      // Room is checked before the emit, so the ready is only watched by the checker
      /* verilator lint_off UNUSEDSIGNAL */
      wire in_ready;
      /* verilator lint_on UNUSEDSIGNAL */
      bw_fifo #(
          .WIDTH(QW),
          .DEPTH(`BW_CMDQ_DEPTH)
      ) u_queue (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(pushed_here),
          .s_ready(in_ready),
          .s_data (q_in),
          .m_valid(q_valid[g]),
          .m_ready(q_pop[g] || ctx_clear[g]),
          .m_data (q_data[g*QW+:QW]),
          .level  (level_of[g])
      );
    end
  endgenerate


endmodule
