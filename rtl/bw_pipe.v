// Engine hand-off buffer
`include "bw_defs.vh"

module bw_pipe (
    input wire clk,
    input wire rst_n,

    input wire [`BW_NCTX-1:0] ctx_kill,

    // Half allocation by bw_cmd
    output wire [          1:0] half_free,
    input  wire                 s_ivopen_valid,
    input  wire                 s_ivopen_half,
    // Only the owner and the row length are kept from the info
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`BW_WUI_W-1:0] s_ivopen_info,
    /* verilator lint_on UNUSEDSIGNAL */

    // Row writes from bw_agg
    input  wire                           s_pw_valid,
    output wire                           s_pw_ready,
    input  wire                           s_pw_half,
    input  wire [          `BW_CTX_W-1:0] s_pw_ctx,
    input  wire [         `BW_VOFF_W-1:0] s_pw_vertex,
    // Accesses start on a granule
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `BW_VOFF_W-1:0] s_pw_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          `BW_LANES/16-1:0] s_pw_mask,
    input  wire [`BW_LANES*`BW_ACC_W-1:0] s_pw_data,
    input  wire                           s_pw_final,
    input  wire [          `BW_VTX_W-1:0] s_pw_count,
    input  wire                           s_pw_pair,
    input  wire [         `BW_VOFF_W-1:0] s_pw_pair_vertex,
    input  wire                           s_pw_pair_final,
    input  wire [          `BW_VTX_W-1:0] s_pw_pair_count,

    // Partial-row reads from bw_agg
    input  wire                           s_pr_valid,
    output wire                           s_pr_ready,
    input  wire                           s_pr_half,
    input  wire [          `BW_CTX_W-1:0] s_pr_ctx,
    input  wire [         `BW_VOFF_W-1:0] s_pr_vertex,
    // Accesses start on a granule
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `BW_VOFF_W-1:0] s_pr_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                           s_pr_pair,
    input  wire [         `BW_VOFF_W-1:0] s_pr_pair_vertex,
    output wire                           m_pr_valid,
    output wire [`BW_LANES*`BW_ACC_W-1:0] m_pr_data,

    // Work-unit completion from bw_agg
    input wire                 s_wudone_valid,
    input wire [`BW_WUI_W-1:0] s_wudone_info,

    // Ready intervals to bw_comb
    output wire                 m_iv_valid,
    input  wire                 m_iv_ready,
    output wire                 m_iv_half,
    output wire [`BW_WUI_W-1:0] m_iv_info,

    // Row reads from bw_comb, one lane per side of the array
    input  wire [                           1:0] s_cr_valid,
    output wire [                           1:0] s_cr_ready,
    input  wire [                           1:0] s_cr_half,
    input  wire [            2*`BW_VOFF_W-1:0] s_cr_vertex,
    input  wire [             2*`BW_PIPE_GROUP_W-1:0] s_cr_group,
    input  wire [                           1:0] s_cr_hidden,
    output wire [                           1:0] m_cr_valid,
    output wire [2*`BW_PIPE_ELEMS*`BW_ACC_W-1:0] m_cr_data,
    output wire [2*`BW_PIPE_ELEMS*`BW_ACC_W-1:0] m_cr_data_upper,
    output wire [             2*`BW_VTX_W-1:0] m_cr_count,

    // Half release from bw_comb
    input wire s_release_valid,
    input wire s_release_half,

    // Hidden rows of a chained layer from bw_post
    input  wire                             s_hw_valid,
    output wire                             s_hw_ready,
    input  wire                             s_hw_half,
    input  wire [            `BW_CTX_W-1:0] s_hw_ctx,
    input  wire [           `BW_VOFF_W-1:0] s_hw_vertex,
    // Hidden writes start on a tile of BW_TILE_OUT elements
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `BW_VOFF_W-1:0] s_hw_first,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         `BW_TILE_OUT/16-1:0] s_hw_mask,
    input  wire [`BW_TILE_OUT*`BW_ACC_W-1:0] s_hw_data,

    output wire [`BW_NCTX-1:0] idle
);

  // Size rules
  generate
    if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
      bw_size_rule_ctx_width_matches_contexts u_rule ();
    end
    if ((`BW_LANES % 32) != 0) begin : g_rule_lanes_multiple_of_two_banks
      bw_size_rule_lanes_multiple_of_two_banks u_rule ();
    end
    if ((`BW_PIPE_ELEMS % 16) != 0) begin : g_rule_pipe_elems_multiple_of_granule
      bw_size_rule_pipe_elems_multiple_of_granule u_rule ();
    end
    if ((2 * `BW_PIPE_ELEMS) > `BW_LANES) begin : g_rule_two_blocks_fit_banks
      bw_size_rule_two_blocks_fit_banks u_rule ();
    end
    if ((`BW_TILE_OUT & (`BW_TILE_OUT - 1)) != 0 || `BW_TILE_OUT < 16) begin : g_rule_tile_out_power_of_two
      bw_size_rule_tile_out_power_of_two u_rule ();
    end
    if ((`BW_PIPE_ELEMS << `BW_PIPE_GROUP_W) != (1 << `BW_VOFF_W)) begin : g_rule_group_width_spans_longest_row
      bw_size_rule_group_width_spans_longest_row u_rule ();
    end
    if ((`BW_PIPE_HALF_GRANULES & (`BW_PIPE_HALF_GRANULES - 1)) != 0) begin : g_rule_pipe_half_power_of_two
      bw_size_rule_pipe_half_power_of_two u_rule ();
    end
  endgenerate

  localparam GRANULE_W = $clog2(`BW_PIPE_HALF_GRANULES);
  localparam GRANULE_BITS = 16 * `BW_ACC_W;
  localparam ROW_BITS = `BW_LANES * `BW_ACC_W;
  localparam BANKS = `BW_LANES / 16;
  localparam GROUP_W = `BW_PIPE_GROUP_W;
  localparam READ_GRANULES = `BW_PIPE_ELEMS / 16;
  // A combination read returns the named block and the one after it
  localparam PAIR_GRANULES = 2 * READ_GRANULES;
  localparam TILE_GRANULES = `BW_TILE_OUT / 16;
  localparam TILE_W = $clog2(`BW_TILE_OUT);
  localparam integer PAIR_OFFSET = BANKS / 2;
  localparam SEQ_W = 8;

  localparam [1:0] STATE_FREE = 2'd0;
  localparam [1:0] STATE_AGG = 2'd1;
  localparam [1:0] STATE_READY = 2'd2;
  localparam [1:0] STATE_COMB = 2'd3;

  integer h;
  integer c;
  integer g;
  integer l;

  // Half state
  reg [1:0] state_reg[0:1];
  reg [1:0] state_next[0:1];
  reg [`BW_CTX_W-1:0] owner_ctx_reg[0:1];
  reg [SEQ_W-1:0] owner_seq_reg[0:1];
  reg [6:0] row_granules_reg[0:1];
  reg [6:0] hidden_granules_reg[0:1];
  reg [`BW_WUI_W-1:0] close_info_reg[0:1];
  reg older_reg;
  reg older_next;
  reg [1:0] clear;
  reg [1:0] close;

  // Write pipeline
  reg pw1_valid_reg;
  reg pw1_half_reg;
  reg [`BW_CTX_W-1:0] pw1_ctx_reg;
  reg [GRANULE_W-1:0] pw1_granule_reg;
  reg [BANKS-1:0] pw1_mask_reg;
  reg [ROW_BITS-1:0] pw1_data_reg;
  reg [`BW_VOFF_W-1:0] pw1_vertex_reg;
  reg pw1_final_reg;
  reg [`BW_VTX_W-1:0] pw1_count_reg;
  reg pw1_pair_reg;
  reg [GRANULE_W-1:0] pw1_pair_granule_reg;
  reg [`BW_VOFF_W-1:0] pw1_pair_vertex_reg;
  reg pw1_pair_final_reg;
  reg [`BW_VTX_W-1:0] pw1_pair_count_reg;

  // Partial-read pipeline
  reg pr1_valid_reg;
  reg pr1_half_reg;
  reg [`BW_CTX_W-1:0] pr1_ctx_reg;
  reg [GRANULE_W-1:0] pr1_granule_reg;
  reg [`BW_VOFF_W-1:0] pr1_vertex_reg;
  reg [5:0] pr1_offset_reg;
  reg pr1_pair_reg;
  reg [GRANULE_W-1:0] pr1_pair_granule_reg;
  reg [`BW_VOFF_W-1:0] pr1_pair_vertex_reg;
  reg pr2_valid_reg;
  reg pr2_half_reg;
  reg pr2_ok_reg;
  reg [`BW_CTX_W-1:0] pr2_ctx_reg;
  reg [BANKS-1:0] pr2_keep_reg;
  reg pr3_valid_reg;
  reg [`BW_CTX_W-1:0] pr3_ctx_reg;
  reg [ROW_BITS-1:0] pr3_data_reg;

  // Hidden-write pipeline
  reg hw1_valid_reg;
  reg hw1_half_reg;
  reg [`BW_CTX_W-1:0] hw1_ctx_reg;
  reg [GRANULE_W-1:0] hw1_granule_reg;
  reg [TILE_GRANULES-1:0] hw1_mask_reg;
  reg [`BW_TILE_OUT*`BW_ACC_W-1:0] hw1_data_reg;
  reg [`BW_VOFF_W-1:0] hw1_vertex_reg;

  // Combination-read pipelines, one per lane
  reg [1:0] cr0_valid_reg;
  reg [1:0] cr0_half_reg;
  reg [1:0] cr0_hidden_reg;
  reg [2*`BW_VOFF_W-1:0] cr0_vertex_reg;
  reg [2*GROUP_W-1:0] cr0_group_reg;
  reg [1:0] cr1_valid_reg;
  reg [1:0] cr1_half_reg;
  reg [1:0] cr1_hidden_reg;
  reg [GRANULE_W-1:0] cr1_granule_reg[0:1];
  reg [`BW_VOFF_W-1:0] cr1_vertex_reg[0:1];
  reg [5:0] cr1_offset_reg[0:1];
  reg [1:0] cr2_valid_reg;
  reg [1:0] cr2_half_reg;
  reg [1:0] cr2_ok_reg;
  reg [PAIR_GRANULES-1:0] cr2_keep_reg[0:1];
  reg [1:0] cr3_valid_reg;
  reg [PAIR_GRANULES*GRANULE_BITS-1:0] cr3_data_reg[0:1];
  reg [`BW_VTX_W-1:0] cr3_count_reg[0:1];

  reg [`BW_NCTX-1:0] idle_reg;
  reg [`BW_NCTX-1:0] held;

  reg [BANKS-1:0] pr_keep;
  reg [PAIR_GRANULES-1:0] cr_keep[0:1];
  reg [ROW_BITS-1:0] pr_kept;
  reg [PAIR_GRANULES*GRANULE_BITS-1:0] cr_kept[0:1];

  wire [ROW_BITS-1:0] half_rdata[0:1];
  wire [`BW_VTX_W-1:0] half_rcount[0:1];

  // Granule of the first element of an access, wrapping inside the half
  // The products of a port access are formed for both halves and the half picks one after,
  // because the half arrives with the vertex and would otherwise steer every partial product.
  // Keep stops synthesis from sharing one multiplier behind a select of the row length.
  /* verilator lint_off UNUSEDSIGNAL */
  (* keep *) wire [16:0] pw_granule_of[0:1];
  (* keep *) wire [16:0] pr_granule_of[0:1];
  (* keep *) wire [16:0] pw_pair_granule_of[0:1];
  (* keep *) wire [16:0] pr_pair_granule_of[0:1];
  (* keep *) wire [16:0] hw_stride_of[0:1];

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_port_addr
      wire [6:0] row_granules = row_granules_reg[half];
      wire [6:0] hidden_granules = hidden_granules_reg[half];

      assign pw_granule_of[half] = s_pw_vertex * row_granules + {11'd0, s_pw_first[9:4]};
      assign pr_granule_of[half] = s_pr_vertex * row_granules + {11'd0, s_pr_first[9:4]};
      // The second row of a pair is addressed as if its access began half a row of banks earlier
      assign pw_pair_granule_of[half] = s_pw_pair_vertex * row_granules - PAIR_OFFSET[16:0];
      assign pr_pair_granule_of[half] = s_pr_pair_vertex * row_granules - PAIR_OFFSET[16:0];
      // Hidden row r ends where hidden row r - 1 starts, counting down from the top of the half
      assign hw_stride_of[half] = {7'd0, s_hw_vertex} * hidden_granules + {10'd0, hidden_granules};
    end
  endgenerate

  wire [16:0] pw_granule = pw_granule_of[s_pw_half];
  wire [16:0] pr_granule = pr_granule_of[s_pr_half];
  wire [16:0] pw_pair_granule = pw_pair_granule_of[s_pw_half];
  wire [16:0] pr_pair_granule = pr_pair_granule_of[s_pr_half];
  wire [16:0] hw_stride = hw_stride_of[s_hw_half];
  wire [16:0] cr_granule[0:1];
  wire [16:0] hr_stride[0:1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GRANULE_W-1:0] hr_granule[0:1];
  wire [5:0] cr_offset[0:1];
  wire [5:0] hw_offset = {s_hw_first[9:TILE_W], {(TILE_W - 4) {1'b0}}};
  wire [GRANULE_W-1:0] hw_granule = {{(GRANULE_W - 6) {1'b0}}, hw_offset} - hw_stride[GRANULE_W-1:0];

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_cr_addr
      wire [`BW_VOFF_W-1:0] vertex = cr0_vertex_reg[`BW_VOFF_W*lane+:`BW_VOFF_W];
      wire [GROUP_W-1:0] group = cr0_group_reg[GROUP_W*lane+:GROUP_W];
      wire [5:0] offset = group * READ_GRANULES[5:0];

      assign cr_offset[lane] = offset;
      assign cr_granule[lane] = vertex * row_granules_reg[cr0_half_reg[lane]] + {11'd0, offset};
      assign hr_stride[lane] = ({7'd0, vertex} + 17'd1) * hidden_granules_reg[cr0_half_reg[lane]];
      assign hr_granule[lane] = {{(GRANULE_W - 6) {1'b0}}, offset} - hr_stride[lane][GRANULE_W-1:0];
    end
  endgenerate

  wire [`BW_CTX_W-1:0] open_ctx = s_ivopen_info[`BW_WUI_CTX];
  wire [`BW_FLEN_W-1:0] open_flen = s_ivopen_info[`BW_D_FLEN_IN];
  wire [`BW_FLEN_W-1:0] open_hidden = s_ivopen_info[`BW_D_MLP_NEXT] ? s_ivopen_info[`BW_D_HIDDEN] : {`BW_FLEN_W{1'b0}};
  wire [`BW_CTX_W-1:0] done_ctx = s_wudone_info[`BW_WUI_CTX];
  wire [SEQ_W-1:0] done_seq = s_wudone_info[`BW_WUI_LAYER_SEQ];
  wire done_half = s_wudone_info[`BW_WUI_HALF];
  wire done_close = s_wudone_info[`BW_WUI_IV_CLOSE];

  // Open intervals leave for bw_comb oldest first
  wire queued0 = state_reg[0] == STATE_AGG || state_reg[0] == STATE_READY;
  wire queued1 = state_reg[1] == STATE_AGG || state_reg[1] == STATE_READY;
  wire head = (queued0 && queued1) ? older_reg : !queued0;
  wire iv_valid = (queued0 || queued1) && state_reg[head] == STATE_READY;
  wire iv_take = iv_valid && m_iv_ready;

  // Owner checks at stage 1
  wire pw_ok = state_reg[pw1_half_reg] == STATE_AGG && owner_ctx_reg[pw1_half_reg] == pw1_ctx_reg &&
               !ctx_kill[pw1_ctx_reg];
  wire pr_ok = state_reg[pr1_half_reg] == STATE_AGG && owner_ctx_reg[pr1_half_reg] == pr1_ctx_reg &&
               !ctx_kill[pr1_ctx_reg];
  // A lane meeting a partial read, or lane 0, on the same half is answered with zeros
  wire [1:0] cr_ok;
  assign cr_ok[0] = state_reg[cr1_half_reg[0]] == STATE_COMB &&
                    !(pr1_valid_reg && cr1_valid_reg[0] && pr1_half_reg == cr1_half_reg[0]);
  assign cr_ok[1] = state_reg[cr1_half_reg[1]] == STATE_COMB &&
                    !(pr1_valid_reg && cr1_valid_reg[1] && pr1_half_reg == cr1_half_reg[1]) &&
                    !(cr1_valid_reg[0] && cr1_valid_reg[1] && cr1_half_reg[0] == cr1_half_reg[1]);
  wire hw_ok = state_reg[hw1_half_reg] == STATE_COMB && owner_ctx_reg[hw1_half_reg] == hw1_ctx_reg &&
               !ctx_kill[hw1_ctx_reg];

  // Zero granules past the row, which may hold another row or an earlier tenant's data
  always @* begin
    for (g = 0; g < BANKS; g = g + 1) begin
      pr_keep[g] = (pr1_pair_reg && g >= BANKS / 2) ? (g[6:0] - PAIR_OFFSET[6:0]) < row_granules_reg[pr1_half_reg] :
                   ({1'b0, pr1_offset_reg} + g[6:0]) < row_granules_reg[pr1_half_reg];
      pr_kept[g*GRANULE_BITS+:GRANULE_BITS] =
          pr2_keep_reg[g] ? half_rdata[pr2_half_reg][g*GRANULE_BITS+:GRANULE_BITS] :
                            {GRANULE_BITS{1'b0}};
    end
    for (l = 0; l < 2; l = l + 1) begin
      for (g = 0; g < PAIR_GRANULES; g = g + 1) begin
        cr_keep[l][g] = ({1'b0, cr1_offset_reg[l]} + g[6:0]) <
                        (cr1_hidden_reg[l] ? hidden_granules_reg[cr1_half_reg[l]] :
                                             row_granules_reg[cr1_half_reg[l]]);
        cr_kept[l][g*GRANULE_BITS+:GRANULE_BITS] =
            cr2_keep_reg[l][g] ? half_rdata[cr2_half_reg[l]][g*GRANULE_BITS+:GRANULE_BITS] :
                                 {GRANULE_BITS{1'b0}};
      end
    end
  end

  // Half state transitions
  always @* begin
    older_next = older_reg;
    for (h = 0; h < 2; h = h + 1) begin
      state_next[h] = state_reg[h];
      clear[h]      = 1'b0;
      close[h]      = 1'b0;

      if (s_ivopen_valid && s_ivopen_half == h[0] && state_reg[h] == STATE_FREE &&
          !ctx_kill[open_ctx]) begin
        state_next[h] = STATE_AGG;
        clear[h] = 1'b1;
        older_next = (state_reg[1-h] == STATE_AGG || state_reg[1-h] == STATE_READY) ? !h[0] : h[0];
      end

      if (s_wudone_valid && done_close && done_half == h[0] && state_reg[h] == STATE_AGG &&
          owner_ctx_reg[h] == done_ctx && owner_seq_reg[h] == done_seq) begin
        state_next[h] = STATE_READY;
        close[h]      = 1'b1;
      end

      if (iv_take && head == h[0]) begin
        state_next[h] = STATE_COMB;
      end

      if (s_release_valid && s_release_half == h[0] && state_reg[h] == STATE_COMB) begin
        state_next[h] = STATE_FREE;
      end

      // A killed owner frees its half at once, except while bw_comb holds it. A half taken on m_iv
      // in the cycle of the kill is held too, because bw_comb will release it.
      if (ctx_kill[owner_ctx_reg[h]] && (state_reg[h] == STATE_AGG || state_reg[h] == STATE_READY) &&
          !(iv_take && head == h[0])) begin
        state_next[h] = STATE_FREE;
        clear[h]      = 1'b0;
        close[h]      = 1'b0;
      end
    end
  end

  // Contexts with a half or an access in flight
  always @* begin
    for (c = 0; c < `BW_NCTX; c = c + 1) begin
      held[c] = (pw1_valid_reg && pw1_ctx_reg == c[`BW_CTX_W-1:0]) ||
                (pr1_valid_reg && pr1_ctx_reg == c[`BW_CTX_W-1:0]) ||
                (pr2_valid_reg && pr2_ctx_reg == c[`BW_CTX_W-1:0]) ||
                (pr3_valid_reg && pr3_ctx_reg == c[`BW_CTX_W-1:0]) ||
                (hw1_valid_reg && hw1_ctx_reg == c[`BW_CTX_W-1:0]);
      for (h = 0; h < 2; h = h + 1) begin
        if ((state_reg[h] != STATE_FREE && owner_ctx_reg[h] == c[`BW_CTX_W-1:0]) ||
            (clear[h] && open_ctx == c[`BW_CTX_W-1:0])) begin
          held[c] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (h = 0; h < 2; h = h + 1) begin
      if (!rst_n) begin
        state_reg[h] <= STATE_FREE;
      end else begin
        state_reg[h] <= state_next[h];
      end
      if (clear[h]) begin
        owner_ctx_reg[h]    <= open_ctx;
        owner_seq_reg[h]    <= s_ivopen_info[`BW_WUI_LAYER_SEQ];
        row_granules_reg[h] <= open_flen[10:4] + {6'd0, |open_flen[3:0]};
        hidden_granules_reg[h] <= open_hidden[10:4] + {6'd0, |open_hidden[3:0]};
      end
      if (close[h]) begin
        close_info_reg[h] <= s_wudone_info;
      end
    end
    if (!rst_n) begin
      older_reg <= 1'b0;
      idle_reg  <= {`BW_NCTX{1'b1}};
    end else begin
      older_reg <= older_next;
      idle_reg  <= ~held;
    end
  end

  // Access pipelines, stage 1
  always @(posedge clk) begin
    if (!rst_n) begin
      pw1_valid_reg <= 1'b0;
      pr1_valid_reg <= 1'b0;
      cr0_valid_reg <= 2'b00;
      cr1_valid_reg <= 2'b00;
      hw1_valid_reg <= 1'b0;
      pr2_valid_reg <= 1'b0;
      cr2_valid_reg <= 2'b00;
      pr3_valid_reg <= 1'b0;
      cr3_valid_reg <= 2'b00;
    end else begin
      pw1_valid_reg <= s_pw_valid && !ctx_kill[s_pw_ctx];
      pr1_valid_reg <= s_pr_valid;
      cr0_valid_reg <= s_cr_valid;
      cr1_valid_reg <= cr0_valid_reg;
      hw1_valid_reg <= s_hw_valid && !ctx_kill[s_hw_ctx];
      pr2_valid_reg <= pr1_valid_reg;
      cr2_valid_reg <= cr1_valid_reg;
      pr3_valid_reg <= pr2_valid_reg;
      cr3_valid_reg <= cr2_valid_reg;
    end

    if (s_pw_valid) begin
      pw1_half_reg    <= s_pw_half;
      pw1_ctx_reg     <= s_pw_ctx;
      pw1_granule_reg <= pw_granule[GRANULE_W-1:0];
      pw1_mask_reg    <= s_pw_mask;
      pw1_data_reg    <= s_pw_data;
      pw1_vertex_reg  <= s_pw_vertex;
      pw1_final_reg   <= s_pw_final;
      pw1_count_reg   <= s_pw_count;
      pw1_pair_reg         <= s_pw_pair;
      pw1_pair_granule_reg <= pw_pair_granule[GRANULE_W-1:0];
      pw1_pair_vertex_reg  <= s_pw_pair_vertex;
      pw1_pair_final_reg   <= s_pw_pair_final;
      pw1_pair_count_reg   <= s_pw_pair_count;
    end
    if (s_pr_valid) begin
      pr1_half_reg    <= s_pr_half;
      pr1_ctx_reg     <= s_pr_ctx;
      pr1_granule_reg <= pr_granule[GRANULE_W-1:0];
      pr1_vertex_reg  <= s_pr_vertex;
      pr1_offset_reg  <= s_pr_first[9:4];
      pr1_pair_reg         <= s_pr_pair;
      pr1_pair_granule_reg <= pr_pair_granule[GRANULE_W-1:0];
      pr1_pair_vertex_reg  <= s_pr_pair_vertex;
    end
    // Register row reads before the granule product, because bw_comb drives them from across the block
    for (l = 0; l < 2; l = l + 1) begin
      if (s_cr_valid[l]) begin
        cr0_half_reg[l]                         <= s_cr_half[l];
        cr0_hidden_reg[l]                       <= s_cr_hidden[l];
        cr0_vertex_reg[`BW_VOFF_W*l+:`BW_VOFF_W] <= s_cr_vertex[`BW_VOFF_W*l+:`BW_VOFF_W];
        cr0_group_reg[GROUP_W*l+:GROUP_W]       <= s_cr_group[GROUP_W*l+:GROUP_W];
      end
      if (cr0_valid_reg[l]) begin
        cr1_half_reg[l]    <= cr0_half_reg[l];
        cr1_hidden_reg[l]  <= cr0_hidden_reg[l];
        cr1_granule_reg[l] <= cr0_hidden_reg[l] ? hr_granule[l] : cr_granule[l][GRANULE_W-1:0];
        cr1_vertex_reg[l]  <= cr0_vertex_reg[`BW_VOFF_W*l+:`BW_VOFF_W];
        cr1_offset_reg[l]  <= cr_offset[l];
      end
    end
    if (s_hw_valid) begin
      hw1_half_reg    <= s_hw_half;
      hw1_ctx_reg     <= s_hw_ctx;
      hw1_granule_reg <= hw_granule;
      hw1_mask_reg    <= s_hw_mask;
      hw1_data_reg    <= s_hw_data;
      hw1_vertex_reg  <= s_hw_vertex;
    end

    // Stage 2, reads in the RAMs
    pr2_half_reg <= pr1_half_reg;
    pr2_ctx_reg <= pr1_ctx_reg;
    pr2_ok_reg <= pr_ok;
    pr2_keep_reg <= pr_keep;
    cr2_half_reg <= cr1_half_reg;
    cr2_ok_reg <= cr_ok;
    for (l = 0; l < 2; l = l + 1) begin
      cr2_keep_reg[l] <= cr_keep[l];
    end

    // Stage 3, answers
    pr3_ctx_reg <= pr2_ctx_reg;
    pr3_data_reg <= pr2_ok_reg ? pr_kept : {ROW_BITS{1'b0}};
    for (l = 0; l < 2; l = l + 1) begin
      cr3_data_reg[l]  <= cr2_ok_reg[l] ? cr_kept[l] : {PAIR_GRANULES * GRANULE_BITS{1'b0}};
      cr3_count_reg[l] <= cr2_ok_reg[l] ? half_rcount[cr2_half_reg[l]] : {`BW_VTX_W{1'b0}};
    end
  end

  // Halves
  genvar index;
  generate
    for (index = 0; index < 2; index = index + 1) begin : g_half
      wire read_partial = pr1_valid_reg && pr1_half_reg == index;
      wire read_comb0 = cr1_valid_reg[0] && cr1_half_reg[0] == index;
      wire read_comb1 = cr1_valid_reg[1] && cr1_half_reg[1] == index;
      wire read_comb = read_comb0 || read_comb1;
      wire comb_lane = !read_comb0;
      // A half takes hidden rows only while combining and aggregated rows only while aggregating
      wire write_hidden = hw1_valid_reg && hw1_half_reg == index && hw_ok;
      wire write_row = pw1_valid_reg && pw1_half_reg == index && pw_ok;
      // Steer address and data by the half state alone and leave the owner checks to the enable,
      // because the kill inputs arrive late in the cycle
      wire steer_hidden = hw1_valid_reg && hw1_half_reg == index && state_reg[index] == STATE_COMB;
      wire steer_pair = pw1_valid_reg && pw1_half_reg == index && pw1_pair_reg && state_reg[index] == STATE_AGG;

      bw_pipe_half #(
          .BANKS       (BANKS),
          .GRANULE_BITS(GRANULE_BITS),
          .GRANULE_W   (GRANULE_W)
      ) u_half (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (clear[index]),
          .we      (write_row || write_hidden),
          .whidden (steer_hidden),
          .wgranule(steer_hidden ? hw1_granule_reg : pw1_granule_reg),
          .wmask   (steer_hidden ? {{(BANKS - TILE_GRANULES) {1'b0}}, hw1_mask_reg} : pw1_mask_reg),
          .wdata   (steer_hidden ? {{(ROW_BITS - `BW_TILE_OUT * `BW_ACC_W) {1'b0}}, hw1_data_reg} : pw1_data_reg),
          .wvertex (steer_hidden ? hw1_vertex_reg : pw1_vertex_reg),
          .wfinal  (pw1_final_reg),
          .wcount  (pw1_count_reg),
          .wpair   (steer_pair),
          .wpair_granule(pw1_pair_granule_reg),
          .wpair_vertex(pw1_pair_vertex_reg),
          .wpair_final(pw1_pair_final_reg),
          .wpair_count(pw1_pair_count_reg),
          .re      (read_partial || read_comb),
          .rhidden (!read_partial && cr1_hidden_reg[comb_lane]),
          .rgranule(read_partial ? pr1_granule_reg : cr1_granule_reg[comb_lane]),
          .rvertex (read_partial ? pr1_vertex_reg : cr1_vertex_reg[comb_lane]),
          .rpair   (read_partial && pr1_pair_reg),
          .rpair_granule(pr1_pair_granule_reg),
          .rpair_vertex(pr1_pair_vertex_reg),
          .rpair_span(row_granules_reg[index][$clog2(BANKS)-1:0]),
          .rdata   (half_rdata[index]),
          .rcount  (half_rcount[index])
      );
    end
  endgenerate

  assign half_free[0] = state_reg[0] == STATE_FREE;
  assign half_free[1] = state_reg[1] == STATE_FREE;

  assign s_pw_ready = rst_n;
  assign s_pr_ready = rst_n;
  assign s_cr_ready = {2{rst_n}};
  assign s_hw_ready = rst_n;

  assign m_pr_valid = rst_n && pr3_valid_reg;
  assign m_pr_data = pr3_data_reg;

  assign m_iv_valid = rst_n && iv_valid;
  assign m_iv_half = head;
  assign m_iv_info = close_info_reg[head];

  assign m_cr_valid = {2{rst_n}} & cr3_valid_reg;
  assign m_cr_data = {cr3_data_reg[1][0+:READ_GRANULES*GRANULE_BITS],
                      cr3_data_reg[0][0+:READ_GRANULES*GRANULE_BITS]};
  assign m_cr_data_upper = {cr3_data_reg[1][READ_GRANULES*GRANULE_BITS+:READ_GRANULES*GRANULE_BITS],
                            cr3_data_reg[0][READ_GRANULES*GRANULE_BITS+:READ_GRANULES*GRANULE_BITS]};
  assign m_cr_count = {cr3_count_reg[1], cr3_count_reg[0]};

  assign idle = idle_reg;

endmodule
