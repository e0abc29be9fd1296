// Edge unit
`include "bw_defs.vh"

module bw_edge (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,

    // Work units from bw_cmd
    input  wire                                   s_wu_valid,
    output wire                                   s_wu_ready,
    input  wire [`BW_WUI_W-1:0]                   s_wu_info,

    // Graph reads
    output wire                                   m_rd_valid,
    input  wire                                   m_rd_ready,
    output wire [`BW_CTX_W-1:0]                   m_rd_ctx,
    output wire [1:0]                             m_rd_win,
    output wire [`BW_OFF_W-1:0]                   m_rd_offset,
    output wire                                   m_rd_two,
    output wire [`BW_TAG_W-1:0]                   m_rd_tag,
    input  wire                                   s_rsp0_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp0_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp0_tag,
    input  wire                                   s_rsp0_beat,
    input  wire                                   s_rsp0_err,
    input  wire [`BW_DATA_W-1:0]                  s_rsp0_data,
    input  wire                                   s_rsp1_valid,
    input  wire [`BW_CTX_W-1:0]                   s_rsp1_ctx,
    input  wire [`BW_TAG_W-1:0]                   s_rsp1_tag,
    input  wire                                   s_rsp1_beat,
    input  wire                                   s_rsp1_err,
    input  wire [`BW_DATA_W-1:0]                  s_rsp1_data,

    // Distinct source rows to bw_gather
    output wire                                   m_row_valid,
    input  wire                                   m_row_ready,
    output wire [2:0]                             m_row_count,
    output wire [`BW_ROW_LANES*`BW_VTX_W-1:0]     m_row_index,
    output wire                                   m_row_win_last,
    output wire [`BW_WUI_W-1:0]                   m_row_info,

    // Ordered edge stream to bw_gather
    output wire                                   m_edge_valid,
    input  wire                                   m_edge_ready,
    output wire                                   m_edge_marker,
    output wire                                   m_edge_drop,
    output wire [12:0]                            m_edge_windows,
    output wire [2:0]                             m_edge_count,
    output wire [`BW_EDGE_LANES*`BW_VTX_W-1:0]    m_edge_src,
    output wire [`BW_EDGE_LANES*`BW_VOFF_W-1:0]   m_edge_dst,
    output wire [`BW_EDGE_LANES*16-1:0]           m_edge_coef,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_self,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_run_first,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_run_last,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_dst_first,
    output wire [`BW_EDGE_LANES-1:0]              m_edge_dst_last,
    output wire                                   m_edge_win_last,
    output wire [`BW_WUI_W-1:0]                   m_edge_info,

    output wire                                   fault_valid,
    output wire [`BW_CTX_W-1:0]                   fault_ctx,
    output wire [`BW_FAULT_W-1:0]                 fault_code,
    output wire [`BW_ADDR_W-1:0]                  fault_addr,

    output wire [`BW_NCTX-1:0]                    idle,

    // Row stream of a work unit finished
    output wire                                   m_rows_valid,
    output wire [`BW_WUI_W-1:0]                   m_rows_info
);

  // Size rules
  generate
    if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
      bw_size_rule_ctx_width_matches_contexts u_rule ();
    end
    if ((1 << `BW_EDGE_SLOT_W) != `BW_EDGE_SLOTS) begin : g_rule_edge_slot_width_matches_slots
      bw_size_rule_edge_slot_width_matches_slots u_rule ();
    end
    if ((`BW_EDGE_COLUMNS & (`BW_EDGE_COLUMNS - 1)) != 0 || (`BW_EDGE_COLUMNS % 32) != 0) begin : g_rule_edge_columns_power_of_two
      bw_size_rule_edge_columns_power_of_two u_rule ();
    end
    if ({25'd0, `BW_EDGE_COLPTR_BEATS} != `BW_EDGE_COLUMNS / 16 + 8) begin : g_rule_colptr_beats_from_columns
      bw_size_rule_colptr_beats_from_columns u_rule ();
    end
    if ({23'd0, `BW_EDGE_ROWIDX_BEATS} != `BW_WU_CAP_MAX / 16 + 8) begin : g_rule_rowidx_beats_from_cap
      bw_size_rule_rowidx_beats_from_cap u_rule ();
    end
    if ({24'd0, `BW_EDGE_COEF_BEATS} != `BW_WU_CAP_MAX / 32 + 8) begin : g_rule_coef_beats_from_cap
      bw_size_rule_coef_beats_from_cap u_rule ();
    end
    if ({26'd0, `BW_EDGE_SELF_BEATS} != `BW_EDGE_COLUMNS / 32 + 8) begin : g_rule_self_beats_from_columns
      bw_size_rule_self_beats_from_columns u_rule ();
    end
  endgenerate

  localparam NSLOT   = `BW_EDGE_SLOTS;
  localparam SLOT_W  = `BW_EDGE_SLOT_W;
  localparam CREDITS = 128;
  localparam CREDIT_W  = 7;
  localparam BEAT_W  = 9;
  localparam OFF_W   = `BW_OFF_W;
  localparam PTR_W   = `BW_PTR_W;
  localparam WINDOW_BEAT_W = `BW_OFF_W - 6;
  localparam CNT_W   = 10;
  localparam ORDER   = 16;
  localparam ORDER_W = 4;
  localparam RSP_W   = `BW_DATA_W + `BW_TAG_W + 1 + `BW_CTX_W;

  // Region size per slot in 64-byte beats
  localparam COLPTR_BEATS = `BW_EDGE_COLPTR_BEATS;
  localparam ROWIDX_BEATS = `BW_EDGE_ROWIDX_BEATS;
  localparam COEF_BEATS   = `BW_EDGE_COEF_BEATS;
  localparam SELF_BEATS   = `BW_EDGE_SELF_BEATS;
  localparam COLPTR_ADDR_W = $clog2(NSLOT * COLPTR_BEATS);
  localparam ROWIDX_ADDR_W = $clog2(NSLOT * ROWIDX_BEATS);
  localparam COEF_ADDR_W   = $clog2(NSLOT * COEF_BEATS);
  localparam SELF_ADDR_W   = $clog2(NSLOT * SELF_BEATS);

  localparam KIND_COLPTR = 2'd0;
  localparam KIND_ROWIDX = 2'd1;
  localparam KIND_COEF   = 2'd2;
  localparam KIND_SELF   = 2'd3;

  localparam ST_FREE  = 2'd0;
  localparam ST_FETCH = 2'd1;
  localparam ST_READY = 2'd2;
  localparam ST_DEAD  = 2'd3;

  genvar g;
  integer i;

  // Slot table
  reg [1:0]           slot_state_reg [0:NSLOT-1];
  reg [NSLOT*`BW_WUI_W-1:0] slot_info_reg;
  reg                 slot_issued_all_reg [0:NSLOT-1];
  reg [CNT_W-1:0]     slot_issued_reg [0:NSLOT-1];
  reg [CNT_W-1:0]     slot_pushed_reg [0:NSLOT-1];
  reg [CNT_W-1:0]     slot_written_reg [0:NSLOT-1];
  reg                 slot_rowidx_known_reg [0:NSLOT-1];

  wire [NSLOT-1:0] slot_free;
  wire [NSLOT-1:0] slot_killed;
  wire [`BW_CTX_W-1:0] slot_ctx [0:NSLOT-1];

  generate
    for (g = 0; g < NSLOT; g = g + 1) begin : g_slot_flags
      assign slot_ctx[g]    = slot_info_reg[g * `BW_WUI_W + 512 +: `BW_CTX_W];
      assign slot_free[g]   = (slot_state_reg[g] == ST_FREE);
      assign slot_killed[g] = ((slot_state_reg[g] == ST_FETCH) || (slot_state_reg[g] == ST_READY)) &&
                              ctx_kill[slot_ctx[g]];
    end
  endgenerate

  // Pick lowest free slot
  reg [SLOT_W-1:0] alloc_slot;
  always @* begin
    alloc_slot = {SLOT_W{1'b0}};
    for (i = NSLOT - 1; i >= 0; i = i - 1) begin
      if (slot_free[i]) begin
        alloc_slot = i[SLOT_W-1:0];
      end
    end
  end

  // Dispatch-order queue with fetch, scan and output pointers. It has twice as many entries as slots,
  // because the entry of a killed work unit waits for the output after its slot is free again.
  reg [SLOT_W-1:0]    order_slot_reg [0:ORDER-1];
  reg [`BW_CTX_W-1:0] order_ctx_reg [0:ORDER-1];
  reg [ORDER-1:0]     order_drop_reg;
  reg [ORDER-1:0]     order_rows_done_reg;
  reg [12:0]          order_owed_reg [0:ORDER-1];
  reg [ORDER_W:0]     queue_wr_reg;
  reg [ORDER_W:0]     queue_fetch_reg;
  reg [ORDER_W:0]     queue_scan_reg;
  reg [ORDER_W:0]     queue_out_reg;
  reg [ORDER_W:0]     queue_turn_reg;

  wire queue_full = (queue_wr_reg[ORDER_W] != queue_out_reg[ORDER_W]) &&
                    (queue_wr_reg[ORDER_W-1:0] == queue_out_reg[ORDER_W-1:0]);

  assign s_wu_ready = rst_n && (|slot_free) && !queue_full;
  wire wu_take = s_wu_valid && s_wu_ready;

  // Fetch engine
  // Fetch reads only some fields of the info and the low bits of offsets
  /* verilator lint_off UNUSEDSIGNAL */
  wire             fetch_have  = (queue_fetch_reg != queue_wr_reg);
  wire [ORDER_W-1:0] fetch_entry = queue_fetch_reg[ORDER_W-1:0];
  wire [SLOT_W-1:0] fetch_slot = order_slot_reg[fetch_entry];
  wire [`BW_WUI_W-1:0] fetch_info = slot_info_reg[fetch_slot * `BW_WUI_W +: `BW_WUI_W];
  wire             fetch_live  = fetch_have && !order_drop_reg[fetch_entry] &&
                                 (slot_state_reg[fetch_slot] == ST_FETCH) && !ctx_kill[slot_ctx[fetch_slot]];

  reg [1:0]        fetch_kind_reg;
  reg [WINDOW_BEAT_W-1:0] fetch_beat_reg;

  // Beat range of the current kind, registered in the first cycle of the kind, so that the read
  // request leaves from flops and not from the info multiplexer and the range adders
  reg              range_ready_reg;
  reg [WINDOW_BEAT_W-1:0] range_first_reg;
  reg [WINDOW_BEAT_W-1:0] range_last_reg;
  reg              range_empty_reg;
  reg [CREDIT_W:0]   credit_reg;

  wire [`BW_D_AGG]  fetch_agg     = fetch_info[`BW_D_AGG];
  wire              fetch_selfl   = fetch_info[`BW_D_SELF];
  wire              fetch_hub     = fetch_info[`BW_WUI_HUB];
  wire [10:0]       fetch_num     = fetch_hub ? 11'd1 : fetch_info[`BW_WUI_NUM_VERTEX];
  wire [31:0]       fetch_first_v = {8'd0, fetch_info[`BW_WUI_FIRST_VERTEX]};
  wire [31:0]       fetch_first_e = fetch_info[`BW_WUI_FIRST_EDGE];
  wire [31:0]       fetch_num_e   = {19'd0, fetch_info[`BW_WUI_NUM_EDGE]};
  wire              fetch_coef_on = (fetch_agg == `BW_AGG_SUM_COEF);
  wire              fetch_sampled = fetch_info[`BW_D_SAMPLED];

  // Byte range of the current kind, at the width of a window offset
  wire [OFF_W-1:0] fetch_colptr  = {{(OFF_W - PTR_W) {1'b0}}, fetch_info[`BW_D_COLPTR]};
  wire [OFF_W-1:0] fetch_rowidx  = {{(OFF_W - PTR_W) {1'b0}}, fetch_info[`BW_D_ROWIDX]};
  wire [OFF_W-1:0] fetch_coef    = {{(OFF_W - PTR_W) {1'b0}}, fetch_info[`BW_D_COEF]};
  wire [OFF_W-1:0] fetch_self    = {{(OFF_W - PTR_W) {1'b0}}, fetch_info[`BW_D_SELFCOEF]};
  wire [OFF_W-1:0] fetch_v_words = {{(OFF_W - 34) {1'b0}}, fetch_first_v, 2'b00};
  wire [OFF_W-1:0] fetch_v_pairs = {{(OFF_W - 33) {1'b0}}, fetch_first_v, 1'b0};
  wire [OFF_W-1:0] fetch_e_words = {{(OFF_W - 34) {1'b0}}, fetch_first_e, 2'b00};
  wire [OFF_W-1:0] fetch_e_pairs = {{(OFF_W - 33) {1'b0}}, fetch_first_e, 1'b0};

  reg [OFF_W-1:0] range_start;
  reg [OFF_W-1:0] range_bytes;
  always @* begin
    case (fetch_kind_reg)
      KIND_COLPTR: begin
        range_start = fetch_colptr + fetch_v_words;
        range_bytes = {{(OFF_W - 13) {1'b0}}, fetch_num, 2'b00} + {{(OFF_W - 3) {1'b0}}, 3'd4};
      end
      KIND_ROWIDX: begin
        range_start = (fetch_sampled ? fetch_coef : fetch_rowidx) + fetch_e_words;
        range_bytes = {{(OFF_W - 34) {1'b0}}, fetch_num_e, 2'b00};
      end
      KIND_COEF: begin
        range_start = fetch_coef + fetch_e_pairs;
        range_bytes = fetch_coef_on ? {{(OFF_W - 33) {1'b0}}, fetch_num_e, 1'b0} : {OFF_W{1'b0}};
      end
      default: begin
        range_start = fetch_self + fetch_v_pairs;
        range_bytes = (fetch_coef_on && fetch_selfl) ? {{(OFF_W - 12) {1'b0}}, fetch_num, 1'b0} :
                                                       {OFF_W{1'b0}};
      end
    endcase
  end

  wire [WINDOW_BEAT_W-1:0] range_first_beat = range_start[OFF_W-1:6];
  wire [        OFF_W-1:0] range_end_byte   = range_start + range_bytes - 1'b1;
  wire [WINDOW_BEAT_W-1:0] range_last_beat  = range_end_byte[OFF_W-1:6];
  wire                     range_empty      = (range_bytes == {OFF_W{1'b0}}) ||
                                              (fetch_sampled && (fetch_kind_reg != KIND_ROWIDX));
  wire [WINDOW_BEAT_W-1:0] cur_beat         = fetch_beat_reg;
  wire                     cur_two          = !cur_beat[0] && (cur_beat != range_last_reg);
  wire [WINDOW_BEAT_W-1:0] cur_rel          = cur_beat - range_first_reg;
  wire                     cur_last         = cur_two ? (cur_beat + 1'b1 == range_last_reg) :
                                                        (cur_beat == range_last_reg);
  wire [CREDIT_W:0] cur_need     = cur_two ? 2 : 1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_rd_valid  = rst_n && fetch_live && range_ready_reg && !range_empty_reg && (credit_reg >= cur_need);
  assign m_rd_ctx    = slot_ctx[fetch_slot];
  assign m_rd_win    = `BW_WIN_GRAPH;
  assign m_rd_offset = {cur_beat, 6'd0};
  assign m_rd_two    = cur_two;
  // Place the slot in the top three tag bits at every slot count
  reg [2:0] fetch_slot_tag;
  always @* begin
    fetch_slot_tag                = 3'd0;
    fetch_slot_tag[SLOT_W-1:0]    = fetch_slot;
  end

  assign m_rd_tag    = {fetch_slot_tag, fetch_kind_reg, cur_rel[10:0]};

  wire rd_take    = m_rd_valid && m_rd_ready;
  wire kind_done  = fetch_live && range_ready_reg && (range_empty_reg || (rd_take && cur_last));
  wire fetch_done = kind_done && (fetch_kind_reg == KIND_SELF);
  wire fetch_skip = fetch_have && !fetch_live;

  // Response queues, one per port
  wire             rsp_push [0:1];
  wire [RSP_W-1:0] rsp_in   [0:1];
  wire             rsp_ready_unused [0:1];
  wire             rsp_have [0:1];
  wire [RSP_W-1:0] rsp_head [0:1];
  wire             rsp_pop  [0:1];

  // Drop error beats, so their slot waits for the kill that the error raises
  assign rsp_push[0] = s_rsp0_valid && !s_rsp0_err && !ctx_kill[s_rsp0_ctx];
  assign rsp_push[1] = s_rsp1_valid && !s_rsp1_err && !ctx_kill[s_rsp1_ctx];
  assign rsp_in[0]   = {s_rsp0_ctx, s_rsp0_beat, s_rsp0_tag, s_rsp0_data};
  assign rsp_in[1]   = {s_rsp1_ctx, s_rsp1_beat, s_rsp1_tag, s_rsp1_data};

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_rsp
      wire [$clog2(CREDITS+1)-1:0] rsp_level_unused;
      bw_fifo #(
        .WIDTH (RSP_W),
        .DEPTH (CREDITS)
      ) u_rsp_fifo (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (rsp_push[g]),
        .s_ready (rsp_ready_unused[g]),
        .s_data  (rsp_in[g]),
        .m_valid (rsp_have[g]),
        .m_ready (rsp_pop[g]),
        .m_data  (rsp_head[g]),
        .level   (rsp_level_unused)
      );
    end
  endgenerate

  // Split queue heads
  wire [`BW_DATA_W-1:0] head_data [0:1];
  wire [SLOT_W-1:0]     head_slot [0:1];
  wire [1:0]            head_kind [0:1];
  wire [BEAT_W-1:0]     head_beat [0:1];
  wire [`BW_CTX_W-1:0]  head_ctx  [0:1];
  wire                  head_keep [0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_head
      // Tags above the region beat stay zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`BW_TAG_W-1:0] tag = rsp_head[g][`BW_DATA_W +: `BW_TAG_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign head_data[g] = rsp_head[g][`BW_DATA_W-1:0];
      assign head_slot[g] = tag[13 +: SLOT_W];
      assign head_kind[g] = tag[12:11];
      assign head_beat[g] = tag[BEAT_W-1:0] + {{(BEAT_W-1){1'b0}}, rsp_head[g][`BW_DATA_W + `BW_TAG_W]};
      assign head_ctx[g]  = rsp_head[g][RSP_W-1 -: `BW_CTX_W];
      assign head_keep[g] = (slot_state_reg[head_slot[g]] == ST_FETCH) &&
                            (slot_ctx[head_slot[g]] == head_ctx[g]) && !ctx_kill[head_ctx[g]];
    end
  endgenerate

  // Drain both heads when they write different regions
  reg drain_turn_reg;
  wire both_have  = rsp_have[0] && rsp_have[1];
  wire same_kind  = (head_kind[0] == head_kind[1]);
  assign rsp_pop[0] = rsp_have[0] && (!both_have || !same_kind || !drain_turn_reg);
  assign rsp_pop[1] = rsp_have[1] && (!both_have || !same_kind || drain_turn_reg);

  // Region writes
  reg               region_we    [0:3];
  reg [11:0]        region_waddr [0:3];
  reg [`BW_DATA_W-1:0] region_wdata [0:3];

  function [11:0] region_addr;
    input [1:0]        kind;
    input [SLOT_W-1:0] slot;
    input [BEAT_W-1:0] beat;
    begin
      case (kind)
        KIND_COLPTR: region_addr = slot * COLPTR_BEATS + {3'd0, beat};
        KIND_ROWIDX: region_addr = slot * ROWIDX_BEATS + {3'd0, beat};
        KIND_COEF:   region_addr = slot * COEF_BEATS + {3'd0, beat};
        default:     region_addr = slot * SELF_BEATS + {3'd0, beat};
      endcase
    end
  endfunction

  always @* begin
    for (i = 0; i < 4; i = i + 1) begin
      region_we[i]    = 1'b0;
      region_waddr[i] = 12'd0;
      region_wdata[i] = head_data[0];
    end
    if (rsp_pop[0] && head_keep[0]) begin
      region_we[head_kind[0]]    = 1'b1;
      region_waddr[head_kind[0]] = region_addr(head_kind[0], head_slot[0], head_beat[0]);
      region_wdata[head_kind[0]] = head_data[0];
    end
    if (rsp_pop[1] && head_keep[1]) begin
      region_we[head_kind[1]]    = 1'b1;
      region_waddr[head_kind[1]] = region_addr(head_kind[1], head_slot[1], head_beat[1]);
      region_wdata[head_kind[1]] = head_data[1];
    end
  end

  // Region RAMs, read by the scan
  wire                  region_re    [0:3];
  wire [11:0]           region_raddr [0:3];
  wire [`BW_DATA_W-1:0] region_rdata [0:3];
  wire [`BW_DATA_W-1:0] rowidx_next_rdata;
  wire [`BW_DATA_W-1:0] coef_next_rdata;

  bw_ram_1r1w #(
    .WIDTH (`BW_DATA_W),
    .DEPTH (NSLOT * COLPTR_BEATS)
  ) u_colptr_ram (
    .clk   (clk),
    .re    (region_re[0]),
    .raddr (region_raddr[0][COLPTR_ADDR_W-1:0]),
    .rdata (region_rdata[0]),
    .we    (region_we[0]),
    .waddr (region_waddr[0][COLPTR_ADDR_W-1:0]),
    .wdata (region_wdata[0])
  );

  bw_edge_pair #(
    .WIDTH (`BW_DATA_W),
    .DEPTH (NSLOT * ROWIDX_BEATS)
  ) u_rowidx_ram (
    .clk        (clk),
    .re         (region_re[1]),
    .raddr      (region_raddr[1][ROWIDX_ADDR_W-1:0]),
    .rdata      (region_rdata[1]),
    .rdata_next (rowidx_next_rdata),
    .we         (region_we[1]),
    .waddr      (region_waddr[1][ROWIDX_ADDR_W-1:0]),
    .wdata      (region_wdata[1])
  );

  bw_edge_pair #(
    .WIDTH (`BW_DATA_W),
    .DEPTH (NSLOT * COEF_BEATS)
  ) u_coef_ram (
    .clk        (clk),
    .re         (region_re[2]),
    .raddr      (region_raddr[2][COEF_ADDR_W-1:0]),
    .rdata      (region_rdata[2]),
    .rdata_next (coef_next_rdata),
    .we         (region_we[2]),
    .waddr      (region_waddr[2][COEF_ADDR_W-1:0]),
    .wdata      (region_wdata[2])
  );

  bw_ram_1r1w #(
    .WIDTH (`BW_DATA_W),
    .DEPTH (NSLOT * SELF_BEATS)
  ) u_self_ram (
    .clk   (clk),
    .re    (region_re[3]),
    .raddr (region_raddr[3][SELF_ADDR_W-1:0]),
    .rdata (region_rdata[3]),
    .we    (region_we[3]),
    .waddr (region_waddr[3][SELF_ADDR_W-1:0]),
    .wdata (region_wdata[3])
  );

  // Scan takes fetched slots in dispatch order and steps over dropped work units
  wire [ORDER_W-1:0] scan_entry = queue_scan_reg[ORDER_W-1:0];
  wire               scan_have  = (queue_scan_reg != queue_fetch_reg);
  wire [SLOT_W-1:0]  scan_slot  = order_slot_reg[scan_entry];
  wire               scan_skip  = scan_have && order_drop_reg[scan_entry];
  wire               scan_valid = scan_have && !order_drop_reg[scan_entry] &&
                                  (slot_state_reg[scan_slot] == ST_READY) && !ctx_kill[slot_ctx[scan_slot]];
  wire               scan_ready;
  wire               scan_own;
  wire               scan_done;
  wire [SLOT_W-1:0]  scan_done_slot;
  wire [ORDER_W-1:0] scan_cur_entry;
  wire [`BW_NCTX-1:0] scan_busy;

  wire                        out_start_ready;
  wire                        scan_row_push;
  wire [2:0]                  scan_row_push_count;
  wire [`BW_EDGE_LANES*27-1:0] scan_row_push_items;
  wire [`BW_CTX_W-1:0]        scan_row_push_ctx;
  wire                        row_space;
  wire                        edge_push;
  wire [2:0]                  edge_push_count;
  wire [`BW_EDGE_LANES*57-1:0] edge_push_items;
  wire                        scan_release_push;
  wire                        release_ready;
  wire                        region_done;

  // Rows go into the row queue in dispatch order. The turn entry's rows come from the row pass
  // when it takes single-window units, and otherwise from the scan, which takes a windowed unit
  // only in its turn.
  wire [ORDER_W-1:0]   turn_entry = queue_turn_reg[ORDER_W-1:0];
  wire                 turn_have  = (queue_turn_reg != queue_wr_reg);
  wire [SLOT_W-1:0]    turn_slot  = order_slot_reg[turn_entry];
  wire [`BW_WUI_W-1:0] turn_info  = slot_info_reg[turn_slot * `BW_WUI_W +: `BW_WUI_W];
  wire                 turn_drop  = order_drop_reg[turn_entry];
  reg                  turn_seen_reg;
  reg                  turn_started_reg;
  wire                 turn_new   = turn_have && !turn_seen_reg;
  wire                 rows_turn  = turn_have && turn_seen_reg && (scan_entry == turn_entry);

  wire                 rows_valid_in;
  wire                 rows_ready;
  wire                 rows_own;
  wire                 rows_start_push;
  wire [ORDER_W-1:0]   rows_start_entry;
  wire [`BW_WUI_W-1:0] rows_start_info;
  wire                 rows_row_push;
  wire [2:0]           rows_row_push_count;
  wire [`BW_EDGE_LANES*27-1:0] rows_row_push_items;
  wire [`BW_CTX_W-1:0] rows_row_push_ctx;
  wire                 rows_release_push;
  wire [SLOT_W-1:0]    rows_release_slot;
  wire [ORDER_W-1:0]   rows_release_entry;
  wire                 rows_done;
  wire                 rows_owner_valid;
  wire [SLOT_W-1:0]    rows_owner_slot;
  wire [`BW_NCTX-1:0]  rows_busy;
  wire                 rows_re;
  wire [ROWIDX_ADDR_W-1:0] rows_raddr;
  wire [`BW_DATA_W-1:0] rows_rdata;
  reg  [1:0]           rows_clear;

  // The row pass starts once the unit's rowidx range is known, and reads each beat once it is
  // written. Beats return in any order, so each one has a written bit of its own.
  reg  [NSLOT*ROWIDX_BEATS-1:0] rowidx_seen_reg;
  integer seen_beat;
  wire rows_beat_ready;
  wire turn_fetched = slot_rowidx_known_reg[turn_slot] &&
                      ((slot_state_reg[turn_slot] == ST_FETCH) || (slot_state_reg[turn_slot] == ST_READY));
  assign rows_valid_in = turn_have && turn_seen_reg && !turn_drop && !turn_started_reg && rows_own &&
                         turn_fetched && !ctx_kill[slot_ctx[turn_slot]];
  wire rows_take = rows_valid_in && rows_ready;

  // Pass the turn on after the unit's end item, or over a dropped unit whose rows never started
  wire scan_end_push = scan_row_push && scan_row_push_items[25];
  wire turn_skip     = turn_have && turn_seen_reg && turn_drop && !turn_started_reg;
  wire turn_next     = turn_skip || (turn_started_reg && (rows_done || scan_end_push));

  // Drop a half's claims when the turn reaches a unit that opens an interval on it, whatever
  // takes its rows. A dropped entry may name a slot that has been given to another unit, so both
  // halves are cleared past it, which costs only reuse.
  always @* begin
    rows_clear = 2'b00;
    if (turn_new) begin
      if (turn_drop) begin
        rows_clear = 2'b11;
      end else if (turn_info[`BW_WUI_IV_FIRST]) begin
        rows_clear[turn_info[`BW_WUI_HALF]] = 1'b1;
      end
    end
  end

  assign rows_beat_ready = rowidx_seen_reg[rows_raddr];

  // Mark written rowidx beats, and clear a slot's marks when it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      rowidx_seen_reg <= {(NSLOT*ROWIDX_BEATS){1'b0}};
    end else begin
      for (i = 0; i < NSLOT; i = i + 1) begin
        for (seen_beat = 0; seen_beat < ROWIDX_BEATS; seen_beat = seen_beat + 1) begin
          if (wu_take && (alloc_slot == i[SLOT_W-1:0])) begin
            rowidx_seen_reg[i * ROWIDX_BEATS + seen_beat] <= 1'b0;
          end
        end
      end
      if (region_we[1]) begin
        rowidx_seen_reg[region_waddr[1][ROWIDX_ADDR_W-1:0]] <= 1'b1;
      end
    end
  end

  bw_ram_1r1w #(
    .WIDTH (`BW_DATA_W),
    .DEPTH (NSLOT * ROWIDX_BEATS)
  ) u_rows_ram (
    .clk   (clk),
    .re    (rows_re),
    .raddr (rows_raddr),
    .rdata (rows_rdata),
    .we    (region_we[1]),
    .waddr (region_waddr[1][ROWIDX_ADDR_W-1:0]),
    .wdata (region_wdata[1])
  );

  bw_edge_rows #(
    .SLOT_W       (SLOT_W),
    .ROWIDX_BEATS (ROWIDX_BEATS),
    .ADDR_W       (ROWIDX_ADDR_W)
  ) u_rows (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctx_kill       (ctx_kill),
    .s_valid        (rows_valid_in),
    .s_ready        (rows_ready),
    .s_own          (rows_own),
    .s_slot         (turn_slot),
    .s_entry        (turn_entry),
    .s_info         (turn_info),
    .clear          (rows_clear),
    .rowidx_re      (rows_re),
    .rowidx_ready   (rows_beat_ready),
    .rowidx_raddr   (rows_raddr),
    .rowidx_rdata   (rows_rdata),
    .start_push     (rows_start_push),
    .start_entry    (rows_start_entry),
    .start_info     (rows_start_info),
    .start_ready    (out_start_ready),
    .row_push       (rows_row_push),
    .row_push_count (rows_row_push_count),
    .row_push_items (rows_row_push_items),
    .row_push_ctx   (rows_row_push_ctx),
    .row_space      (row_space),
    .release_push   (rows_release_push),
    .release_slot   (rows_release_slot),
    .release_entry  (rows_release_entry),
    .release_ready  (release_ready),
    .done           (rows_done),
    .owner_valid    (rows_owner_valid),
    .owner_slot     (rows_owner_slot),
    .busy           (rows_busy)
  );

  // Row queue inputs, which the row pass and the scan never drive in the same cycle
  wire                 scan_start_push = scan_valid && scan_ready && !scan_own;
  wire                 out_start_push  = rows_start_push || scan_start_push;
  wire [ORDER_W-1:0]   out_start_entry = rows_start_push ? rows_start_entry : scan_entry;
  wire [`BW_WUI_W-1:0] out_start_info  = rows_start_push ? rows_start_info :
                                         slot_info_reg[scan_slot * `BW_WUI_W +: `BW_WUI_W];
  wire                 row_push        = rows_row_push || scan_row_push;
  wire [2:0]           row_push_count  = rows_row_push ? rows_row_push_count : scan_row_push_count;
  wire [`BW_EDGE_LANES*27-1:0] row_push_items = rows_row_push ? rows_row_push_items : scan_row_push_items;
  wire [`BW_CTX_W-1:0] row_push_ctx    = rows_row_push ? rows_row_push_ctx : scan_row_push_ctx;
  wire                 release_push    = rows_release_push || scan_release_push;

  bw_edge_scan u_scan (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctx_kill         (ctx_kill),
    .cfg_win_base     (cfg_win_base),
    .s_start_valid    (scan_valid),
    .s_start_ready    (scan_ready),
    .s_start_slot     (scan_slot),
    .s_start_info     (slot_info_reg[scan_slot * `BW_WUI_W +: `BW_WUI_W]),
    .s_start_own      (scan_own),
    .rows_turn        (rows_turn),
    .done             (scan_done),
    .done_slot        (scan_done_slot),
    .colptr_re        (region_re[0]),
    .colptr_raddr     (region_raddr[0]),
    .colptr_rdata     (region_rdata[0]),
    .rowidx_re        (region_re[1]),
    .rowidx_raddr     (region_raddr[1]),
    .rowidx_rdata     (region_rdata[1]),
    .rowidx_next_rdata (rowidx_next_rdata),
    .coef_re          (region_re[2]),
    .coef_raddr       (region_raddr[2]),
    .coef_rdata       (region_rdata[2]),
    .coef_next_rdata  (coef_next_rdata),
    .self_re          (region_re[3]),
    .self_raddr       (region_raddr[3]),
    .self_rdata       (region_rdata[3]),
    .s_start_entry    (scan_entry),
    .entry            (scan_cur_entry),
    .out_start_ready  (out_start_ready),
    .row_push         (scan_row_push),
    .row_push_count   (scan_row_push_count),
    .row_push_items   (scan_row_push_items),
    .row_push_ctx     (scan_row_push_ctx),
    .row_space        (row_space),
    .edge_push        (edge_push),
    .edge_push_count  (edge_push_count),
    .edge_push_items  (edge_push_items),
    .release_push     (scan_release_push),
    .release_ready    (release_ready),
    .region_done      (region_done),
    .fault_valid      (fault_valid),
    .fault_ctx        (fault_ctx),
    .fault_code       (fault_code),
    .fault_addr       (fault_addr),
    .busy             (scan_busy)
  );

  wire scan_take = scan_valid && scan_ready;
  wire scan_pop  = scan_take || scan_skip;

  // Slot the scan works on, which a kill frees only after the scan has left it
  reg              scan_owner_valid_reg;
  reg [SLOT_W-1:0] scan_owner_slot_reg;

  // Row queue and row transfers
  wire                 row_win_load;
  wire                 row_win_drop;
  wire                 row_win_taken;
  wire                 row_hold_valid;
  wire [ORDER_W-1:0]   row_hold_entry;
  wire                 rows_done_valid;
  wire [ORDER_W-1:0]   rows_done_entry;
  wire [`BW_NCTX-1:0]  row_busy;

  bw_edge_out u_out (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctx_kill        (ctx_kill),
    .entry_drop      (order_drop_reg),
    .start_push      (out_start_push),
    .start_entry     (out_start_entry),
    .start_info      (out_start_info),
    .start_ready     (out_start_ready),
    .row_push        (row_push),
    .row_push_count  (row_push_count),
    .row_push_items  (row_push_items),
    .row_ctx         (row_push_ctx),
    .row_space       (row_space),
    .row_win_load    (row_win_load),
    .row_win_drop    (row_win_drop),
    .row_win_taken   (row_win_taken),
    .row_hold_valid  (row_hold_valid),
    .row_hold_entry  (row_hold_entry),
    .rows_done_valid (rows_done_valid),
    .rows_done_entry (rows_done_entry),
    .m_row_valid     (m_row_valid),
    .m_row_ready     (m_row_ready),
    .m_row_count     (m_row_count),
    .m_row_index     (m_row_index),
    .m_row_win_last  (m_row_win_last),
    .m_row_info      (m_row_info),
    .busy            (row_busy)
  );

  // Edge queue regions, one per slot
  wire [ORDER_W-1:0]   head_entry = queue_out_reg[ORDER_W-1:0];
  wire                 head_valid = (queue_out_reg != queue_wr_reg);
  wire [NSLOT-1:0]     slot_clear;
  wire                 head_pop;
  wire                 win_loaded;
  wire                 win_shown_valid;
  wire [ORDER_W-1:0]   win_shown_entry;
  wire                 free_valid;
  wire [SLOT_W-1:0]    free_slot;
  wire                 hold_valid;
  wire [SLOT_W-1:0]    hold_slot;
  wire [SLOT_W-1:0]    edge_slot;
  wire [`BW_CTX_W-1:0] edge_ctx;

  // Drop the edges the scan still writes for a killed work unit
  wire push_live = !ctx_kill[slot_ctx[scan_done_slot]];

  bw_edge_queue u_queue (
    .clk              (clk),
    .rst_n            (rst_n),
    .edge_push        (edge_push && push_live),
    .edge_push_count  (edge_push_count),
    .edge_push_items  (edge_push_items),
    .edge_slot        (scan_done_slot),
    .release_push     (release_push),
    .release_entry    (rows_release_push ? rows_release_entry : scan_cur_entry),
    .release_slot     (rows_release_push ? rows_release_slot : scan_done_slot),
    .release_whole    (rows_release_push),
    .release_ready    (release_ready),
    .region_done      (region_done),
    .slot_clear       (slot_clear),
    .row_win_load     (row_win_load),
    .row_win_drop     (row_win_drop),
    .row_win_taken    (row_win_taken),
    .row_hold_valid   (row_hold_valid),
    .row_hold_entry   (row_hold_entry),
    .head_valid       (head_valid),
    .head_entry       (head_entry),
    .head_slot        (order_slot_reg[head_entry]),
    .head_drop        (order_drop_reg[head_entry]),
    .head_rows_done   (order_rows_done_reg[head_entry]),
    .head_owed        (order_owed_reg[head_entry]),
    .head_ctx         (order_ctx_reg[head_entry]),
    .entry_drop       (order_drop_reg),
    .head_pop         (head_pop),
    .win_loaded       (win_loaded),
    .win_shown_valid  (win_shown_valid),
    .win_shown_entry  (win_shown_entry),
    .free_valid       (free_valid),
    .free_slot        (free_slot),
    .hold_valid       (hold_valid),
    .hold_slot        (hold_slot),
    .m_edge_valid     (m_edge_valid),
    .m_edge_ready     (m_edge_ready),
    .m_edge_marker    (m_edge_marker),
    .m_edge_drop      (m_edge_drop),
    .m_edge_windows   (m_edge_windows),
    .m_edge_count     (m_edge_count),
    .m_edge_src       (m_edge_src),
    .m_edge_dst       (m_edge_dst),
    .m_edge_coef      (m_edge_coef),
    .m_edge_self      (m_edge_self),
    .m_edge_run_first (m_edge_run_first),
    .m_edge_run_last  (m_edge_run_last),
    .m_edge_dst_first (m_edge_dst_first),
    .m_edge_dst_last  (m_edge_dst_last),
    .m_edge_win_last  (m_edge_win_last),
    .m_edge_slot      (edge_slot),
    .m_edge_ctx       (edge_ctx)
  );

  // A dropped marker names only its context
  reg [`BW_WUI_W-1:0] drop_info;
  always @* begin
    drop_info = {`BW_WUI_W{1'b0}};
    drop_info[`BW_WUI_CTX] = edge_ctx;
  end

  assign m_edge_info = m_edge_drop ? drop_info : slot_info_reg[edge_slot * `BW_WUI_W +: `BW_WUI_W];

  // Clear a region when its slot is taken or killed
  generate
    for (g = 0; g < NSLOT; g = g + 1) begin : g_clear
      assign slot_clear[g] = slot_killed[g] || (wu_take && (alloc_slot == g));
    end
  endgenerate

  // Credits come back as beats leave the queues, and for beats a kill will never deliver
  reg [CREDIT_W:0] credit_back;
  always @* begin
    credit_back = {{CREDIT_W{1'b0}}, rsp_pop[0]} + {{CREDIT_W{1'b0}}, rsp_pop[1]};
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (slot_killed[i] && (slot_state_reg[i] == ST_FETCH)) begin
        credit_back = credit_back + slot_issued_reg[i][CREDIT_W:0] - slot_pushed_reg[i][CREDIT_W:0];
      end
    end
  end

  // Per-slot beat counts
  reg [CNT_W-1:0] pushed_inc [0:NSLOT-1];
  reg [CNT_W-1:0] written_inc [0:NSLOT-1];
  always @* begin
    for (i = 0; i < NSLOT; i = i + 1) begin
      pushed_inc[i]  = {CNT_W{1'b0}};
      written_inc[i] = {CNT_W{1'b0}};

      if (rsp_push[0] && (s_rsp0_tag[13 +: SLOT_W] == i[SLOT_W-1:0])) begin
        pushed_inc[i] = pushed_inc[i] + 1'b1;
      end
      if (rsp_push[1] && (s_rsp1_tag[13 +: SLOT_W] == i[SLOT_W-1:0])) begin
        pushed_inc[i] = pushed_inc[i] + 1'b1;
      end
      if (rsp_pop[0] && head_keep[0] && (head_slot[0] == i[SLOT_W-1:0])) begin
        written_inc[i] = written_inc[i] + 1'b1;
      end
      if (rsp_pop[1] && head_keep[1] && (head_slot[1] == i[SLOT_W-1:0])) begin
        written_inc[i] = written_inc[i] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_wr_reg      <= {(ORDER_W+1){1'b0}};
      queue_fetch_reg   <= {(ORDER_W+1){1'b0}};
      queue_scan_reg    <= {(ORDER_W+1){1'b0}};
      queue_out_reg     <= {(ORDER_W+1){1'b0}};
      queue_turn_reg    <= {(ORDER_W+1){1'b0}};
      turn_seen_reg     <= 1'b0;
      turn_started_reg  <= 1'b0;
      order_drop_reg    <= {ORDER{1'b0}};
      scan_owner_valid_reg <= 1'b0;
      fetch_kind_reg    <= KIND_ROWIDX;
      range_ready_reg   <= 1'b0;
      fetch_beat_reg    <= {WINDOW_BEAT_W{1'b0}};
      credit_reg        <= CREDITS[CREDIT_W:0];
      drain_turn_reg    <= 1'b0;
      for (i = 0; i < NSLOT; i = i + 1) begin
        slot_state_reg[i]      <= ST_FREE;
        slot_issued_all_reg[i] <= 1'b0;
        slot_issued_reg[i]     <= {CNT_W{1'b0}};
        slot_pushed_reg[i]     <= {CNT_W{1'b0}};
        slot_written_reg[i]    <= {CNT_W{1'b0}};
        slot_rowidx_known_reg[i]   <= 1'b0;
      end
    end else begin
      // Rotate drain priority on a conflict
      if (both_have && same_kind) begin
        drain_turn_reg <= !drain_turn_reg;
      end

      credit_reg <= credit_reg + credit_back - (rd_take ? cur_need : {(CREDIT_W+1){1'b0}});

      // Walk kinds and beats of the fetch slot
      if (fetch_skip || fetch_done) begin
        queue_fetch_reg <= queue_fetch_reg + 1'b1;
        fetch_kind_reg  <= KIND_ROWIDX;
        range_ready_reg <= 1'b0;
      end else if (kind_done) begin
        fetch_kind_reg  <= (fetch_kind_reg == KIND_ROWIDX) ? KIND_COLPTR :
                           (fetch_kind_reg == KIND_COLPTR) ? KIND_COEF : KIND_SELF;
        range_ready_reg <= 1'b0;
      end else if (fetch_live && !range_ready_reg) begin
        range_ready_reg <= 1'b1;
        range_first_reg <= range_first_beat;
        range_last_reg  <= range_last_beat;
        range_empty_reg <= range_empty;
        fetch_beat_reg  <= range_first_beat;
      end else if (rd_take) begin
        fetch_beat_reg <= cur_beat + {{(WINDOW_BEAT_W - 2) {1'b0}}, (cur_two ? 2'd2 : 2'd1)};
      end

      if (wu_take) begin
        queue_wr_reg <= queue_wr_reg + 1'b1;
      end
      if (scan_pop) begin
        queue_scan_reg <= queue_scan_reg + 1'b1;
      end
      if (turn_new) begin
        turn_seen_reg <= 1'b1;
      end
      if (turn_next) begin
        queue_turn_reg   <= queue_turn_reg + 1'b1;
        turn_seen_reg    <= 1'b0;
        turn_started_reg <= 1'b0;
      end else if (rows_take || (scan_start_push && rows_turn)) begin
        turn_started_reg <= 1'b1;
      end
      if (head_pop) begin
        queue_out_reg <= queue_out_reg + 1'b1;
      end

      if (scan_done) begin
        scan_owner_valid_reg <= 1'b0;
      end
      if (scan_take) begin
        scan_owner_valid_reg <= 1'b1;
        scan_owner_slot_reg  <= scan_slot;
      end

      // Mark the entries of a killed context as dropped
      for (i = 0; i < ORDER; i = i + 1) begin
        if (ctx_kill[order_ctx_reg[i]]) begin
          order_drop_reg[i] <= 1'b1;
        end
      end
      if (wu_take) begin
        order_drop_reg[queue_wr_reg[ORDER_W-1:0]] <= 1'b0;
      end

      for (i = 0; i < NSLOT; i = i + 1) begin
        slot_pushed_reg[i]  <= slot_pushed_reg[i] + pushed_inc[i];
        slot_written_reg[i] <= slot_written_reg[i] + written_inc[i];
        if (fetch_live && !range_ready_reg && (fetch_kind_reg == KIND_ROWIDX) && (fetch_slot == i[SLOT_W-1:0])) begin
          slot_rowidx_known_reg[i] <= 1'b1;
        end
        if (rd_take && (fetch_slot == i[SLOT_W-1:0])) begin
          slot_issued_reg[i] <= slot_issued_reg[i] + {{(CNT_W-2){1'b0}}, (cur_two ? 2'd2 : 2'd1)};
        end
        if (fetch_done && (fetch_slot == i[SLOT_W-1:0])) begin
          slot_issued_all_reg[i] <= 1'b1;
        end

        // Advance slot state
        if (slot_killed[i]) begin
          slot_state_reg[i] <= ST_DEAD;
        end else if ((slot_state_reg[i] == ST_FETCH) && slot_issued_all_reg[i] &&
                     (slot_written_reg[i] == slot_issued_reg[i])) begin
          slot_state_reg[i] <= ST_READY;
        end else if ((slot_state_reg[i] == ST_DEAD) &&
                     !(scan_owner_valid_reg && (scan_owner_slot_reg == i[SLOT_W-1:0])) &&
                     !(rows_owner_valid && (rows_owner_slot == i[SLOT_W-1:0])) &&
                     !(hold_valid && (hold_slot == i[SLOT_W-1:0]))) begin
          slot_state_reg[i] <= ST_FREE;
        end
        if (free_valid && (free_slot == i[SLOT_W-1:0])) begin
          slot_state_reg[i] <= ST_FREE;
        end
        if (wu_take && (alloc_slot == i[SLOT_W-1:0])) begin
          slot_state_reg[i]      <= ST_FETCH;
          slot_issued_all_reg[i] <= 1'b0;
          slot_issued_reg[i]     <= {CNT_W{1'b0}};
          slot_pushed_reg[i]     <= {CNT_W{1'b0}};
          slot_written_reg[i]    <= {CNT_W{1'b0}};
          slot_rowidx_known_reg[i]   <= 1'b0;
        end
      end
    end
  end

  // Store slot and info at dispatch, and count the windows each work unit owes bw_gather
  always @(posedge clk) begin
    if (wu_take) begin
      slot_info_reg[alloc_slot * `BW_WUI_W +: `BW_WUI_W] <= s_wu_info;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_rows_done_reg <= {ORDER{1'b0}};
      for (i = 0; i < ORDER; i = i + 1) begin
        order_owed_reg[i] <= 13'd0;
        order_slot_reg[i] <= {SLOT_W{1'b0}};
        order_ctx_reg[i]  <= {`BW_CTX_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ORDER; i = i + 1) begin
        order_owed_reg[i] <= order_owed_reg[i] +
                             ((win_shown_valid && (win_shown_entry == i[ORDER_W-1:0])) ? 13'd1 : 13'd0) -
                             ((win_loaded && (head_entry == i[ORDER_W-1:0])) ? 13'd1 : 13'd0);
        // A dropped unit whose rows never started counts as done once the turn passes it, so the
        // output stage never frees an entry that the turn has still to reach
        if ((rows_done_valid && (rows_done_entry == i[ORDER_W-1:0])) ||
            (turn_skip && (turn_entry == i[ORDER_W-1:0]))) begin
          order_rows_done_reg[i] <= 1'b1;
        end
        if (wu_take && (queue_wr_reg[ORDER_W-1:0] == i[ORDER_W-1:0])) begin
          order_slot_reg[i]      <= alloc_slot;
          order_ctx_reg[i]       <= s_wu_info[`BW_WUI_CTX];
          order_owed_reg[i]      <= 13'd0;
          order_rows_done_reg[i] <= 1'b0;
        end
      end
    end
  end

  // Beats of each context in the response queues, so that another context's reads keep no one busy
  localparam [CREDIT_W:0] ONE_BEAT = 1;
  localparam [CREDIT_W:0] NO_BEAT  = 0;

  reg [CREDIT_W:0] rsp_beats_reg [0:`BW_NCTX-1];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        rsp_beats_reg[i] <= {(CREDIT_W+1){1'b0}};
      end
    end else begin
      for (i = 0; i < `BW_NCTX; i = i + 1) begin
        rsp_beats_reg[i] <= rsp_beats_reg[i] +
                            ((rsp_push[0] && (s_rsp0_ctx == i[`BW_CTX_W-1:0])) ? ONE_BEAT : NO_BEAT) +
                            ((rsp_push[1] && (s_rsp1_ctx == i[`BW_CTX_W-1:0])) ? ONE_BEAT : NO_BEAT) -
                            ((rsp_pop[0] && (head_ctx[0] == i[`BW_CTX_W-1:0])) ? ONE_BEAT : NO_BEAT) -
                            ((rsp_pop[1] && (head_ctx[1] == i[`BW_CTX_W-1:0])) ? ONE_BEAT : NO_BEAT);
      end
    end
  end

  // Context idle when no slot, queue entry or scan holds it
  reg [`BW_NCTX-1:0] idle_next;
  reg [`BW_NCTX-1:0] idle_reg;
  always @* begin
    idle_next = ~(scan_busy | row_busy | rows_busy);
    for (i = 0; i < NSLOT; i = i + 1) begin
      if (!slot_free[i]) begin
        idle_next[slot_ctx[i]] = 1'b0;
      end
    end
    for (i = 0; i < `BW_NCTX; i = i + 1) begin
      if (rsp_beats_reg[i] != {(CREDIT_W+1){1'b0}}) begin
        idle_next[i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= {`BW_NCTX{1'b1}};
    end else begin
      idle_reg <= idle_next;
    end
  end

  assign idle = idle_reg;

  // Report the end item of a live work unit leaving the row queue, while its slot still holds the info
  assign m_rows_valid = rows_done_valid && !order_drop_reg[rows_done_entry];
  assign m_rows_info  = slot_info_reg[order_slot_reg[rows_done_entry] * `BW_WUI_W +: `BW_WUI_W];

endmodule
