// Host register block
`include "bw_defs.vh"

module bw_host #(
    // Register copies of the kill and the window bases for consumers far apart
    parameter KILL_COPIES = 1,
    parameter WIN_COPIES  = 1
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input  wire [  `BW_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire                         s_axil_awvalid,
    output wire                         s_axil_awready,
    input  wire [  `BW_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [`BW_AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  wire                         s_axil_wvalid,
    output wire                         s_axil_wready,
    output wire [                  1:0] s_axil_bresp,
    output wire                         s_axil_bvalid,
    input  wire                         s_axil_bready,
    input  wire [  `BW_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire                         s_axil_arvalid,
    output wire                         s_axil_arready,
    output wire [  `BW_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                  1:0] s_axil_rresp,
    output wire                         s_axil_rvalid,
    input  wire                         s_axil_rready,

    output wire [`BW_NCTX-1:0] irq,

    // Context configuration
    output wire [                    `BW_NCTX-1:0] cfg_open,
    output wire [        KILL_COPIES*`BW_NCTX-1:0] ctx_kill,
    output wire [                  `BW_NCTX*8-1:0] cfg_weight,
    output wire [          `BW_NCTX*`BW_QOS_W-1:0] cfg_qos,
    output wire [         `BW_NCTX*`BW_USER_W-1:0] cfg_stream,
    output wire [WIN_COPIES*`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    output wire [`BW_NCTX*`BW_NWIN*`BW_WLEN_W-1:0] cfg_win_len,
    output wire [                  `BW_NCTX*6-1:0] cfg_rd_rate,
    output wire [                 `BW_NCTX*16-1:0] cfg_rd_depth,
    output wire [                  `BW_NCTX*6-1:0] cfg_wr_rate,
    output wire [                 `BW_NCTX*16-1:0] cfg_wr_depth,
    output wire [          `BW_NCTX*`BW_PTR_W-1:0] cfg_ring_base,
    output wire [         `BW_NCTX*`BW_RING_W-1:0] cfg_ring_size,
    output wire [                            15:0] cfg_quantum,
    output wire [                `BW_WU_CAP_W-1:0] cfg_wu_cap,
    output wire [                            31:0] cfg_port_mask,
    output wire [                            31:0] cfg_bank_mask0,
    output wire [                            31:0] cfg_bank_mask1,
    output wire [                            15:0] cfg_aging,

    // Doorbells and ring state
    output wire                           db_valid,
    output wire [          `BW_CTX_W-1:0] db_ctx,
    output wire [         `BW_RING_W-1:0] db_tail,
    input  wire [`BW_NCTX*`BW_RING_W-1:0] ring_head,
    input  wire [           `BW_NCTX-1:0] ctx_busy,

    // Layer completions from bw_post
    input wire                  done_valid,
    input wire [ `BW_CTX_W-1:0] done_ctx,
    input wire [`BW_RING_W-1:0] done_ring_idx,
    output wire [  `BW_NCTX-1:0] cq_room,

    // Fault reports
    input wire                   cmd_fault_valid,
    input wire [  `BW_CTX_W-1:0] cmd_fault_ctx,
    input wire [`BW_FAULT_W-1:0] cmd_fault_code,
    input wire [ `BW_ADDR_W-1:0] cmd_fault_addr,
    input wire [`BW_LAYER_W-1:0] cmd_fault_layer,
    input wire                   edge_fault_valid,
    input wire [  `BW_CTX_W-1:0] edge_fault_ctx,
    input wire [`BW_FAULT_W-1:0] edge_fault_code,
    input wire [ `BW_ADDR_W-1:0] edge_fault_addr,
    input wire                   mpu_fault_valid,
    input wire [  `BW_CTX_W-1:0] mpu_fault_ctx,
    input wire [`BW_FAULT_W-1:0] mpu_fault_code,
    input wire [ `BW_ADDR_W-1:0] mpu_fault_addr,
    input wire [ `BW_LANE_W-1:0] mpu_fault_lane,
    input wire                   rob0_fault_valid,
    input wire [  `BW_CTX_W-1:0] rob0_fault_ctx,
    input wire [`BW_FAULT_W-1:0] rob0_fault_code,
    input wire [ `BW_ADDR_W-1:0] rob0_fault_addr,
    input wire [  `BW_REQ_W-1:0] rob0_fault_req,
    input wire                   rob1_fault_valid,
    input wire [  `BW_CTX_W-1:0] rob1_fault_ctx,
    input wire [`BW_FAULT_W-1:0] rob1_fault_code,
    input wire [ `BW_ADDR_W-1:0] rob1_fault_addr,
    input wire [  `BW_REQ_W-1:0] rob1_fault_req,

    // Layer of each context's descriptor and colptr reads
    input wire [`BW_NCTX*`BW_LAYER_W-1:0] ring_layer,
    input wire [`BW_NCTX*`BW_LAYER_W-1:0] plan_layer,

    // Per-context idle flags
    input wire [`BW_NCTX-1:0] cmd_idle,
    input wire [`BW_NCTX-1:0] edge_idle,
    input wire [`BW_NCTX-1:0] gather_idle,
    input wire [`BW_NCTX-1:0] agg_idle,
    input wire [`BW_NCTX-1:0] pipe_idle,
    input wire [`BW_NCTX-1:0] comb_idle,
    input wire [`BW_NCTX-1:0] post_idle,
    input wire [`BW_NCTX-1:0] mpu_idle,
    input wire [`BW_NCTX-1:0] marb_idle,
    input wire [`BW_NCTX-1:0] rob0_idle,
    input wire [`BW_NCTX-1:0] rob1_idle,

    // Completion-record writes
    output wire                   m_wr_valid,
    input  wire                   m_wr_ready,
    output wire [  `BW_CTX_W-1:0] m_wr_ctx,
    output wire [  `BW_OFF_W-1:0] m_wr_offset,
    output wire [`BW_WRLEN_W-1:0] m_wr_len,
    output wire [  `BW_TAG_W-1:0] m_wr_tag,
    output wire                   m_wd_valid,
    input  wire                   m_wd_ready,
    output wire [ `BW_DATA_W-1:0] m_wd_data,
    output wire [ `BW_STRB_W-1:0] m_wd_strb,
    output wire                   m_wd_last,
    input  wire                   s_wb0_valid,
    input  wire [  `BW_CTX_W-1:0] s_wb0_ctx,
    input  wire [  `BW_TAG_W-1:0] s_wb0_tag,
    input  wire                   s_wb0_err,
    input  wire                   s_wb1_valid,
    input  wire [  `BW_CTX_W-1:0] s_wb1_ctx,
    input  wire [  `BW_TAG_W-1:0] s_wb1_tag,
    input  wire                   s_wb1_err
);

  // Size rules
  generate
    if ((1 << `BW_CTX_W) != `BW_NCTX) begin : g_rule_ctx_width_matches_contexts
      bw_size_rule_ctx_width_matches_contexts u_rule ();
    end
    if (`BW_WU_CAP_RESET != `BW_WU_CAP_MAX) begin : g_rule_wu_cap_reset_is_max
      bw_size_rule_wu_cap_reset_is_max u_rule ();
    end
    if (`BW_WU_CAP_MAX >= (1 << `BW_WU_CAP_W) || `BW_WU_CAP_MAX < 16) begin : g_rule_wu_cap_max_fits_cap_width
      bw_size_rule_wu_cap_max_fits_cap_width u_rule ();
    end
  endgenerate

  localparam NCTX = `BW_NCTX;
  localparam CTX_W = `BW_CTX_W;
  localparam LAYER_W = `BW_LAYER_W;
  localparam ADDR_W = `BW_ADDR_W;
  localparam GRAN_W = `BW_GRAN_W;
  localparam WLEN_W = `BW_WLEN_W;
  localparam PTR_W = `BW_PTR_W;
  localparam RING_W = `BW_RING_W;
  localparam QOS_W = `BW_QOS_W;
  localparam USER_W = `BW_USER_W;
  localparam FAULT_W = `BW_FAULT_W;
  localparam NWIN = `BW_NWIN;
  localparam AXIL_A = `BW_AXIL_ADDR_W;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam [31:0] WU_CAP_MIN = 32'd16;
  localparam [31:0] WU_CAP_MAX = `BW_WU_CAP_MAX;

  // Register port state
  reg                     aw_full_reg;
  reg  [      AXIL_A-1:0] aw_addr_reg;
  reg                     w_full_reg;
  reg  [            31:0] w_data_reg;
  reg                     b_valid_reg;
  reg  [             1:0] b_resp_reg;
  reg                     ar_full_reg;
  reg  [      AXIL_A-1:0] ar_addr_reg;
  reg                     r_valid_reg;
  reg  [            31:0] r_data_reg;

  // Global registers
  reg                     quiesce_reg;
  reg  [            15:0] quantum_reg;
  reg  [`BW_WU_CAP_W-1:0] wu_cap_reg;
  reg  [            31:0] port_mask_reg;
  reg  [            31:0] bank_mask0_reg;
  reg  [            31:0] bank_mask1_reg;
  reg  [            15:0] aging_reg;

  // Doorbell pulse
  reg                     db_valid_reg;
  reg  [       CTX_W-1:0] db_ctx_reg;
  reg  [      RING_W-1:0] db_tail_reg;

  // Per-context state seen across contexts
  wire [        NCTX-1:0] enable;
  wire [        NCTX-1:0] kill;
  wire [        NCTX-1:0] quiet;
  wire [        NCTX-1:0] pending;
  wire [        NCTX-1:0] open_event;
  wire [        NCTX-1:0] open_refused;
  wire [        NCTX-1:0] tail_ok;
  wire [     NCTX*32-1:0] ctx_rdata;
  wire [  NCTX*PTR_W-1:0] cq_base;
  wire [ NCTX*RING_W-1:0] cq_size;
  wire [ NCTX*GRAN_W-1:0] out_base;
  wire [     NCTX*32-1:0] done_count;
  wire [        NCTX-1:0] done_inc;
  wire [        NCTX-1:0] cq_err;
  wire [ NCTX*ADDR_W-1:0] cq_err_addr;
  wire [        NCTX-1:0] cq_busy;
  wire [        NCTX-1:0] cq_free;
  wire [        NCTX-1:0] record_stop;
  wire [        NCTX-1:0] fault_held;
  // Hold registers themselves, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        NCTX-1:0] fault_held_state;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept one write and one read at a time
  wire                    write_go = aw_full_reg && w_full_reg && !b_valid_reg;
  wire                    read_go = ar_full_reg && !r_valid_reg;

  assign s_axil_awready = rst_n && !aw_full_reg;
  assign s_axil_wready  = rst_n && !w_full_reg;
  assign s_axil_bvalid  = rst_n && b_valid_reg;
  assign s_axil_bresp   = b_resp_reg;
  assign s_axil_arready = rst_n && !ar_full_reg && !r_valid_reg;
  assign s_axil_rvalid  = rst_n && r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = RESP_OKAY;

  // Decode the write address
  wire [AXIL_A-1:0] wr_word = {aw_addr_reg[AXIL_A-1:2], 2'b00};
  wire              wr_global = (wr_word[15:12] == 4'h0);
  wire              wr_in_ctx = (wr_word[15:11] == 5'b00010);
  wire [ CTX_W-1:0] wr_ctx = wr_word[10:8];
  wire [       7:0] wr_offset = wr_word[7:0];
  wire              wr_gwrite = write_go && wr_global;

  reg               wr_is_config;
  always @* begin
    case (wr_offset)
      `BW_CREG_SCHED, `BW_CREG_STREAM,
      8'h20, 8'h24, 8'h28, 8'h30, 8'h34, 8'h38,
      8'h40, 8'h44, 8'h48, 8'h50, 8'h54, 8'h58,
      `BW_CREG_RD_TB, `BW_CREG_WR_TB, `BW_CREG_RING_BASE, `BW_CREG_RING_SIZE,
      `BW_CREG_CQ_BASE, `BW_CREG_CQ_SIZE:
      wr_is_config = 1'b1;
      default: wr_is_config = 1'b0;
    endcase
  end

  wire quiesce_set = wr_gwrite && (wr_word == `BW_REG_QUIESCE) && w_data_reg[0];

  // Clamp the work-unit cap on the whole written value
  wire [`BW_WU_CAP_W-1:0] wu_cap_clamped =
      (w_data_reg < WU_CAP_MIN) ? WU_CAP_MIN[`BW_WU_CAP_W-1:0] :
      (w_data_reg > WU_CAP_MAX) ? WU_CAP_MAX[`BW_WU_CAP_W-1:0] :
                                  w_data_reg[`BW_WU_CAP_W-1:0];

  // Store a quantum of 0 as 1, because no context would ever gain credit
  wire [15:0] quantum_clamped = (w_data_reg[15:0] == 16'd0) ? 16'd1 : w_data_reg[15:0];

  // Register port handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      w_full_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
      ar_full_reg <= 1'b0;
      r_valid_reg <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_reg <= 1'b1;
      end else if (write_go) begin
        aw_full_reg <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_full_reg <= 1'b1;
      end else if (write_go) begin
        w_full_reg <= 1'b0;
      end

      if (write_go) begin
        b_valid_reg <= 1'b1;
      end else if (s_axil_bready) begin
        b_valid_reg <= 1'b0;
      end

      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_reg <= 1'b1;
      end else if (read_go) begin
        ar_full_reg <= 1'b0;
      end

      if (read_go) begin
        r_valid_reg <= 1'b1;
      end else if (s_axil_rready) begin
        r_valid_reg <= 1'b0;
      end
    end

    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
    end
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_reg <= s_axil_araddr;
    end
    if (write_go) begin
      b_resp_reg <= ((wr_in_ctx && wr_is_config && enable[wr_ctx]) || |open_refused) ?
                    RESP_SLVERR : RESP_OKAY;
    end
  end

  // Write global registers
  always @(posedge clk) begin
    if (!rst_n) begin
      quiesce_reg    <= 1'b0;
      quantum_reg    <= `BW_QUANTUM_RESET;
      wu_cap_reg     <= `BW_WU_CAP_RESET;
      port_mask_reg  <= `BW_PORT_MASK_RESET;
      bank_mask0_reg <= `BW_BANK_MASK0_RESET;
      bank_mask1_reg <= `BW_BANK_MASK1_RESET;
      aging_reg      <= `BW_AGING_RESET;
    end else if (wr_gwrite) begin
      case (wr_word)
        `BW_REG_QUIESCE:    quiesce_reg <= w_data_reg[0];
        `BW_REG_QUANTUM:    quantum_reg <= quantum_clamped;
        `BW_REG_WU_CAP:     wu_cap_reg <= wu_cap_clamped;
        `BW_REG_PORT_MASK:  port_mask_reg <= w_data_reg;
        `BW_REG_BANK_MASK0: bank_mask0_reg <= w_data_reg;
        `BW_REG_BANK_MASK1: bank_mask1_reg <= w_data_reg;
        `BW_REG_AGING:      aging_reg <= w_data_reg[15:0];
        default: begin
        end
      endcase
    end
  end

  // Collect per-context idle flags
  wire [NCTX-1:0] units_idle = cmd_idle & edge_idle & gather_idle & agg_idle & pipe_idle &
                               comb_idle & post_idle & mpu_idle & marb_idle & rob0_idle &
                               rob1_idle & ~cq_busy;

  genvar c;
  genvar w;
  genvar copy_index;
  generate
    for (c = 0; c < NCTX; c = c + 1) begin : g_ctx
      reg enable_reg;
      reg kill_reg;
      reg [FAULT_W-1:0] fault_code_reg;
      reg [ADDR_W-1:0] fault_addr_reg;
      reg idle_prev_reg;
      reg quiesced_reg;
      reg pending_reg;
      reg irq_en_reg;
      reg [RING_W-1:0] ring_tail_reg;
      reg [31:0] rdata;
      wire [7:0] config_weight;
      wire [QOS_W-1:0] config_qos;
      wire [USER_W-1:0] config_stream;
      wire [GRAN_W-1:0] config_out_base;
      wire [NWIN*WLEN_W-1:0] config_win_len;
      wire [WIN_COPIES*NWIN*GRAN_W-1:0] config_base_copy;
      wire [5:0] config_rd_rate;
      wire [15:0] config_rd_depth;
      wire [5:0] config_wr_rate;
      wire [15:0] config_wr_depth;
      wire [PTR_W-1:6] config_ring_base;
      wire [RING_W-1:0] config_ring_size;
      wire [PTR_W-1:6] config_cq_base;
      wire [RING_W-1:0] config_cq_size;
      wire config_win_wrap;
      wire [31:0] config_rdata;

      wire ctx_write = write_go && wr_in_ctx && (wr_ctx == c);
      wire cfg_write = ctx_write && !enable_reg;
      wire ctrl_write = ctx_write && (wr_offset == `BW_CREG_CTRL);

      // Configuration registers, writable while closed
      bw_host_config #(
          .WIN_COPIES(WIN_COPIES)
      ) u_config (
          .clk       (clk),
          .rst_n     (rst_n),
          .write     (cfg_write),
          .offset    (wr_offset),
          .data      (w_data_reg),
          .weight    (config_weight),
          .qos       (config_qos),
          .stream    (config_stream),
          .out_base  (config_out_base),
          .win_len   (config_win_len),
          .base_copy (config_base_copy),
          .rd_rate   (config_rd_rate),
          .rd_depth  (config_rd_depth),
          .wr_rate   (config_wr_rate),
          .wr_depth  (config_wr_depth),
          .ring_base (config_ring_base),
          .ring_size (config_ring_size),
          .cq_base   (config_cq_base),
          .cq_size   (config_cq_size),
          .win_wrap  (config_win_wrap),
          .read_word (ar_addr_reg[7:2]),
          .read_data (config_rdata)
      );

      for (w = 0; w < NWIN; w = w + 1) begin : g_win
        for (copy_index = 0; copy_index < WIN_COPIES; copy_index = copy_index + 1) begin : g_copy
          assign cfg_win_base[(copy_index*NCTX+c)*NWIN*GRAN_W+w*GRAN_W+:GRAN_W] =
              config_base_copy[(copy_index*NWIN+w)*GRAN_W+:GRAN_W];
        end
      end

      wire [7:0] weight_eff = (config_weight == 8'd0) ? 8'd1 : config_weight;
      wire [RING_W-1:0] ring_size_eff = (config_ring_size == {RING_W{1'b0}}) ? 16'd1 : config_ring_size;
      wire [RING_W-1:0] cq_size_eff = (config_cq_size == {RING_W{1'b0}}) ? 16'd1 : config_cq_size;

      // Open only a closed context that has drained, and never under quiesce
      wire open_try  = ctrl_write && w_data_reg[0] && !enable_reg && !quiesce_reg &&
                       (!kill_reg || quiesced_reg);
      wire open_now  = open_try && !config_win_wrap;

      assign open_refused[c] = open_try && config_win_wrap;
      wire close_now = ctrl_write && !w_data_reg[0] && enable_reg;
      wire abort_now = enable_reg && ((ctrl_write && w_data_reg[1]) || quiesce_set || quiesce_reg);

      // Check the doorbell tail
      wire tail_write = ctx_write && (wr_offset == `BW_CREG_RING_TAIL) && enable_reg && !kill_reg;
      wire tail_bad = tail_write && (w_data_reg >= {16'd0, ring_size_eff});

      // Gather the fault reports of this cycle
      wire [7:0] fault_hit;
      wire fault_any;
      wire [FAULT_W-1:0] fault_code_pick;
      wire [ADDR_W-1:0] fault_addr_pick;

      assign fault_hit[0] = cmd_fault_valid && (cmd_fault_ctx == c);
      assign fault_hit[1] = edge_fault_valid && (edge_fault_ctx == c);
      assign fault_hit[2] = mpu_fault_valid && (mpu_fault_ctx == c);
      assign fault_hit[3] = rob0_fault_valid && (rob0_fault_ctx == c);
      assign fault_hit[4] = rob1_fault_valid && (rob1_fault_ctx == c);
      assign fault_hit[5] = tail_bad;
      assign fault_hit[6] = abort_now;
      assign fault_hit[7] = cq_err[c];

      // Tell the layer of each report
      // Work of a layer's engines starts only after the done of the layer before, so a fault
      // of the edge, gather, combination and output traffic belongs to the layer after the
      // last done. Descriptor and colptr reads run ahead and carry the layer bw_cmd gives them.
      reg [LAYER_W-1:0] seen_layer_reg;
      wire [LAYER_W-1:0] done_layer = done_count[c*32+:LAYER_W];
      wire [LAYER_W-1:0] ring_of = ring_layer[c*LAYER_W+:LAYER_W];
      wire [LAYER_W-1:0] plan_of = plan_layer[c*LAYER_W+:LAYER_W];

      wire [LAYER_W-1:0] mpu_layer = (mpu_fault_lane == `BW_RD_RING) ? ring_of :
                                     (mpu_fault_lane == `BW_RD_PLAN) ? plan_of :
                                     (mpu_fault_lane == `BW_LANE_WR_HOST) ? done_layer : seen_layer_reg;
      wire rob0_write = (rob0_fault_code == `BW_FAULT_WR_ERR);
      wire rob1_write = (rob1_fault_code == `BW_FAULT_WR_ERR);
      wire [LAYER_W-1:0] rob0_layer = rob0_write ? ((rob0_fault_req == {2'd0, `BW_WR_HOST}) ? done_layer : seen_layer_reg) :
                                      (rob0_fault_req == `BW_RD_RING) ? ring_of :
                                      (rob0_fault_req == `BW_RD_PLAN) ? plan_of : seen_layer_reg;
      wire [LAYER_W-1:0] rob1_layer = rob1_write ? ((rob1_fault_req == {2'd0, `BW_WR_HOST}) ? done_layer : seen_layer_reg) :
                                      (rob1_fault_req == `BW_RD_RING) ? ring_of :
                                      (rob1_fault_req == `BW_RD_PLAN) ? plan_of : seen_layer_reg;

      always @(posedge clk) begin
        if (!rst_n || open_now) begin
          seen_layer_reg <= {LAYER_W{1'b0}};
        end else if (done_valid && (done_ctx == c) && enable_reg && !kill_reg) begin
          seen_layer_reg <= seen_layer_reg + 1'b1;
        end
      end

      // Raise a fault now, or hold it until the earlier layers have their records
      wire held_now;

      bw_host_held u_held (
          .clk       (clk),
          .rst_n     (rst_n),
          .live      (enable_reg && !kill_reg),
          .s_valid   (fault_hit),
          .s_code    ({
            `BW_FAULT_CQ_ERR,
            `BW_FAULT_ABORT,
            `BW_FAULT_RING_TAIL,
            rob1_fault_code,
            rob0_fault_code,
            mpu_fault_code,
            edge_fault_code,
            cmd_fault_code
          }),
          .s_addr    ({
            cq_err_addr[c*ADDR_W+:ADDR_W],
            {ADDR_W{1'b0}},
            {16'd0, w_data_reg},
            rob1_fault_addr,
            rob0_fault_addr,
            mpu_fault_addr,
            edge_fault_addr,
            cmd_fault_addr
          }),
          .s_layer   ({
            done_layer,
            done_layer,
            done_layer,
            rob1_layer,
            rob0_layer,
            mpu_layer,
            seen_layer_reg,
            cmd_fault_layer
          }),
          .done_layer(done_layer),
          .m_valid   (fault_any),
          .m_code    (fault_code_pick),
          .m_addr    (fault_addr_pick),
          .held      (held_now),
          .held_state(fault_held_state[c]),
          .held_due  (record_stop[c])
      );

      assign fault_held[c] = held_now;

      // Keep only the first fault of an open context
      wire record_fault = fault_any && enable_reg && (fault_code_reg == `BW_FAULT_NONE);
      wire idle_now = units_idle[c];

      always @(posedge clk) begin
        if (!rst_n) begin
          enable_reg     <= 1'b0;
          kill_reg       <= 1'b0;
          fault_code_reg <= `BW_FAULT_NONE;
          fault_addr_reg <= {ADDR_W{1'b0}};
          idle_prev_reg  <= 1'b0;
          quiesced_reg   <= 1'b0;
          pending_reg    <= 1'b0;
          irq_en_reg     <= 1'b1;
          ring_tail_reg  <= {RING_W{1'b0}};
        end else begin
          if (open_now) begin
            enable_reg <= 1'b1;
          end else if (close_now) begin
            enable_reg <= 1'b0;
          end

          // Closing a running context kills it too, so its work drains before a reopen
          if (open_now) begin
            kill_reg <= 1'b0;
          end else if (record_fault || close_now) begin
            kill_reg <= 1'b1;
          end

          if (open_now) begin
            fault_code_reg <= `BW_FAULT_NONE;
            fault_addr_reg <= {ADDR_W{1'b0}};
          end else if (record_fault) begin
            fault_code_reg <= fault_code_pick;
            fault_addr_reg <= fault_addr_pick;
          end

          // Require two idle cycles, because the units' idle flags need not settle together
          idle_prev_reg <= idle_now;
          quiesced_reg  <= kill_reg && idle_now && idle_prev_reg && !open_now;

          if (record_fault || done_inc[c]) begin
            pending_reg <= 1'b1;
          end else if (ctx_write && (wr_offset == `BW_CREG_IRQ) && w_data_reg[0]) begin
            pending_reg <= 1'b0;
          end

          if (ctx_write && (wr_offset == `BW_CREG_IRQ_EN)) begin
            irq_en_reg <= w_data_reg[0];
          end

          if (open_now) begin
            ring_tail_reg <= {RING_W{1'b0}};
          end else if (tail_write && !tail_bad) begin
            ring_tail_reg <= w_data_reg[RING_W-1:0];
          end
        end
      end

      // Load every copy of the kill like kill_reg; keep holds the copies apart in synthesis
      (* keep *) reg [KILL_COPIES-1:0] kill_copy_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          kill_copy_reg <= {KILL_COPIES{1'b0}};
        end else if (open_now) begin
          kill_copy_reg <= {KILL_COPIES{1'b0}};
        end else if (record_fault || close_now) begin
          kill_copy_reg <= {KILL_COPIES{1'b1}};
        end
      end

      for (copy_index = 0; copy_index < KILL_COPIES; copy_index = copy_index + 1) begin : g_kill_copy
        assign ctx_kill[copy_index*NCTX+c] = kill_copy_reg[copy_index];
      end

      // Read data of this context at the read address
      always @* begin
        case (ar_addr_reg[7:2])
          6'h00: rdata = {31'd0, enable_reg};
          6'h01: rdata = {16'd0, fault_code_reg, 4'd0, ctx_busy[c], quiet[c], kill_reg, enable_reg};
          6'h02: rdata = done_count[c*32+:32];
          6'h03: rdata = {24'd0, fault_code_reg};
          6'h04: rdata = fault_addr_reg[31:0];
          6'h05: rdata = {16'd0, fault_addr_reg[ADDR_W-1:32]};
          6'h1C: rdata = {16'd0, ring_tail_reg};
          6'h1D: rdata = {16'd0, ring_head[c*RING_W+:RING_W]};
          6'h20: rdata = {31'd0, pending_reg};
          6'h21: rdata = {31'd0, irq_en_reg};
          default: rdata = config_rdata;
        endcase
      end

      assign enable[c]                                = enable_reg;
      assign kill[c]                                  = kill_reg;
      assign quiet[c]                                 = quiesced_reg || (!enable_reg && !kill_reg);
      assign pending[c]                               = pending_reg;
      assign open_event[c]                            = open_now;
      assign tail_ok[c]                               = tail_write && !tail_bad;
      assign ctx_rdata[c*32+:32]                      = rdata;

      // Configuration outputs
      assign irq[c]                                   = pending_reg && irq_en_reg;
      assign cfg_weight[c*8+:8]                       = weight_eff;
      assign cfg_qos[c*QOS_W+:QOS_W]                  = config_qos;
      assign cfg_stream[c*USER_W+:USER_W]             = config_stream;
      assign cfg_win_len[c*NWIN*WLEN_W+:NWIN*WLEN_W]  = config_win_len;
      assign cfg_rd_rate[c*6+:6]                      = config_rd_rate;
      assign cfg_rd_depth[c*16+:16]                   = config_rd_depth;
      assign cfg_wr_rate[c*6+:6]                      = config_wr_rate;
      assign cfg_wr_depth[c*16+:16]                   = config_wr_depth;
      assign cfg_ring_base[c*PTR_W+:PTR_W]            = {config_ring_base, 6'b000000};
      assign cfg_ring_size[c*RING_W+:RING_W]          = ring_size_eff;
      assign cq_base[c*PTR_W+:PTR_W]                  = {config_cq_base, 6'b000000};
      assign cq_size[c*RING_W+:RING_W]                = cq_size_eff;
      assign out_base[c*GRAN_W+:GRAN_W]               = config_out_base;
    end
  endgenerate

  // Doorbell pulse, one cycle after the register write
  reg                 db_hit;
  reg     [CTX_W-1:0] db_hit_ctx;
  integer             index;

  always @* begin
    db_hit     = 1'b0;
    db_hit_ctx = {CTX_W{1'b0}};
    for (index = 0; index < NCTX; index = index + 1) begin
      if (tail_ok[index]) begin
        db_hit     = 1'b1;
        db_hit_ctx = index[CTX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      db_valid_reg <= 1'b0;
    end else begin
      db_valid_reg <= db_hit;
    end
    if (db_hit) begin
      db_ctx_reg  <= db_hit_ctx;
      db_tail_reg <= w_data_reg[RING_W-1:0];
    end
  end

  assign db_valid = rst_n && db_valid_reg;
  assign db_ctx   = db_ctx_reg;
  assign db_tail  = db_tail_reg;

  // Completion records
  bw_host_cq u_cq (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctx_live     (enable & ~kill),
      .ctx_open     (open_event),
      .cfg_cq_base  (cq_base),
      .cfg_cq_size  (cq_size),
      .cfg_out_base (out_base),
      .done_valid   (done_valid),
      .done_ctx     (done_ctx),
      .done_ring_idx(done_ring_idx),
      .m_wr_valid   (m_wr_valid),
      .m_wr_ready   (m_wr_ready),
      .m_wr_ctx     (m_wr_ctx),
      .m_wr_offset  (m_wr_offset),
      .m_wr_len     (m_wr_len),
      .m_wr_tag     (m_wr_tag),
      .m_wd_valid   (m_wd_valid),
      .m_wd_ready   (m_wd_ready),
      .m_wd_data    (m_wd_data),
      .m_wd_strb    (m_wd_strb),
      .m_wd_last    (m_wd_last),
      .s_wb0_valid  (s_wb0_valid),
      .s_wb0_tag    (s_wb0_tag),
      .s_wb0_err    (s_wb0_err),
      .s_wb1_valid  (s_wb1_valid),
      .s_wb1_tag    (s_wb1_tag),
      .s_wb1_err    (s_wb1_err),
      .done_count   (done_count),
      .done_inc     (done_inc),
      .cq_err       (cq_err),
      .cq_err_addr  (cq_err_addr),
      .record_stop  (record_stop),
      .busy         (cq_busy),
      .room         (cq_free)
  );

  // A context with a fault held starts no further layer
  assign cq_room = cq_free & ~fault_held;

  // Read data of the global block
  reg [31:0] global_rdata;
  always @* begin
    case ({
      ar_addr_reg[AXIL_A-1:2], 2'b00
    })
      `BW_REG_ID:         global_rdata = `BW_ID_VALUE;
      `BW_REG_QUIESCE:    global_rdata = {31'd0, quiesce_reg};
      `BW_REG_QSTATUS:    global_rdata = {23'd0, &quiet, quiet};
      `BW_REG_QUANTUM:    global_rdata = {16'd0, quantum_reg};
      `BW_REG_WU_CAP:     global_rdata = {{(32 - `BW_WU_CAP_W) {1'b0}}, wu_cap_reg};
      `BW_REG_PORT_MASK:  global_rdata = port_mask_reg;
      `BW_REG_BANK_MASK0: global_rdata = bank_mask0_reg;
      `BW_REG_BANK_MASK1: global_rdata = bank_mask1_reg;
      `BW_REG_AGING:      global_rdata = {16'd0, aging_reg};
      `BW_REG_IRQ_STATUS: global_rdata = {24'd0, pending};
      default:            global_rdata = 32'd0;
    endcase
  end

  wire             rd_in_ctx = (ar_addr_reg[15:11] == 5'b00010);
  wire [CTX_W-1:0] rd_ctx = ar_addr_reg[10:8];

  always @(posedge clk) begin
    if (read_go) begin
      r_data_reg <= rd_in_ctx ? ctx_rdata[rd_ctx*32+:32] : global_rdata;
    end
  end

  // Global configuration outputs
  assign cfg_open       = enable;
  assign cfg_quantum    = quantum_reg;
  assign cfg_wu_cap     = wu_cap_reg;
  assign cfg_port_mask  = port_mask_reg;
  assign cfg_bank_mask0 = bank_mask0_reg;
  assign cfg_bank_mask1 = bank_mask1_reg;
  assign cfg_aging      = aging_reg;

  // Byte strobes and address bits [1:0] are ignored, and acknowledgements carry their context in the tag
  wire unused_inputs = &{1'b0, s_axil_wstrb, aw_addr_reg[1:0], ar_addr_reg[1:0],
                         s_wb0_ctx, s_wb1_ctx};

endmodule
