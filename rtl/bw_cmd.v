// Command unit
`include "bw_defs.vh"
`include "bw_cmd_wu.vh"

module bw_cmd (
    input wire clk,
    input wire rst_n,

    input wire [                    `BW_NCTX-1:0] cfg_open,
    input wire [                    `BW_NCTX-1:0] ctx_kill,
    input wire [                  `BW_NCTX*8-1:0] cfg_weight,
    input wire [          `BW_NCTX*`BW_PTR_W-1:0] cfg_ring_base,
    input wire [         `BW_NCTX*`BW_RING_W-1:0] cfg_ring_size,
    input wire [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    input wire [                            15:0] cfg_quantum,
    input wire [                `BW_WU_CAP_W-1:0] cfg_wu_cap,
    input wire [                  `BW_NCTX*6-1:0] cfg_rd_rate,
    input wire [                 `BW_NCTX*16-1:0] cfg_rd_depth,
    input wire [                  `BW_NCTX*6-1:0] cfg_wr_rate,

    // Doorbells and ring state
    input  wire                           db_valid,
    input  wire [          `BW_CTX_W-1:0] db_ctx,
    input  wire [         `BW_RING_W-1:0] db_tail,
    output wire [`BW_NCTX*`BW_RING_W-1:0] ring_head,
    output wire [           `BW_NCTX-1:0] ctx_busy,

    // Descriptor reads
    output wire                  m_ring_rd_valid,
    input  wire                  m_ring_rd_ready,
    output wire [ `BW_CTX_W-1:0] m_ring_rd_ctx,
    output wire [           1:0] m_ring_rd_win,
    output wire [ `BW_OFF_W-1:0] m_ring_rd_offset,
    output wire                  m_ring_rd_two,
    output wire [ `BW_TAG_W-1:0] m_ring_rd_tag,
    input  wire                  s_ring_rsp0_valid,
    input  wire [ `BW_CTX_W-1:0] s_ring_rsp0_ctx,
    input  wire [ `BW_TAG_W-1:0] s_ring_rsp0_tag,
    input  wire                  s_ring_rsp0_beat,
    input  wire                  s_ring_rsp0_err,
    input  wire [`BW_DATA_W-1:0] s_ring_rsp0_data,
    input  wire                  s_ring_rsp1_valid,
    input  wire [ `BW_CTX_W-1:0] s_ring_rsp1_ctx,
    input  wire [ `BW_TAG_W-1:0] s_ring_rsp1_tag,
    input  wire                  s_ring_rsp1_beat,
    input  wire                  s_ring_rsp1_err,
    input  wire [`BW_DATA_W-1:0] s_ring_rsp1_data,

    // Planner colptr reads
    output wire                  m_plan_rd_valid,
    input  wire                  m_plan_rd_ready,
    output wire [ `BW_CTX_W-1:0] m_plan_rd_ctx,
    output wire [           1:0] m_plan_rd_win,
    output wire [ `BW_OFF_W-1:0] m_plan_rd_offset,
    output wire                  m_plan_rd_two,
    output wire [ `BW_TAG_W-1:0] m_plan_rd_tag,
    input  wire                  s_plan_rsp0_valid,
    input  wire [ `BW_CTX_W-1:0] s_plan_rsp0_ctx,
    input  wire [ `BW_TAG_W-1:0] s_plan_rsp0_tag,
    input  wire                  s_plan_rsp0_beat,
    input  wire                  s_plan_rsp0_err,
    input  wire [`BW_DATA_W-1:0] s_plan_rsp0_data,
    input  wire                  s_plan_rsp1_valid,
    input  wire [ `BW_CTX_W-1:0] s_plan_rsp1_ctx,
    input  wire [ `BW_TAG_W-1:0] s_plan_rsp1_tag,
    input  wire                  s_plan_rsp1_beat,
    input  wire                  s_plan_rsp1_err,
    input  wire [`BW_DATA_W-1:0] s_plan_rsp1_data,

    // Work units to bw_edge
    output wire                 m_wu_valid,
    input  wire                 m_wu_ready,
    output wire [`BW_WUI_W-1:0] m_wu_info,

    // Aggregation-buffer halves
    input  wire [          1:0] half_free,
    output wire                 m_ivopen_valid,
    output wire                 m_ivopen_half,
    output wire [`BW_WUI_W-1:0] m_ivopen_info,

    // Retire reports from bw_agg
    input wire                    s_retire_valid,
    input wire [   `BW_CTX_W-1:0] s_retire_ctx,
    input wire [`BW_CHARGE_W-1:0] s_retire_est,
    input wire                    s_retire_bound,
    input wire [`BW_CHARGE_W-1:0] s_retire_cycles,
    input wire [`BW_CHARGE_W-1:0] s_retire_charge,
    input wire [`BW_CHARGE_W-1:0] s_retire_beats,

    // Progress of the work unit in bw_agg
    input wire [   `BW_CTX_W-1:0] s_progress_ctx,
    input wire [`BW_CHARGE_W-1:0] s_progress_done,

    // Row pass of a work unit finished in bw_edge, of whose info only a few fields are read
    input wire                 s_rows_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BW_WUI_W-1:0] s_rows_info,
    /* verilator lint_on UNUSEDSIGNAL */

    // Layer completions from bw_post
    input wire                 done_valid,
    input wire [`BW_CTX_W-1:0] done_ctx,
    input wire [ `BW_NCTX-1:0] cq_room,

    // Token buckets in bw_marb
    input  wire [          `BW_NCTX-1:0] wr_debt,
    input  wire [       `BW_NCTX*20-1:0] rd_avail,
    output wire                          m_resv_valid,
    output wire [         `BW_CTX_W-1:0] m_resv_ctx,
    output wire [      `BW_CHARGE_W-1:0] m_resv_beats,
    output wire                          m_refund_valid,
    output wire [         `BW_CTX_W-1:0] m_refund_ctx,
    output wire [      `BW_CHARGE_W-1:0] m_refund_left,

    output wire                   fault_valid,
    output wire [  `BW_CTX_W-1:0] fault_ctx,
    output wire [`BW_FAULT_W-1:0] fault_code,
    output wire [ `BW_ADDR_W-1:0] fault_addr,
    output wire [`BW_LAYER_W-1:0] fault_layer,

    // Layer of each context's descriptor and colptr reads
    output wire [`BW_NCTX*`BW_LAYER_W-1:0] ring_layer,
    output wire [`BW_NCTX*`BW_LAYER_W-1:0] plan_layer,

    output wire [`BW_NCTX-1:0] idle
);

  // Size rules
  generate
    if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
      bw_size_rule_ctx_width_matches_contexts u_rule ();
    end
    if ((`BW_GATHER_SLOTS % 4) != 0) begin : g_rule_gather_slots_multiple_of_four
      bw_size_rule_gather_slots_multiple_of_four u_rule ();
    end
    if (`BW_EDGE_COLUMNS > `BW_VMAX) begin : g_rule_edge_columns_within_interval
      bw_size_rule_edge_columns_within_interval u_rule ();
    end
    if ((`BW_PIPE_HALF_GRANULES & (`BW_PIPE_HALF_GRANULES - 1)) != 0) begin : g_rule_pipe_half_power_of_two
      bw_size_rule_pipe_half_power_of_two u_rule ();
    end
  endgenerate

  localparam NCTX = `BW_NCTX;
  localparam CW = `BW_CTX_W;
  localparam QW = `BW_CMDQ_W;
  localparam LOOKAHEAD = 4096;

  integer                       c;

  // A closed context is held cleared like a killed one
  wire    [           NCTX-1:0] ctx_clear = ctx_kill | ~cfg_open;

  reg     [           NCTX-1:0] faulted_reg;
  wire    [           NCTX-1:0] ctx_stop = faulted_reg;

  wire    [           NCTX-1:0] desc_valid;
  wire    [NCTX*`BW_DESC_W-1:0] desc_flat;
  wire    [NCTX*`BW_DESC_W-1:0] desc2_flat;
  wire    [NCTX*`BW_RING_W-1:0] desc_index;
  wire    [         NCTX*8-1:0] desc_seq;
  wire    [         NCTX*8-1:0] fetch_seq;
  wire    [           NCTX-1:0] fetch_busy;
  wire    [           NCTX-1:0] release_desc;

  wire    [                1:0] ring_fault_valid;
  wire    [           2*CW-1:0] ring_fault_ctx;
  wire    [  2*`BW_FAULT_W-1:0] ring_fault_code;
  wire    [    2*`BW_OFF_W-1:0] ring_fault_offset;

  bw_cmd_ring u_ring (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_clear    (ctx_clear),
      .ctx_stop     (ctx_stop),
      .cfg_ring_base(cfg_ring_base),
      .cfg_ring_size(cfg_ring_size),
      .db_valid     (db_valid),
      .db_ctx       (db_ctx),
      .db_tail      (db_tail),
      .ring_head    (ring_head),
      .release_desc (release_desc),
      .desc_valid   (desc_valid),
      .desc_flat    (desc_flat),
      .desc2_flat   (desc2_flat),
      .desc_index   (desc_index),
      .desc_seq     (desc_seq),
      .fetch_seq    (fetch_seq),
      .fetch_busy   (fetch_busy),
      .m_rd_valid   (m_ring_rd_valid),
      .m_rd_ready   (m_ring_rd_ready),
      .m_rd_ctx     (m_ring_rd_ctx),
      .m_rd_offset  (m_ring_rd_offset),
      .m_rd_tag     (m_ring_rd_tag),
      .s_rsp_valid  ({s_ring_rsp1_valid, s_ring_rsp0_valid}),
      .s_rsp_ctx    ({s_ring_rsp1_ctx, s_ring_rsp0_ctx}),
      .s_rsp_tag    ({s_ring_rsp1_tag, s_ring_rsp0_tag}),
      .s_rsp_err    ({s_ring_rsp1_err, s_ring_rsp0_err}),
      .s_rsp_data   ({s_ring_rsp1_data, s_ring_rsp0_data}),
      .fault_valid  (ring_fault_valid),
      .fault_ctx    (ring_fault_ctx),
      .fault_code   (ring_fault_code),
      .fault_offset (ring_fault_offset)
  );

  assign m_ring_rd_win = `BW_WIN_GRAPH;
  assign m_ring_rd_two = 1'b0;

  wire [     NCTX-1:0] plan_busy;
  wire [     NCTX-1:0] q_pop;
  wire [     NCTX-1:0] q_valid;
  wire [  NCTX*QW-1:0] q_data;
  wire                 plan_fault_valid;
  wire [       CW-1:0] plan_fault_ctx;
  wire [`BW_OFF_W-1:0] plan_fault_offset;

  bw_cmd_plan #(
      .LOOKAHEAD(LOOKAHEAD)
  ) u_plan (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_clear   (ctx_clear),
      .ctx_stop    (ctx_stop),
      .cfg_wu_cap  (cfg_wu_cap),
      .cfg_rd_rate (cfg_rd_rate),
      .cfg_rd_depth(cfg_rd_depth),
      .desc_valid  (desc_valid),
      .desc_flat   (desc_flat),
      .plan_busy   (plan_busy),
      .m_rd_valid  (m_plan_rd_valid),
      .m_rd_ready  (m_plan_rd_ready),
      .m_rd_ctx    (m_plan_rd_ctx),
      .m_rd_offset (m_plan_rd_offset),
      .m_rd_two    (m_plan_rd_two),
      .m_rd_tag    (m_plan_rd_tag),
      .s_rsp_valid ({s_plan_rsp1_valid, s_plan_rsp0_valid}),
      .s_rsp_ctx   ({s_plan_rsp1_ctx, s_plan_rsp0_ctx}),
      .s_rsp_tag   ({s_plan_rsp1_tag[2:0], s_plan_rsp0_tag[2:0]}),
      .s_rsp_beat  ({s_plan_rsp1_beat, s_plan_rsp0_beat}),
      .s_rsp_err   ({s_plan_rsp1_err, s_plan_rsp0_err}),
      .s_rsp_data  ({s_plan_rsp1_data, s_plan_rsp0_data}),
      .q_pop       (q_pop),
      .q_valid     (q_valid),
      .q_data      (q_data),
      .fault_valid (plan_fault_valid),
      .fault_ctx   (plan_fault_ctx),
      .fault_offset(plan_fault_offset)
  );

  assign m_plan_rd_win = `BW_WIN_GRAPH;

  wire                 out_valid;
  wire                 out_load;
  wire [       CW-1:0] out_ctx;
  wire [       QW-1:0] out_entry;
  wire                 out_iv_first;
  wire                 out_iv_close;
  wire                 out_half;
  wire [`BW_VTX_W-1:0] out_iv_base;
  wire [     NCTX-1:0] layer_out;
  wire [     NCTX-1:0] turn_hold;
  wire                 turn_active;
  wire [       CW-1:0] turn_ctx;
  wire [  NCTX*28-1:0] deficit_flat;

  // A rate of 0 leaves its bucket unlimited
  wire [NCTX-1:0] rd_limited;
  wire [NCTX-1:0] wr_limited;
  genvar g;
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_limited
      assign rd_limited[g] = (cfg_rd_rate[g*6+:6] != 6'd0);
      assign wr_limited[g] = (cfg_wr_rate[g*6+:6] != 6'd0);
    end
  endgenerate

  // Count half the aggregation estimate of a unit whose rows are requested, where the engine
  // keeps two terms per cycle on resident rows: INT8 rows that gather beats can pair (padded
  // to 16, 32, 64 or 128 elements), and a layer whose sources all fall in one window, so every
  // destination's terms form one run
  wire [10:0] rows_flen = s_rows_info[`BW_D_FLEN_IN];
  wire [23:0] rows_nv = s_rows_info[`BW_D_NV];
  wire rows_pad_ok = (rows_flen <= 11'd32) || ((rows_flen >= 11'd49) && (rows_flen <= 11'd64)) ||
                     ((rows_flen >= 11'd113) && (rows_flen <= 11'd128));
  localparam [23:0] WINDOW_LOW = `BW_GATHER_SLOTS / 4;
  localparam [23:0] WINDOW_HIGH = `BW_GATHER_SLOTS / 2;
  wire rows_one_window = (rows_nv <= WINDOW_LOW) ||
                         ((rows_nv <= WINDOW_HIGH) && ((rows_flen <= 11'd64) || (rows_flen == 11'd128)));
  wire rows_fast = (s_rows_info[`BW_D_FMT] == `BW_FMT_INT8) && rows_pad_ok && rows_one_window;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_CHARGE_W-1:0] rows_est = s_rows_info[`BW_WUI_AGG_EST];
  /* verilator lint_on UNUSEDSIGNAL */

  reg                    rows_valid_reg;
  reg [          CW-1:0] rows_ctx_reg;
  reg [`BW_CHARGE_W-1:0] rows_half_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      rows_valid_reg <= 1'b0;
    end else begin
      rows_valid_reg <= s_rows_valid && rows_fast;
    end
    rows_ctx_reg  <= s_rows_info[`BW_WUI_CTX];
    rows_half_reg <= {1'b0, rows_est[`BW_CHARGE_W-1:1]};
  end

  bw_cmd_sched #(
      .LOOKAHEAD(LOOKAHEAD)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_clear      (ctx_clear),
      .cfg_weight     (cfg_weight),
      .cfg_quantum    (cfg_quantum),
      .q_valid        (q_valid),
      .q_data         (q_data),
      .q_pop          (q_pop),
      .out_valid      (out_valid),
      .out_ready      (m_wu_ready),
      .out_load       (out_load),
      .out_ctx        (out_ctx),
      .out_entry      (out_entry),
      .out_iv_first   (out_iv_first),
      .out_iv_close   (out_iv_close),
      .out_half       (out_half),
      .out_iv_base    (out_iv_base),
      .half_free      (half_free),
      .s_retire_valid (s_retire_valid),
      .s_retire_ctx   (s_retire_ctx),
      .s_retire_est   (s_retire_est),
      .s_retire_bound (s_retire_bound),
      .s_retire_cycles(s_retire_cycles),
      .s_retire_charge(s_retire_charge),
      .s_retire_beats (s_retire_beats),
      .s_progress_ctx (s_progress_ctx),
      .s_progress_done(s_progress_done),
      .s_rows_valid   (rows_valid_reg),
      .s_rows_ctx     (rows_ctx_reg),
      .s_rows_half    (rows_half_reg),
      .done_valid     (done_valid),
      .done_ctx       (done_ctx),
      .cq_room        (cq_room),
      .wr_debt        (wr_debt),
      .wr_limited     (wr_limited),
      .rd_limited     (rd_limited),
      .rd_avail       (rd_avail),
      .m_resv_valid   (m_resv_valid),
      .m_resv_ctx     (m_resv_ctx),
      .m_resv_beats   (m_resv_beats),
      .m_refund_valid (m_refund_valid),
      .m_refund_ctx   (m_refund_ctx),
      .m_refund_left  (m_refund_left),
      .release_desc   (release_desc),
      .layer_out      (layer_out),
      .turn_hold      (turn_hold),
      .turn_active    (turn_active),
      .turn_ctx       (turn_ctx),
      .deficit_flat   (deficit_flat)
  );

  // Take the layer fields with the dispatched work unit
  reg [`BW_DESC_W-1:0] wu_desc_reg;
  reg [`BW_DESC_W-1:0] wu_desc2_reg;
  reg [`BW_RING_W-1:0] wu_index_reg;
  reg [           7:0] wu_seq_reg;
  always @(posedge clk) begin
    if (out_load) begin
      wu_desc_reg  <= desc_flat[turn_ctx*`BW_DESC_W+:`BW_DESC_W];
      wu_desc2_reg <= desc2_flat[turn_ctx*`BW_DESC_W+:`BW_DESC_W];
      wu_index_reg <= desc_index[turn_ctx*`BW_RING_W+:`BW_RING_W];
      wu_seq_reg   <= desc_seq[turn_ctx*8+:8];
    end
  end

  // Assemble the work-unit info
  reg [`BW_WUI_W-1:0] info;
  always @* begin
    info                       = {`BW_WUI_W{1'b0}};
    info[`BW_WUI_DESC]         = wu_desc_reg;
    info[`BW_WUI_CTX]          = out_ctx;
    info[`BW_WUI_HALF]         = out_half;
    info[`BW_WUI_RING_IDX]     = wu_index_reg;
    info[`BW_WUI_FIRST_VERTEX] = out_entry[`BW_CMDQ_FIRST_VERTEX];
    info[`BW_WUI_NUM_VERTEX]   = out_entry[`BW_CMDQ_NUM_VERTEX];
    info[`BW_WUI_END_VERTEX]   = out_entry[`BW_CMDQ_END_VERTEX];
    info[`BW_WUI_IV_BASE]      = out_iv_base;
    info[`BW_WUI_FIRST_EDGE]   = out_entry[`BW_CMDQ_FIRST_EDGE];
    info[`BW_WUI_NUM_EDGE]     = out_entry[`BW_CMDQ_NUM_EDGE];
    info[`BW_WUI_HUB]          = out_entry[`BW_CMDQ_HUB];
    info[`BW_WUI_HUB_FIRST]    = out_entry[`BW_CMDQ_HUB_FIRST];
    info[`BW_WUI_HUB_LAST]     = out_entry[`BW_CMDQ_HUB_LAST];
    info[`BW_WUI_IV_FIRST]     = out_iv_first;
    info[`BW_WUI_IV_CLOSE]     = out_iv_close;
    info[`BW_WUI_LAYER_LAST]   = out_entry[`BW_CMDQ_LAYER_LAST];
    info[`BW_WUI_AGG_EST]      = out_entry[`BW_CMDQ_AGG_EST];
    info[`BW_WUI_AGG_BOUND]    = out_entry[`BW_CMDQ_AGG_BOUND];
    info[`BW_WUI_LAYER_SEQ]    = wu_seq_reg;
    info[`BW_WUI_DESC2]        = wu_desc2_reg;
    info[`BW_WUI_CHARGE]       = out_entry[`BW_CMDQ_CHARGE];
    info[`BW_WUI_RD_BEATS]     = out_entry[`BW_CMDQ_RD_BEATS];
  end

  assign m_wu_valid     = out_valid;
  assign m_wu_info      = info;
  assign m_ivopen_valid = out_valid && m_wu_ready && out_iv_first;
  assign m_ivopen_half  = out_half;
  assign m_ivopen_info  = info;

  // Keep the first fault of each context until it is reported
  localparam LW = `BW_LAYER_W;

  reg     [       NCTX-1:0] fault_pend_reg;
  reg     [`BW_FAULT_W-1:0] fault_code_reg     [0:NCTX-1];
  reg     [  `BW_OFF_W-1:0] fault_off_reg      [0:NCTX-1];
  reg     [         LW-1:0] fault_layer_reg    [0:NCTX-1];
  reg                       report_valid_reg;
  reg     [         CW-1:0] report_ctx_reg;
  reg     [`BW_FAULT_W-1:0] report_code_reg;
  reg     [ `BW_GRAN_W-1:0] report_base_reg;
  reg     [  `BW_OFF_W-1:0] report_off_reg;
  reg     [         LW-1:0] report_layer_reg;
  reg                       fault_valid_reg;
  reg     [         CW-1:0] fault_ctx_reg;
  reg     [`BW_FAULT_W-1:0] fault_code_out_reg;
  reg     [ `BW_ADDR_W-1:0] fault_addr_reg;
  reg     [         LW-1:0] fault_layer_out_reg;

  reg                       report_any;
  reg     [         CW-1:0] report_ctx;
  integer                   k;
  always @* begin
    report_any = |fault_pend_reg;
    report_ctx = {CW{1'b0}};
    for (k = NCTX - 1; k >= 0; k = k - 1) begin
      if (fault_pend_reg[k]) begin
        report_ctx = k[CW-1:0];
      end
    end
  end

  // Select the pending fault in one cycle and form its address in the next
  always @(posedge clk) begin
    if (!rst_n) begin
      faulted_reg      <= {NCTX{1'b0}};
      fault_pend_reg   <= {NCTX{1'b0}};
      report_valid_reg <= 1'b0;
      fault_valid_reg  <= 1'b0;
    end else begin
      report_valid_reg <= report_any;
      fault_valid_reg  <= report_valid_reg;
      if (report_any) begin
        fault_pend_reg[report_ctx] <= 1'b0;
      end
      for (c = 0; c < NCTX; c = c + 1) begin
        if (ctx_clear[c]) begin
          faulted_reg[c]    <= 1'b0;
          fault_pend_reg[c] <= 1'b0;
        end else if (!faulted_reg[c]) begin
          if (ring_fault_valid[0] && (ring_fault_ctx[0+:CW] == c[CW-1:0])) begin
            faulted_reg[c]     <= 1'b1;
            fault_pend_reg[c]  <= 1'b1;
            fault_code_reg[c]  <= ring_fault_code[0 +: `BW_FAULT_W];
            fault_off_reg[c]   <= ring_fault_offset[0 +: `BW_OFF_W];
            fault_layer_reg[c] <= fetch_seq[c*8+:LW];
          end else if (ring_fault_valid[1] && (ring_fault_ctx[CW+:CW] == c[CW-1:0])) begin
            faulted_reg[c]     <= 1'b1;
            fault_pend_reg[c]  <= 1'b1;
            fault_code_reg[c]  <= ring_fault_code[`BW_FAULT_W +: `BW_FAULT_W];
            fault_off_reg[c]   <= ring_fault_offset[`BW_OFF_W +: `BW_OFF_W];
            fault_layer_reg[c] <= fetch_seq[c*8+:LW];
          end else if (plan_fault_valid && (plan_fault_ctx == c[CW-1:0])) begin
            faulted_reg[c]     <= 1'b1;
            fault_pend_reg[c]  <= 1'b1;
            fault_code_reg[c]  <= `BW_FAULT_COLPTR;
            fault_off_reg[c]   <= plan_fault_offset;
            fault_layer_reg[c] <= desc_seq[c*8+:LW];
          end
        end
      end
    end
    if (report_any) begin
      report_ctx_reg   <= report_ctx;
      report_code_reg  <= fault_code_reg[report_ctx];
      report_base_reg  <= cfg_win_base[(report_ctx*`BW_NWIN+0)*`BW_GRAN_W+:`BW_GRAN_W];
      report_off_reg   <= fault_off_reg[report_ctx];
      report_layer_reg <= fault_layer_reg[report_ctx];
    end
    if (report_valid_reg) begin
      fault_ctx_reg       <= report_ctx_reg;
      fault_code_out_reg  <= report_code_reg;
      fault_addr_reg      <= {report_base_reg, 6'd0} +
                             {{(`BW_ADDR_W-`BW_OFF_W){1'b0}}, report_off_reg};
      fault_layer_out_reg <= report_layer_reg;
    end
  end

  assign fault_valid = fault_valid_reg;
  assign fault_ctx   = fault_ctx_reg;
  assign fault_code  = fault_code_out_reg;
  assign fault_addr  = fault_addr_reg;
  assign fault_layer = fault_layer_out_reg;

  genvar layer_ctx;
  generate
    for (layer_ctx = 0; layer_ctx < NCTX; layer_ctx = layer_ctx + 1) begin : g_layer
      assign ring_layer[layer_ctx*LW+:LW] = fetch_seq[layer_ctx*8+:LW];
      assign plan_layer[layer_ctx*LW+:LW] = desc_seq[layer_ctx*8+:LW];

      wire unused_seq = &{1'b0, fetch_seq[layer_ctx*8+LW+:8-LW]};
    end
  endgenerate

  // Busy and idle per context
  reg [NCTX-1:0] idle_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= {NCTX{1'b1}};
    end else begin
      for (c = 0; c < NCTX; c = c + 1) begin
        idle_reg[c] <= !(fetch_busy[c] || plan_busy[c] || layer_out[c] || turn_hold[c] ||
                                 fault_pend_reg[c] || (report_valid_reg && (report_ctx_reg == c[CW-1:0])) ||
                                 (out_valid && (out_ctx == c[CW-1:0])));
      end
    end
  end

  assign idle     = idle_reg;
  assign ctx_busy = fetch_busy | layer_out;

  // Inputs this unit does not use
  wire unused_inputs = &{1'b0, s_ring_rsp0_beat, s_ring_rsp1_beat,
                           s_plan_rsp0_tag[`BW_TAG_W-1:3], s_plan_rsp1_tag[`BW_TAG_W-1:3],
                           turn_active, deficit_flat, cfg_win_base,
                           out_entry[`BW_CMDQ_GRID_END], out_entry[`BW_CMDQ_LAYER_FIRST],
                           out_entry[`BW_CMDQ_RD_KEEP], out_entry[`BW_CMDQ_RD_NEED]};

endmodule
