// Aggregation completion, retire and progress reports
`include "bw_defs.vh"

module bw_agg_report (
    input wire clk,
    input wire rst_n,

    input wire [`BW_NCTX-1:0] ctx_kill,
    input wire                flush,

    // Work unit in the engine
    input wire                    busy,
    input wire [`BW_CHARGE_W-1:0] cycles,

    // Head item
    input wire                 accept_item,
    input wire                 accept_marker,
    input wire [`BW_WUI_W-1:0] info,
    input wire [          2:0] terms,
    input wire                 pair,
    input wire [          1:0] pair_terms,

    // Work-unit completion to bw_pipe
    output wire                 m_wudone_valid,
    output wire [`BW_WUI_W-1:0] m_wudone_info,

    // Retire reports to bw_cmd
    output wire                    m_retire_valid,
    output wire [   `BW_CTX_W-1:0] m_retire_ctx,
    output wire [`BW_CHARGE_W-1:0] m_retire_est,
    output wire                    m_retire_bound,
    output wire [`BW_CHARGE_W-1:0] m_retire_cycles,

    // Progress of the work unit in the engine, to bw_cmd
    output wire [   `BW_CTX_W-1:0] m_progress_ctx,
    output wire [`BW_CHARGE_W-1:0] m_progress_done
);

  localparam [`BW_CHARGE_W-1:0] CYCLES_MAX = {`BW_CHARGE_W{1'b1}};

  wire [`BW_CTX_W-1:0] ctx = info[`BW_WUI_CTX];

  reg wudone_valid_reg;
  reg [`BW_WUI_W-1:0] wudone_info_reg;
  reg retire_valid_reg;
  reg [`BW_CTX_W-1:0] retire_ctx_reg;
  reg [`BW_CHARGE_W-1:0] retire_est_reg;
  reg retire_bound_reg;
  reg [`BW_CHARGE_W-1:0] retire_cycles_reg;

  // Completion and retire reports
  always @(posedge clk) begin
    if (!rst_n) begin
      wudone_valid_reg <= 1'b0;
      retire_valid_reg <= 1'b0;
    end else begin
      wudone_valid_reg <= accept_marker;
      retire_valid_reg <= accept_marker;
    end
    if (accept_marker) begin
      wudone_info_reg <= info;
      retire_ctx_reg <= ctx;
      retire_est_reg <= info[`BW_WUI_AGG_EST];
      retire_bound_reg <= info[`BW_WUI_AGG_BOUND];
      retire_cycles_reg <= !busy ? {{(`BW_CHARGE_W - 1){1'b0}}, 1'b1} :
                           (cycles == CYCLES_MAX) ? CYCLES_MAX : cycles + 1'b1;
    end
  end

  // Count estimate cycles done of the unit in the engine, one per term of each chunk,
  // up to its charge. The count clears with the marker, in the cycle the retire report leaves,
  // so bw_cmd never sees a retired unit's progress beside its own count.
  reg [`BW_CTX_W-1:0] progress_ctx_reg;
  reg [`BW_CHARGE_W-1:0] progress_done_reg;
  wire [2:0] all_terms = terms + (pair ? {1'b0, pair_terms} : 3'd0);
  wire [`BW_CHARGE_W:0] progress_sum = {1'b0, progress_done_reg} + {{(`BW_CHARGE_W - 2) {1'b0}}, all_terms};
  wire [`BW_CHARGE_W-1:0] progress_cap = info[`BW_WUI_CHARGE];
  always @(posedge clk) begin
    if (!rst_n) begin
      progress_ctx_reg  <= {`BW_CTX_W{1'b0}};
      progress_done_reg <= {`BW_CHARGE_W{1'b0}};
    end else if (accept_marker || flush || ctx_kill[progress_ctx_reg]) begin
      progress_done_reg <= {`BW_CHARGE_W{1'b0}};
    end else if (accept_item) begin
      progress_ctx_reg <= ctx;
      progress_done_reg <= (progress_sum > {1'b0, progress_cap}) ? progress_cap :
                                                                   progress_sum[`BW_CHARGE_W-1:0];
    end
  end

  assign m_wudone_valid = rst_n && wudone_valid_reg;
  assign m_wudone_info  = wudone_info_reg;

  assign m_retire_valid  = rst_n && retire_valid_reg;
  assign m_retire_ctx    = retire_ctx_reg;
  assign m_retire_est    = retire_est_reg;
  assign m_retire_bound  = retire_bound_reg;
  assign m_retire_cycles = retire_cycles_reg;

  assign m_progress_ctx  = progress_ctx_reg;
  assign m_progress_done = progress_done_reg;

endmodule
