// Work-unit planner
`include "bw_defs.vh"
`include "bw_cmd_wu.vh"

module bw_cmd_plan #(
    parameter LOOKAHEAD = 4096
) (
    input wire clk,
    input wire rst_n,

    input wire [    `BW_NCTX-1:0] ctx_clear,
    input wire [    `BW_NCTX-1:0] ctx_stop,
    input wire [`BW_WU_CAP_W-1:0] cfg_wu_cap,
    input wire [  `BW_NCTX*6-1:0] cfg_rd_rate,
    input wire [ `BW_NCTX*16-1:0] cfg_rd_depth,

    input  wire [           `BW_NCTX-1:0] desc_valid,
    input  wire [`BW_NCTX*`BW_DESC_W-1:0] desc_flat,
    output wire [           `BW_NCTX-1:0] plan_busy,

    // Colptr reads
    output wire                    m_rd_valid,
    input  wire                    m_rd_ready,
    output wire [   `BW_CTX_W-1:0] m_rd_ctx,
    output wire [   `BW_OFF_W-1:0] m_rd_offset,
    output wire                    m_rd_two,
    output wire [   `BW_TAG_W-1:0] m_rd_tag,
    input  wire [             1:0] s_rsp_valid,
    input  wire [ 2*`BW_CTX_W-1:0] s_rsp_ctx,
    input  wire [             5:0] s_rsp_tag,
    input  wire [             1:0] s_rsp_beat,
    input  wire [             1:0] s_rsp_err,
    input  wire [2*`BW_DATA_W-1:0] s_rsp_data,

    // Work-unit queues
    input  wire [           `BW_NCTX-1:0] q_pop,
    output wire [           `BW_NCTX-1:0] q_valid,
    output wire [`BW_NCTX*`BW_CMDQ_W-1:0] q_data,

    output wire                 fault_valid,
    output wire [`BW_CTX_W-1:0] fault_ctx,
    output wire [`BW_OFF_W-1:0] fault_offset
);

  localparam NCTX = `BW_NCTX;
  localparam CW = `BW_CTX_W;
  localparam CAPW = `BW_WU_CAP_W;
  localparam SLOTS = 4;
  localparam BYTE_W = 33;
  localparam QW = `BW_CMDQ_W;
  localparam BW = `BW_CMDQ_BEATS_W;

  localparam [1:0] LS_NONE = 2'd0;
  localparam [1:0] LS_PLAN = 2'd1;
  localparam [1:0] LS_DONE = 2'd2;

  localparam [1:0] E_IDLE = 2'd0;
  localparam [1:0] E_DIV = 2'd1;
  localparam [1:0] E_LOAD = 2'd2;
  localparam [1:0] E_RUN = 2'd3;

  integer c;
  integer k;
  genvar g;

  // Saved planning state of a context
  //   wu_comb, cons, last_x, have0, ent_left, head_slot,
  //   x_valid, x, t, v, eprev, wu_nv, wu_edges, wu_terms, wu_fv, wu_fe,
  //   cell_left, layer_first, end_pending, hub, hub_left, hub_e, hub_first
  localparam SW = 18 + 33 + 32 + 1 + 25 + 2 + 1 + 32 + 33 + 24 + 32 + 11 + 13 + 13 + 24 + 32 +
                    11 + 1 + 1 + 1 + 32 + 32 + 1;
  localparam P_HUB = 65;
  localparam P_END = 66;
  localparam P_XVALID = 293;
  localparam P_HEAD = 294;
  localparam P_ENT = 296;
  localparam P_HAVE0 = 321;
  // Layer constants: cap, vmax, agg_k, comb_k, self_loop, sampled, samples, nv
  localparam KW = 13 + 11 + 4 + 17 + 1 + 1 + 8 + 24;
  localparam K_SAMPLED = 32;
  localparam K_VMAX = 55;
  localparam K_CAP = 66;
  // Read and combination constants: row beats, limited, comb limit, keep
  localparam XW = 6 + 1 + 18 + BW;

  localparam [2:0] SET_DIV = 3'd0;
  localparam [2:0] SET_CAP = 3'd1;
  localparam [2:0] SET_PRODUCT = 3'd2;
  localparam [2:0] SET_LIMITS = 3'd3;

  reg [1:0] lstate_reg[0:NCTX-1];
  reg [SW-1:0] saved_reg[0:NCTX-1];
  reg [KW-1:0] const_reg[0:NCTX-1];
  reg [XW-1:0] extra_reg[0:NCTX-1];

  // Colptr block slots, 128 bytes each
  wire [NCTX*SLOTS-1:0] slot_busy;
  wire [NCTX*SLOTS-1:0] slot_ready_flat;
  wire [NCTX*SLOTS-1:0] slot_port;

  reg [1:0] engine_reg;
  reg [CW-1:0] act_reg;
  reg [CW-1:0] pointer_reg;

  // Working state of the active context
  reg [17:0] w_wu_comb;
  reg [BYTE_W-1:0] w_cons;
  reg [31:0] w_last_x;
  reg w_have0;
  reg [24:0] w_ent_left;
  reg [1:0] w_head_slot;
  reg w_x_valid;
  reg [31:0] w_x;
  reg [32:0] w_t;
  reg [23:0] w_v;
  reg [31:0] w_eprev;
  reg [10:0] w_wu_nv;
  reg [12:0] w_wu_edges;
  reg [12:0] w_wu_terms;
  reg [23:0] w_wu_fv;
  reg [31:0] w_wu_fe;
  reg [10:0] w_cell_left;
  reg w_layer_first;
  reg w_end_pending;
  reg w_hub;
  reg [31:0] w_hub_left;
  reg [31:0] w_hub_e;
  reg w_hub_first;

  reg [CAPW-1:0] k_cap;
  reg [10:0] k_vmax;
  reg [3:0] k_agg;
  reg [16:0] k_comb;
  reg k_self;
  reg k_sampled;
  reg [7:0] k_samples;
  reg [23:0] k_nv;
  reg [5:0] k_row_beats;
  reg k_limited;
  reg [17:0] k_comb_limit;
  reg [BW-1:0] k_keep;

  // Layer set-up steps
  reg [2:0] setup_reg;
  reg vmax_seen_reg;
  reg rdiv_seen_reg;
  reg [24:0] need_product_reg;
  reg [16:0] agg_product_reg;
  reg [CAPW-1:0] set_cap_reg;
  reg [11:0] set_unit_reg;
  reg [3:0] set_agg_k_reg;

  reg div_first_reg;
  reg beat_valid_reg;
  reg beat_pending_reg;
  reg beat_port_reg;

  wire [SW-1:0] w_pack = {
    w_wu_comb,
    w_cons,
    w_last_x,
    w_have0,
    w_ent_left,
    w_head_slot,
    w_x_valid,
    w_x,
    w_t,
    w_v,
    w_eprev,
    w_wu_nv,
    w_wu_edges,
    w_wu_terms,
    w_wu_fv,
    w_wu_fe,
    w_cell_left,
    w_layer_first,
    w_end_pending,
    w_hub,
    w_hub_left,
    w_hub_e,
    w_hub_first
  };

  wire [NCTX-1:0] room;
  wire [NCTX-1:0] stage_busy;

  // Saved fields seen by the context pick
  wire [NCTX-1:0] has_work;
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_saved
      wire [SW-1:0] st = saved_reg[g];
      wire [1:0] head = st[P_HEAD+:2];
      wire sampled = const_reg[g][K_SAMPLED];
      wire head_ready = slot_ready_flat[g*SLOTS+head];
      wire entries = (st[P_ENT+:25] != 25'd0) || !st[P_HAVE0];
      assign has_work[g] = st[P_XVALID] || st[P_END] || st[P_HUB] ||
                                 (entries && (sampled || head_ready));
    end
  endgenerate

  // Pick a context to start or continue, rotating
  reg [  NCTX-1:0] want;
  reg [2*NCTX-1:0] want_twice;
  reg              pick_any;
  reg [    CW-1:0] pick_ctx;
  always @* begin
    for (c = 0; c < NCTX; c = c + 1) begin
      want[c] = !ctx_clear[c] && !ctx_stop[c] &&
                      (((lstate_reg[c] == LS_NONE) && desc_valid[c]) ||
                       ((lstate_reg[c] == LS_PLAN) && room[c] && has_work[c]));
    end
    want_twice = {want, want};
    pick_any   = |want;
    pick_ctx   = pointer_reg;
    for (k = NCTX - 1; k >= 0; k = k - 1) begin
      if (want_twice[{1'b0, pointer_reg}+k[CW:0]]) begin
        pick_ctx = pointer_reg + k[CW-1:0];
      end
    end
  end

  // Layer constants from the descriptor
  // Only some fields of the descriptor set the plan
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_DESC_W-1:0] act_desc = desc_flat[act_reg*`BW_DESC_W+:`BW_DESC_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           5:0] d_rate = cfg_rd_rate[act_reg*6+:6];
  wire [    BYTE_W-1:0] d_start = {1'b0, act_desc[`BW_D_COLPTR]};

  // Layer constants, dividers and limits
  wire [           3:0] d_agg_k;
  wire [          16:0] d_comb_k;
  wire [      CAPW-1:0] d_cap;
  wire [           5:0] d_row_beats;
  wire                  div_done;
  wire [          10:0] div_vmax;
  wire                  rdiv_done;
  wire [      CAPW-1:0] final_cap;
  wire [          11:0] set_unit;
  wire [          BW-1:0] keep_max;
  wire [          17:0] comb_limit;

  bw_cmd_plan_layer #(
      .LOOKAHEAD(LOOKAHEAD)
  ) u_layer (
      .clk           (clk),
      .rst_n         (rst_n),
      .div_start     ((engine_reg == E_DIV) && div_first_reg),
      .desc          (act_desc),
      .cfg_wu_cap    (cfg_wu_cap),
      .depth         (cfg_rd_depth[act_reg*16+:16]),
      .set_cap       (const_reg[act_reg][K_CAP+:CAPW]),
      .set_limited   (extra_reg[act_reg][BW+18]),
      .set_sampled   (const_reg[act_reg][K_SAMPLED]),
      .set_samples   (const_reg[act_reg][24+:8]),
      .set_row_beats (extra_reg[act_reg][BW+19+:6]),
      .need_product  (need_product_reg),
      .agg_product   (agg_product_reg),
      .d_agg_k       (d_agg_k),
      .d_comb_k      (d_comb_k),
      .d_cap         (d_cap),
      .d_row_beats   (d_row_beats),
      .div_done      (div_done),
      .div_vmax      (div_vmax),
      .rdiv_done     (rdiv_done),
      .final_cap     (final_cap),
      .set_unit      (set_unit),
      .keep_max      (keep_max),
      .comb_limit    (comb_limit)
  );
  wire [3:0] set_agg_k = const_reg[act_reg][51+:4];

  // Colptr buffer and block fetch
  wire [           5:0] ram_raddr = {act_reg, w_head_slot, w_cons[6]};
  wire                  ram_re;
  wire [2*`BW_DATA_W-1:0] ram_rdata;
  wire [      NCTX-1:0] plan_on;
  wire [      NCTX-1:0] fetch_on;
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_fetch_on
      assign plan_on[g]  = (lstate_reg[g] == LS_PLAN);
      assign fetch_on[g] = plan_on[g] && !const_reg[g][K_SAMPLED];
    end
  endgenerate

  wire [`BW_DATA_W-1:0] beat = beat_port_reg ? ram_rdata[`BW_DATA_W+:`BW_DATA_W] :
                                                ram_rdata[0+:`BW_DATA_W];
  wire [31:0] entry = beat[w_cons[5:2]*32+:32];

  // Stage 2: cut the vertex stream
  wire running = (engine_reg == E_RUN) && !ctx_clear[act_reg] && !ctx_stop[act_reg];
  wire emit_room = room[act_reg];
  wire act_end;
  wire act_hub;
  wire is_hub_v;
  wire [17:0] comb_after;
  wire emit_want;
  wire take_x;
  wire emit;
  wire piece_last;
  wire [12:0] piece_n;
  wire [10:0] cell_after;
  wire [QW-1:0] emit_entry;
  wire [12:0] emit_terms;
  wire [23:0] emit_vfirst;
  wire [23:0] emit_vend;
  wire [23:0] emit_vlast;
  wire [30:0] emit_efirst;
  wire [30:0] emit_elast;
  wire [12:0] emit_ecount;

  bw_cmd_plan_cut u_cut (
      .running      (running),
      .emit_room    (emit_room),
      .w_wu_comb    (w_wu_comb),
      .w_x_valid    (w_x_valid),
      .w_t          (w_t),
      .w_v          (w_v),
      .w_wu_nv      (w_wu_nv),
      .w_wu_edges   (w_wu_edges),
      .w_wu_terms   (w_wu_terms),
      .w_wu_fv      (w_wu_fv),
      .w_wu_fe      (w_wu_fe),
      .w_cell_left  (w_cell_left),
      .w_layer_first(w_layer_first),
      .w_end_pending(w_end_pending),
      .w_hub        (w_hub),
      .w_hub_left   (w_hub_left),
      .w_hub_e      (w_hub_e),
      .w_hub_first  (w_hub_first),
      .k_cap        (k_cap),
      .k_vmax       (k_vmax),
      .k_comb       (k_comb),
      .k_self       (k_self),
      .k_nv         (k_nv),
      .k_limited    (k_limited),
      .k_comb_limit (k_comb_limit),
      .act_end      (act_end),
      .act_hub      (act_hub),
      .is_hub_v     (is_hub_v),
      .comb_after   (comb_after),
      .emit_want    (emit_want),
      .take_x       (take_x),
      .emit         (emit),
      .piece_last   (piece_last),
      .piece_n      (piece_n),
      .cell_after   (cell_after),
      .emit_entry   (emit_entry),
      .emit_terms   (emit_terms),
      .emit_vfirst  (emit_vfirst),
      .emit_vend    (emit_vend),
      .emit_vlast   (emit_vlast),
      .emit_efirst  (emit_efirst),
      .emit_elast   (emit_elast),
      .emit_ecount  (emit_ecount)
  );

  // Stage 1: take the next colptr entry or sample count
  wire slot_ready = slot_ready_flat[act_reg*SLOTS+w_head_slot];
  wire need_entry = (w_ent_left != 25'd0) || !w_have0;
  wire x_free = !w_x_valid || take_x;
  wire emit_block = emit_want && !emit_room;
  wire s1_take = running && need_entry && x_free && !emit_block && (k_sampled || beat_valid_reg);
  assign ram_re   = running && !k_sampled && need_entry && !beat_valid_reg &&
                      !beat_pending_reg && slot_ready;
  wire [31:0] next_x_sampled = w_last_x + {24'd0, k_samples};
  wire [31:0] s1_x = k_sampled ? next_x_sampled : entry;
  wire [32:0] s1_deg = {1'b0, s1_x} - {1'b0, w_last_x};
  wire s1_bad = !k_sampled && w_have0 && (s1_x < w_last_x);
  wire s1_block_end = (w_cons[5:2] == 4'd15);
  wire s1_slot_end = (w_cons[6:2] == 5'd31);

  wire data_coming = beat_valid_reg || beat_pending_reg || slot_ready || k_sampled;
  wire leave = running && ((emit_want && !emit_room) ||
                             (!emit_want && !take_x && !(need_entry && data_coming)));

  // Slots are started in the first set-up cycle, freed as their last entry is taken and
  // dropped with the layer's last work unit
  wire run_step = (engine_reg == E_RUN) && running && !leave;
  wire fetch_start = (engine_reg == E_DIV) && div_first_reg;
  wire fetch_drop = run_step && emit && emit_entry[`BW_CMDQ_LAYER_LAST];
  wire fetch_free = run_step && s1_take && !k_sampled && s1_slot_end;

  bw_cmd_plan_fetch #(
      .SLOTS (SLOTS),
      .BYTE_W(BYTE_W)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_clear   (ctx_clear),
      .ctx_stop    (ctx_stop),
      .plan_on     (plan_on),
      .fetch_on    (fetch_on),
      .start_valid (fetch_start),
      .start_ctx   (act_reg),
      .start_byte  ({d_start[BYTE_W-1:6], 6'd0}),
      .start_colptr(act_desc[`BW_D_COLPTR]),
      .start_nv    (act_desc[`BW_D_NV]),
      .drop_valid  (fetch_drop),
      .free_valid  (fetch_free),
      .free_ctx    (act_reg),
      .free_slot   (w_head_slot),
      .slot_busy   (slot_busy),
      .slot_ready  (slot_ready_flat),
      .slot_port   (slot_port),
      .m_rd_valid  (m_rd_valid),
      .m_rd_ready  (m_rd_ready),
      .m_rd_ctx    (m_rd_ctx),
      .m_rd_offset (m_rd_offset),
      .m_rd_two    (m_rd_two),
      .m_rd_tag    (m_rd_tag),
      .s_rsp_valid (s_rsp_valid),
      .s_rsp_ctx   (s_rsp_ctx),
      .s_rsp_tag   (s_rsp_tag),
      .s_rsp_beat  (s_rsp_beat),
      .s_rsp_err   (s_rsp_err),
      .s_rsp_data  (s_rsp_data),
      .ram_re      (ram_re),
      .ram_raddr   (ram_raddr),
      .ram_rdata   (ram_rdata)
  );

  // Fault on a decreasing entry
  reg fault_valid_reg;
  reg [CW-1:0] fault_ctx_reg;
  reg [`BW_OFF_W-1:0] fault_off_reg;
  assign fault_valid  = fault_valid_reg;
  assign fault_ctx    = fault_ctx_reg;
  assign fault_offset = fault_off_reg;

  // Estimate stages and queues
  bw_cmd_plan_est u_est (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_clear   (ctx_clear),
      .cfg_rd_depth(cfg_rd_depth),
      .emit        (emit),
      .emit_ctx    (act_reg),
      .emit_entry  (emit_entry),
      .emit_terms  (emit_terms),
      .emit_vfirst (emit_vfirst),
      .emit_vend   (emit_vend),
      .emit_vlast  (emit_vlast),
      .emit_efirst (emit_efirst),
      .emit_elast  (emit_elast),
      .emit_ecount (emit_ecount),
      .k_agg       (k_agg),
      .k_comb      (k_comb),
      .k_row_beats (k_row_beats),
      .k_keep      (k_keep),
      .k_self      (k_self),
      .k_sampled   (k_sampled),
      .k_coef      (act_desc[`BW_D_AGG] == `BW_AGG_SUM_COEF),
      .a_colptr    (act_desc[`BW_D_COLPTR]),
      .a_rowidx    (act_desc[`BW_D_ROWIDX]),
      .a_coef      (act_desc[`BW_D_COEF]),
      .a_self      (act_desc[`BW_D_SELFCOEF]),
      .room        (room),
      .stage_busy  (stage_busy),
      .q_pop       (q_pop),
      .q_valid     (q_valid),
      .q_data      (q_data)
  );

  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_busy
      assign plan_busy[g] = (lstate_reg[g] != LS_NONE) ||
                            (slot_busy[g*SLOTS+:SLOTS] != {SLOTS{1'b0}}) || q_valid[g] ||
                            stage_busy[g];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_reg        <= E_IDLE;
      act_reg           <= {CW{1'b0}};
      pointer_reg       <= {CW{1'b0}};
      beat_valid_reg    <= 1'b0;
      beat_pending_reg  <= 1'b0;
      fault_valid_reg   <= 1'b0;
      div_first_reg     <= 1'b0;
      setup_reg         <= SET_DIV;
      vmax_seen_reg     <= 1'b0;
      rdiv_seen_reg     <= 1'b0;
      for (c = 0; c < NCTX; c = c + 1) begin
        lstate_reg[c] <= LS_NONE;
      end
    end else begin
      fault_valid_reg <= 1'b0;
      div_first_reg   <= 1'b0;

      // Step the engine
      case (engine_reg)
        E_IDLE: begin
          if (pick_any) begin
            act_reg     <= pick_ctx;
            pointer_reg <= pick_ctx + 1'b1;
            if (lstate_reg[pick_ctx] == LS_NONE) begin
              engine_reg    <= E_DIV;
              div_first_reg <= 1'b1;
            end else begin
              engine_reg <= E_LOAD;
            end
          end
        end

        E_DIV: begin
          if (div_first_reg) begin
            const_reg[act_reg] <= {
              d_cap,
              11'd0,
              d_agg_k,
              d_comb_k,
              act_desc[`BW_D_SELF],
              act_desc[`BW_D_SAMPLED],
              act_desc[`BW_D_SAMPLES],
              act_desc[`BW_D_NV]
            };
            extra_reg[act_reg] <= {d_row_beats, d_rate != 6'd0, 18'd0, {BW{1'b0}}};
            setup_reg <= SET_DIV;
            vmax_seen_reg <= 1'b0;
            rdiv_seen_reg <= 1'b0;
            saved_reg[act_reg] <= {
              18'd0,
              d_start,
              32'd0,
              act_desc[`BW_D_SAMPLED],
              {1'b0, act_desc[`BW_D_NV]},
              2'd0,
              1'b0,
              32'd0,
              33'd0,
              24'd0,
              32'd0,
              11'd0,
              13'd0,
              13'd0,
              24'd0,
              32'd0,
              11'd0,
              1'b1,
              1'b0,
              1'b0,
              32'd0,
              32'd0,
              1'b0
            };
          end
          if (div_done && !div_first_reg) begin
            const_reg[act_reg][K_VMAX+:11] <= div_vmax;
            vmax_seen_reg <= 1'b1;
          end
          if (rdiv_done && !div_first_reg) begin
            rdiv_seen_reg <= 1'b1;
          end
          // Step through the set-up once both dividers are running
          if (!div_first_reg) begin
          case (setup_reg)
            SET_DIV: begin
              if (rdiv_seen_reg && vmax_seen_reg) begin
                setup_reg <= SET_CAP;
              end
            end
            SET_CAP: begin
              const_reg[act_reg][K_CAP+:CAPW] <= final_cap;
              // Keep the operands, so the products do not follow the context multiplexer
              set_cap_reg <= final_cap;
              set_unit_reg <= set_unit;
              set_agg_k_reg <= set_agg_k;
              setup_reg <= SET_PRODUCT;
            end
            SET_PRODUCT: begin
              need_product_reg <= set_unit_reg * set_cap_reg;
              agg_product_reg <= set_agg_k_reg * set_cap_reg;
              setup_reg <= SET_LIMITS;
            end
            default: begin
              extra_reg[act_reg][BW+:18] <= comb_limit;
              extra_reg[act_reg][0+:BW] <= keep_max;
              lstate_reg[act_reg] <= LS_PLAN;
              engine_reg <= E_IDLE;
            end
          endcase
          end
          if (ctx_clear[act_reg] || ctx_stop[act_reg]) begin
            engine_reg <= E_IDLE;
          end
        end

        E_LOAD: begin
          {w_wu_comb, w_cons, w_last_x, w_have0, w_ent_left, w_head_slot,
                     w_x_valid, w_x, w_t, w_v, w_eprev, w_wu_nv, w_wu_edges,
                     w_wu_terms, w_wu_fv, w_wu_fe, w_cell_left, w_layer_first,
                     w_end_pending, w_hub, w_hub_left, w_hub_e, w_hub_first} <= saved_reg[act_reg];
          {k_cap, k_vmax, k_agg, k_comb, k_self, k_sampled, k_samples, k_nv} <= const_reg[act_reg];
          {k_row_beats, k_limited, k_comb_limit, k_keep} <= extra_reg[act_reg];
          beat_valid_reg <= 1'b0;
          beat_pending_reg <= 1'b0;
          engine_reg <= E_RUN;
          if (ctx_clear[act_reg] || ctx_stop[act_reg]) begin
            engine_reg <= E_IDLE;
          end
        end

        default: begin
          if (!running) begin
            engine_reg <= E_IDLE;
          end else if (leave) begin
            saved_reg[act_reg] <= w_pack;
            engine_reg         <= E_IDLE;
          end else begin
            // Emit a work unit or a hub piece
            if (emit) begin
              w_layer_first <= 1'b0;
              if (act_end) begin
                w_end_pending <= 1'b0;
              end else if (act_hub) begin
                w_hub_left  <= w_hub_left - {19'd0, piece_n};
                w_hub_e     <= w_hub_e + {19'd0, piece_n};
                w_hub_first <= 1'b0;
                if (piece_last) begin
                  w_hub       <= 1'b0;
                  w_eprev     <= w_hub_e + {19'd0, piece_n};
                  w_v         <= w_v + 24'd1;
                  w_cell_left <= cell_after;
                end
              end else begin
                w_wu_nv <= 11'd0;
              end
              if (emit_entry[`BW_CMDQ_LAYER_LAST]) begin
                lstate_reg[act_reg] <= LS_DONE;
                engine_reg          <= E_IDLE;
              end
            end

            // Take the vertex into the open work unit or start a hub
            if (take_x) begin
              if (is_hub_v) begin
                w_hub       <= 1'b1;
                w_hub_left  <= w_t[31:0] - {31'd0, k_self};
                w_hub_e     <= w_eprev;
                w_hub_first <= 1'b1;
              end else begin
                if (w_wu_nv == 11'd0) begin
                  w_wu_comb  <= {1'b0, k_comb};
                  w_wu_fv    <= w_v;
                  w_wu_fe    <= w_eprev;
                  w_wu_nv    <= 11'd1;
                  w_wu_terms <= w_t[12:0];
                  w_wu_edges <= w_t[12:0] - {12'd0, k_self};
                end else begin
                  if (w_wu_nv[4:0] == 5'd0) begin
                    w_wu_comb <= comb_after;
                  end
                  w_wu_nv    <= w_wu_nv + 11'd1;
                  w_wu_terms <= w_wu_terms + w_t[12:0];
                  w_wu_edges <= w_wu_edges + w_t[12:0] - {12'd0, k_self};
                end
                w_eprev     <= w_x;
                w_v         <= w_v + 24'd1;
                w_cell_left <= cell_after;
                if (w_v == k_nv - 24'd1) begin
                  w_end_pending <= 1'b1;
                end
              end
              w_x_valid <= 1'b0;
            end

            // Read the next colptr beat
            beat_pending_reg <= ram_re;
            if (ram_re) begin
              beat_port_reg <= slot_port[act_reg*SLOTS+w_head_slot];
            end
            if (beat_pending_reg) begin
              beat_valid_reg <= 1'b1;
            end

            // Take the next entry
            if (s1_take) begin
              if (!k_sampled) begin
                w_cons <= w_cons + 33'd4;
                if (s1_block_end) begin
                  beat_valid_reg <= 1'b0;
                end
                if (s1_slot_end) begin
                  w_head_slot <= w_head_slot + 2'd1;
                end
              end
              w_last_x <= s1_x;
              if (!w_have0) begin
                w_have0 <= 1'b1;
                w_eprev <= s1_x;
              end else if (s1_bad) begin
                fault_valid_reg     <= 1'b1;
                fault_ctx_reg       <= act_reg;
                fault_off_reg       <= {{(`BW_OFF_W - BYTE_W) {1'b0}}, w_cons};
                lstate_reg[act_reg] <= LS_DONE;
                engine_reg          <= E_IDLE;
              end else begin
                w_x_valid  <= 1'b1;
                w_x        <= s1_x;
                w_t        <= s1_deg + {32'd0, k_self};
                w_ent_left <= w_ent_left - 25'd1;
              end
            end
          end
        end
      endcase

      // Clear contexts and finished layers
      for (c = 0; c < NCTX; c = c + 1) begin
        if (ctx_clear[c] || ctx_stop[c]) begin
          lstate_reg[c] <= LS_NONE;
        end else if ((lstate_reg[c] == LS_DONE) && !desc_valid[c]) begin
          lstate_reg[c] <= LS_NONE;
        end
      end
    end
  end

endmodule
