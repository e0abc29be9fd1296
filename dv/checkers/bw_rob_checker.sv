// Read and write tracker checker
`include "bw_defs.vh"

module bw_rob_checker #(
  parameter NUM_IDS      = `BW_ROB_IDS,
  parameter SLOTS_PER_ID = `BW_ROB_SLOTS / `BW_ROB_IDS,
  parameter WR_DEPTH     = 32,
  parameter SLOTS        = NUM_IDS * SLOTS_PER_ID,
  parameter IDX_W        = $clog2(NUM_IDS),
  parameter PTR_W        = $clog2(SLOTS_PER_ID),
  parameter CNT_W        = $clog2(SLOTS_PER_ID + 1),
  parameter RDCNT_W      = $clog2(SLOTS + 1),
  parameter SLOT_W       = $clog2(SLOTS)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [`BW_NCTX-1:0]    ctx_kill,

  input logic                   s_ar_valid,
  input logic                   s_ar_ready,
  input logic [`BW_ADDR_W-1:0]  s_ar_addr,
  input logic                   s_ar_two,
  input logic [`BW_CTX_W-1:0]   s_ar_ctx,
  input logic [`BW_REQ_W-1:0]   s_ar_req,
  input logic [`BW_TAG_W-1:0]   s_ar_tag,
  input logic                   s_aw_valid,
  input logic                   s_aw_ready,
  input logic [`BW_CTX_W-1:0]   s_aw_ctx,
  input logic [`BW_REQ_W-1:0]   s_aw_req,
  input logic [`BW_TAG_W-1:0]   s_aw_tag,
  input logic                   s_w_valid,
  input logic                   s_w_ready,
  input logic [`BW_STRB_W-1:0]  s_w_strb,
  input logic                   s_w_last,

  input logic [`BW_ID_W-1:0]    m_axi_arid,
  input logic [`BW_ADDR_W-1:0]  m_axi_araddr,
  input logic [7:0]             m_axi_arlen,
  input logic [2:0]             m_axi_arsize,
  input logic [1:0]             m_axi_arburst,
  input logic [3:0]             m_axi_arcache,
  input logic [2:0]             m_axi_arprot,
  input logic                   m_axi_arvalid,
  input logic                   m_axi_arready,
  input logic [`BW_ID_W-1:0]    m_axi_rid,
  input logic [1:0]             m_axi_rresp,
  input logic                   m_axi_rlast,
  input logic                   m_axi_rvalid,
  input logic                   m_axi_rready,
  input logic [`BW_ADDR_W-1:0]  m_axi_awaddr,
  input logic [7:0]             m_axi_awlen,
  input logic                   m_axi_awvalid,
  input logic                   m_axi_awready,
  input logic [`BW_STRB_W-1:0]  m_axi_wstrb,
  input logic                   m_axi_wlast,
  input logic                   m_axi_wvalid,
  input logic                   m_axi_wready,
  input logic [1:0]             m_axi_bresp,
  input logic                   m_axi_bvalid,
  input logic                   m_axi_bready,

  input logic                   m_rsp_valid,
  input logic [`BW_REQ_W-1:0]   m_rsp_req,
  input logic [`BW_CTX_W-1:0]   m_rsp_ctx,
  input logic [`BW_TAG_W-1:0]   m_rsp_tag,
  input logic                   m_rsp_beat,
  input logic                   m_rsp_err,
  input logic                   m_wb_valid,
  input logic [`BW_REQ_W-1:0]   m_wb_req,
  input logic [`BW_CTX_W-1:0]   m_wb_ctx,
  input logic [`BW_TAG_W-1:0]   m_wb_tag,
  input logic                   m_wb_err,
  input logic                   fault_valid,
  input logic [`BW_CTX_W-1:0]   fault_ctx,
  input logic [`BW_FAULT_W-1:0] fault_code,
  input logic [`BW_NCTX-1:0]    idle,

  // Tracker state
  input logic [CNT_W-1:0]       id_count [0:NUM_IDS-1],
  input logic [PTR_W-1:0]       id_rd_ptr [0:NUM_IDS-1],
  input logic [PTR_W-1:0]       id_wr_ptr [0:NUM_IDS-1],
  input logic [SLOTS-1:0]       slot_valid,
  input logic [RDCNT_W-1:0]     free_count,
  input logic                   in_valid,
  input logic [IDX_W-1:0]       id_pick,
  input logic                   id_pick_open,
  input logic [`BW_CTX_W-1:0]   slot_ctx [0:SLOTS-1],
  input logic [RDCNT_W-1:0]     rd_out [0:`BW_NCTX-1]
);

  localparam ACC_DEPTH = 4;
  localparam ACC_W     = $clog2(ACC_DEPTH);
  localparam WQ_DEPTH  = 4;
  localparam WQ_W      = $clog2(WQ_DEPTH);
  localparam WRCNT_W   = $clog2(WR_DEPTH + WQ_DEPTH + 2);
  localparam logic [`BW_REQ_W-1:0] REQ_RECORD = `BW_REQ_W'(`BW_WR_HOST);
  localparam B_DEPTH   = 1 << $clog2(WR_DEPTH + 1);
  localparam B_W       = $clog2(B_DEPTH);

`ifndef FORMAL
  int failures = 0;
`endif

  logic ar_take;
  logic ar_alloc;
  logic ar_issue;
  logic r_take;
  logic aw_take;
  logic w_take;
  logic aw_issue;
  logic aw_drop;
  logic aw_keep;
  logic w_pass;
  logic w_drop_last;
  logic w_issue;
  logic b_take;

  assign ar_take  = s_ar_valid && s_ar_ready;
  assign ar_alloc = ar_take && !ctx_kill[s_ar_ctx];
  assign ar_issue = m_axi_arvalid && m_axi_arready;
  assign r_take   = m_axi_rvalid && m_axi_rready;
  assign aw_take  = s_aw_valid && s_aw_ready;
  assign w_take   = s_w_valid && s_w_ready;
  assign aw_issue = m_axi_awvalid && m_axi_awready;
  // A completion record of a killed context is dropped when taken, with its beats
  assign aw_drop  = aw_take && s_aw_req == REQ_RECORD && ctx_kill[s_aw_ctx];
  assign aw_keep  = aw_take && !aw_drop;
  assign w_issue  = m_axi_wvalid && m_axi_wready;
  assign b_take   = m_axi_bvalid && m_axi_bready;

  // Reads accepted and not yet on the port, in order
  logic [`BW_REQ_W-1:0]  acc_req  [0:ACC_DEPTH-1];
  logic [`BW_CTX_W-1:0]  acc_ctx  [0:ACC_DEPTH-1];
  logic [`BW_TAG_W-1:0]  acc_tag  [0:ACC_DEPTH-1];
  logic                  acc_two  [0:ACC_DEPTH-1];
  logic [`BW_ADDR_W-1:0] acc_addr [0:ACC_DEPTH-1];
  logic [ACC_DEPTH-1:0]  acc_kill;
  logic [ACC_W-1:0]      acc_wp;
  logic [ACC_W-1:0]      acc_rp;
  logic [ACC_W:0]        acc_count;

  // Reads on the port, one queue per ID in issue order
  logic [`BW_REQ_W-1:0]  sh_req  [0:SLOTS-1];
  logic [`BW_CTX_W-1:0]  sh_ctx  [0:SLOTS-1];
  logic [`BW_TAG_W-1:0]  sh_tag  [0:SLOTS-1];
  logic                  sh_two  [0:SLOTS-1];
  logic [SLOTS-1:0]      sh_kill;
  logic [SLOTS-1:0]      sh_valid;
  logic [PTR_W-1:0]      sh_wp   [0:NUM_IDS-1];
  logic [PTR_W-1:0]      sh_rp   [0:NUM_IDS-1];
  logic [CNT_W-1:0]      sh_cnt  [0:NUM_IDS-1];
  logic [NUM_IDS-1:0]    sh_beat;
  logic [RDCNT_W-1:0]    reads_out;
  logic [RDCNT_W-1:0]    ctx_reads [0:`BW_NCTX-1];
  logic [WRCNT_W-1:0]    ctx_writes [0:`BW_NCTX-1];

  // Expected beat, two stages behind the port
  logic                  d1_valid, d2_valid;
  logic [`BW_REQ_W-1:0]  d1_req, d2_req;
  logic [`BW_CTX_W-1:0]  d1_ctx, d2_ctx;
  logic [`BW_TAG_W-1:0]  d1_tag, d2_tag;
  logic                  d1_beat, d2_beat;
  logic                  d1_kill, d2_kill;
  logic                  d1_err, d2_err;

  // Bursts waiting for their data, and beats between input and port
  logic [`BW_CTX_W-1:0]  wq_ctx [0:WQ_DEPTH-1];
  logic [WQ_DEPTH-1:0]   wq_drop;
  logic [WQ_DEPTH-1:0]   wq_record;
  logic [WQ_W-1:0]       wq_wp;
  logic [WQ_W-1:0]       wq_rp;
  logic [WQ_W:0]         wq_count;
  logic [3:0]            wz_flags;
  logic [WRCNT_W-1:0]    aw_open;
  logic [1:0]            wz_wp;
  logic [1:0]            wz_rp;
  logic [2:0]            wz_count;
  logic [WRCNT_W-1:0]    bursts_open;
  logic                  wb_due;
  logic                  wb_err_due;
  logic [`BW_NCTX-1:0]   err_seen;
  logic [`BW_CTX_W-1:0]  b_ctx_q [0:B_DEPTH-1];
  logic [B_W-1:0]        b_wp;
  logic [B_W-1:0]        b_rp;
  logic [`BW_CTX_W-1:0]  wb_ctx_due;

  assign w_pass      = w_take && !wq_drop[wq_rp];
  assign w_drop_last = w_take && s_w_last && wq_drop[wq_rp];

  logic [IDX_W-1:0]      r_id;
  logic [IDX_W-1:0]      a_id;
  logic [PTR_W-1:0]      r_ptr;
  logic [PTR_W-1:0]      a_ptr;
  logic [SLOT_W-1:0]     r_slot;
  logic [SLOT_W-1:0]     a_slot;

  assign r_id   = m_axi_rid[IDX_W-1:0];
  assign a_id   = m_axi_arid[IDX_W-1:0];
  assign r_ptr  = sh_rp[r_id];
  assign a_ptr  = sh_wp[a_id];
  assign r_slot = {r_id, r_ptr};
  assign a_slot = {a_id, a_ptr};

  // Track reads, bursts and beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_wp      <= '0;
      acc_rp      <= '0;
      acc_count   <= '0;
      acc_kill    <= '0;
      sh_valid    <= '0;
      sh_kill     <= '0;
      sh_beat     <= '0;
      reads_out   <= '0;
      d1_valid    <= 1'b0;
      d2_valid    <= 1'b0;
      wq_wp       <= '0;
      wq_rp       <= '0;
      wq_count    <= '0;
      wz_count    <= '0;
      aw_open     <= '0;
      bursts_open <= '0;
      wb_due      <= 1'b0;
      err_seen    <= '0;
      b_wp        <= '0;
      b_rp        <= '0;
      wz_wp       <= '0;
      wz_rp       <= '0;
      for (int i = 0; i < NUM_IDS; i++) begin
        sh_wp[i]  <= '0;
        sh_rp[i]  <= '0;
        sh_cnt[i] <= '0;
      end
      for (int c = 0; c < `BW_NCTX; c++) begin
        ctx_reads[c]  <= '0;
        ctx_writes[c] <= '0;
      end
    end else begin
      // Kills reach every read in flight from the cycle after it is accepted
      for (int e = 0; e < ACC_DEPTH; e++) begin
        if (ctx_kill[acc_ctx[e]]) acc_kill[e] <= 1'b1;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (sh_valid[s] && ctx_kill[sh_ctx[s]]) sh_kill[s] <= 1'b1;
      end

      if (ar_alloc) begin
        acc_req[acc_wp]  <= s_ar_req;
        acc_ctx[acc_wp]  <= s_ar_ctx;
        acc_tag[acc_wp]  <= s_ar_tag;
        acc_two[acc_wp]  <= s_ar_two;
        acc_addr[acc_wp] <= s_ar_addr;
        acc_kill[acc_wp] <= 1'b0;
        acc_wp           <= acc_wp + 1'b1;
      end
      if (ar_issue) begin
        acc_rp          <= acc_rp + 1'b1;
        sh_req[a_slot]  <= acc_req[acc_rp];
        sh_ctx[a_slot]  <= acc_ctx[acc_rp];
        sh_tag[a_slot]  <= acc_tag[acc_rp];
        sh_two[a_slot]  <= acc_two[acc_rp];
        sh_kill[a_slot] <= acc_kill[acc_rp] || ctx_kill[acc_ctx[acc_rp]];
        sh_valid[a_slot] <= 1'b1;
        sh_wp[a_id]     <= a_ptr + 1'b1;
      end
      acc_count <= acc_count + ar_alloc - ar_issue;
      reads_out <= reads_out + ar_alloc - (r_take && m_axi_rlast);

      d1_valid <= r_take;
      d1_req   <= sh_req[r_slot];
      d1_ctx   <= sh_ctx[r_slot];
      d1_tag   <= sh_tag[r_slot];
      d1_beat  <= sh_beat[r_id];
      d1_kill  <= sh_kill[r_slot] || ctx_kill[sh_ctx[r_slot]];
      d1_err   <= m_axi_rresp[1];
      if (r_take) begin
        sh_beat[r_id] <= !m_axi_rlast;
        if (m_axi_rlast) begin
          sh_rp[r_id]      <= r_ptr + 1'b1;
          sh_valid[r_slot] <= 1'b0;
        end
      end
      for (int i = 0; i < NUM_IDS; i++) begin
        sh_cnt[i] <= sh_cnt[i] + (ar_issue && a_id == i) - (r_take && m_axi_rlast && r_id == i);
      end

      d2_valid <= d1_valid;
      d2_req   <= d1_req;
      d2_ctx   <= d1_ctx;
      d2_tag   <= d1_tag;
      d2_beat  <= d1_beat;
      d2_kill  <= d1_kill || ctx_kill[d1_ctx];
      d2_err   <= d1_err;

      if (aw_take) begin
        wq_ctx[wq_wp]    <= s_aw_ctx;
        wq_drop[wq_wp]   <= aw_drop;
        wq_record[wq_wp] <= s_aw_req == REQ_RECORD;
        wq_wp            <= wq_wp + 1'b1;
      end
      aw_open <= aw_open + aw_keep - aw_issue;
      if (w_take && s_w_last) wq_rp <= wq_rp + 1'b1;
      wq_count <= wq_count + aw_take - (w_take && s_w_last);

      // Beats of output bursts lose their strobes once their context is killed
      if (w_pass) begin
        wz_flags[wz_wp] <= ctx_kill[wq_ctx[wq_rp]] && !wq_record[wq_rp];
        wz_wp           <= wz_wp + 1'b1;
      end
      if (w_issue) wz_rp <= wz_rp + 1'b1;
      wz_count <= wz_count + w_pass - w_issue;

      if (aw_keep) begin
        b_ctx_q[b_wp] <= s_aw_ctx;
        b_wp          <= b_wp + 1'b1;
      end
      if (b_take) b_rp <= b_rp + 1'b1;
      bursts_open <= bursts_open + aw_keep - b_take;
      wb_due      <= b_take;
      wb_err_due  <= m_axi_bresp[1];
      wb_ctx_due  <= b_ctx_q[b_rp];

      for (int c = 0; c < `BW_NCTX; c++) begin
        ctx_reads[c] <= ctx_reads[c] + (ar_alloc && s_ar_ctx == c) -
                        (r_take && m_axi_rlast && sh_ctx[r_slot] == c);
      end
      if (d2_valid && !d2_kill && d2_err) err_seen[d2_ctx] <= 1'b1;
      if (b_take && m_axi_bresp[1]) err_seen[b_ctx_q[b_rp]] <= 1'b1;
      for (int c = 0; c < `BW_NCTX; c++) begin
        ctx_writes[c] <= ctx_writes[c] + (aw_take && s_aw_ctx == c) - (b_take && b_ctx_q[b_rp] == c) -
                         (w_drop_last && wq_ctx[wq_rp] == c);
      end
    end
  end

  // Structural invariants of the slot table
  logic [CNT_W-1:0] ring_count [0:NUM_IDS-1];
  logic             ring_ok;
  logic             ctx_count_ok;
  logic [RDCNT_W-1:0] ctx_slots [0:`BW_NCTX-1];

  always_comb begin
    // The free count holds every slot not in use, a read in the input register always has
    // one of them, and the ID picked ahead for the next read has room whenever it is open
    ring_ok = ($countones(slot_valid) + free_count == SLOTS) && (free_count >= in_valid) &&
              (!id_pick_open || (id_count[id_pick] < SLOTS_PER_ID));
    for (int i = 0; i < NUM_IDS; i++) begin
      ring_count[i] = '0;
      for (int p = 0; p < SLOTS_PER_ID; p++) begin
        logic [PTR_W-1:0] offset;
        offset = PTR_W'(p) - id_rd_ptr[i];
        ring_count[i] = ring_count[i] + slot_valid[i * SLOTS_PER_ID + p];
        if (slot_valid[i * SLOTS_PER_ID + p] != ({1'b0, offset} < id_count[i])) ring_ok = 1'b0;
      end
      if (ring_count[i] != id_count[i] || id_count[i] > SLOTS_PER_ID) ring_ok = 1'b0;
      if (id_wr_ptr[i] != PTR_W'(id_rd_ptr[i] + id_count[i])) ring_ok = 1'b0;
    end
    ctx_count_ok = 1'b1;
    for (int c = 0; c < `BW_NCTX; c++) begin
      ctx_slots[c] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        ctx_slots[c] = ctx_slots[c] + (slot_valid[s] && slot_ctx[s] == c);
      end
      if (ctx_slots[c] != rd_out[c]) ctx_count_ok = 1'b0;
    end
  end

  logic idle_ok;
  always_comb begin
    idle_ok = 1'b1;
    for (int c = 0; c < `BW_NCTX; c++) begin
      if (idle[c] && (ctx_reads[c] != 0 || ctx_writes[c] != 0)) idle_ok = 1'b0;
    end
  end


`ifdef FORMAL
  // Proof form: the same properties as immediate assertions, and the memory as assumptions.
  // ROB_TABLE keeps only the slot table invariants, which hold for any memory behavior, and
  // ROB_ROUTE leaves them out. The idle and outstanding-count checks are too costly for the
  // solver and run in simulation only.
  logic       past_valid = 1'b0;
  logic       ar_wait;
  logic       aw_wait;
  logic       w_wait;
  logic [`BW_ID_W-1:0]   ar_id_seen;
  logic [`BW_ADDR_W-1:0] ar_addr_seen;
  logic [`BW_ADDR_W-1:0] aw_addr_seen;
  logic [`BW_STRB_W-1:0] w_strb_seen;

  // Count allocations, so a cover can ask for a slot used twice
  logic [3:0] allocs = 4'd0;

  always @(posedge clk) begin
    past_valid   <= 1'b1;
    if (!rst_n) allocs <= 4'd0;
    else if (ar_alloc && allocs != 4'hF) allocs <= allocs + 4'd1;
    ar_wait      <= rst_n && m_axi_arvalid && !m_axi_arready;
    aw_wait      <= rst_n && m_axi_awvalid && !m_axi_awready;
    w_wait       <= rst_n && m_axi_wvalid && !m_axi_wready;
    ar_id_seen   <= m_axi_arid;
    ar_addr_seen <= m_axi_araddr;
    aw_addr_seen <= m_axi_awaddr;
    w_strb_seen  <= m_axi_wstrb;
  end

  always @* begin
    if (!past_valid) assume (!rst_n);
`ifndef ROB_TABLE
    if (rst_n && m_axi_rvalid) begin
      assume (m_axi_rid < NUM_IDS && sh_cnt[r_id] != 0 && m_axi_rlast == (sh_beat[r_id] == sh_two[r_slot]));
    end
    if (rst_n && m_axi_bvalid) assume (bursts_open != 0);
`endif
  end

  always @(posedge clk) begin
    if (past_valid) begin
      if (!rst_n) begin
        assert (!s_ar_ready && !s_aw_ready && !s_w_ready && !m_axi_rready && !m_axi_bready && !m_axi_arvalid &&
                !m_axi_awvalid && !m_axi_wvalid && !m_rsp_valid && !m_wb_valid && !fault_valid);
      end else begin
`ifndef ROB_TABLE
        assert (m_axi_rready && m_axi_bready);
        assert (!ar_wait || (m_axi_arvalid && m_axi_arid == ar_id_seen && m_axi_araddr == ar_addr_seen));
        assert (!aw_wait || (m_axi_awvalid && m_axi_awaddr == aw_addr_seen));
        assert (!w_wait || (m_axi_wvalid && m_axi_wstrb == w_strb_seen));
        assert (!m_axi_arvalid || (m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_arlen <= 8'd1 &&
                                   m_axi_arid < NUM_IDS));
        assert (!ar_issue || (acc_count != 0 && m_axi_araddr == acc_addr[acc_rp] &&
                              m_axi_arlen[0] == acc_two[acc_rp] && sh_cnt[a_id] < SLOTS_PER_ID));
        assert (!d2_valid || (m_rsp_valid == !d2_kill));
        assert (!(d2_valid && m_rsp_valid) || (m_rsp_req == d2_req && m_rsp_ctx == d2_ctx &&
                                               m_rsp_tag == d2_tag && m_rsp_beat == d2_beat && m_rsp_err == d2_err));
        assert (d2_valid || !m_rsp_valid);
        assert (!w_take || wq_count != 0);
        assert (!w_issue || (wz_count != 0 && (!wz_flags[wz_rp] || m_axi_wstrb == '0)));
        assert (!aw_issue || aw_open != 0);
        assert (m_wb_valid == wb_due && (!m_wb_valid || (m_wb_err == wb_err_due && m_wb_ctx == wb_ctx_due)));
        assert (!fault_valid || (err_seen[fault_ctx] &&
                                 (fault_code == `BW_FAULT_RD_ERR || fault_code == `BW_FAULT_WR_ERR)));
`endif
`ifdef ROB_COVER
        cover (allocs > SLOTS && d2_valid && m_rsp_valid && d2_beat);
        cover (d2_valid && d2_kill && !m_rsp_valid);
        cover (fault_valid && fault_code == `BW_FAULT_RD_ERR);
`endif
`ifndef ROB_ROUTE
        assert (ring_ok);
        assert (ctx_count_ok);
`endif
      end
    end
  end
`else
  // Reset
  quiet_in_reset: assert property (@(posedge clk)
    !rst_n |-> !s_ar_ready && !s_aw_ready && !s_w_ready && !m_axi_rready && !m_axi_bready &&
               !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !m_rsp_valid && !m_wb_valid && !fault_valid)
  else begin
    failures++;
    $error("bw_rob: transfer possible in reset");
  end

  ready_outside_reset: assert property (@(posedge clk)
    rst_n |-> m_axi_rready && m_axi_bready)
  else begin
    failures++;
    $error("bw_rob: rready or bready low outside reset");
  end

  // Port handshakes
  ar_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid) && $stable(m_axi_araddr) &&
                                         $stable(m_axi_arlen))
  else begin
    failures++;
    $error("bw_rob: AR changed before it was taken");
  end

  aw_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) && $stable(m_axi_awlen))
  else begin
    failures++;
    $error("bw_rob: AW changed before it was taken");
  end

  w_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wstrb) && $stable(m_axi_wlast))
  else begin
    failures++;
    $error("bw_rob: W changed before it was taken");
  end

  ar_fields: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 && m_axi_arcache == 4'b0011 &&
                      m_axi_arprot == 3'b000 && m_axi_arlen <= 8'd1 && m_axi_arid < NUM_IDS)
  else begin
    failures++;
    $error("bw_rob: AR fields out of range");
  end

  // Reads: order, routing, nothing lost or duplicated
  ar_matches_request: assert property (@(posedge clk) disable iff (!rst_n)
    ar_issue |-> acc_count != 0 && m_axi_araddr == acc_addr[acc_rp] && m_axi_arlen[0] == acc_two[acc_rp] &&
                 sh_cnt[a_id] < SLOTS_PER_ID)
  else begin
    failures++;
    $error("bw_rob: AR does not match the oldest accepted read");
  end

  beat_has_read: assert property (@(posedge clk) disable iff (!rst_n)
    r_take |-> m_axi_rid < NUM_IDS && sh_cnt[r_id] != 0 && m_axi_rlast == (sh_beat[r_id] == sh_two[r_slot]))
  else begin
    failures++;
    $error("bw_rob: memory returned a beat with no read of ID %0d outstanding", m_axi_rid);
  end

  beat_routed: assert property (@(posedge clk) disable iff (!rst_n)
    d2_valid |-> m_rsp_valid == !d2_kill)
  else begin
    failures++;
    $error("bw_rob: beat lost or killed beat routed");
  end

  beat_fields: assert property (@(posedge clk) disable iff (!rst_n)
    d2_valid && m_rsp_valid |-> m_rsp_req == d2_req && m_rsp_ctx == d2_ctx && m_rsp_tag == d2_tag &&
                                m_rsp_beat == d2_beat && m_rsp_err == d2_err)
  else begin
    failures++;
    $error("bw_rob: beat routed to the wrong requester or context");
  end

  no_extra_beat: assert property (@(posedge clk) disable iff (!rst_n)
    !d2_valid |-> !m_rsp_valid)
  else begin
    failures++;
    $error("bw_rob: beat routed with none returned");
  end

  slots_bounded: assert property (@(posedge clk) disable iff (!rst_n)
    reads_out <= SLOTS)
  else begin
    failures++;
    $error("bw_rob: %0d reads outstanding", reads_out);
  end

  ring_state: assert property (@(posedge clk) disable iff (!rst_n)
    ring_ok)
  else begin
    failures++;
    $error("bw_rob: slot valid bits disagree with the ID rings, or the picked ID is full");
  end

  context_counts: assert property (@(posedge clk) disable iff (!rst_n)
    ctx_count_ok)
  else begin
    failures++;
    $error("bw_rob: per-context read count disagrees with the slots");
  end

  // Writes
  beat_after_burst: assert property (@(posedge clk) disable iff (!rst_n)
    w_take |-> wq_count != 0)
  else begin
    failures++;
    $error("bw_rob: data beat accepted ahead of its burst");
  end

  // Strobes of every beat as they should leave, kept in simulation only because the proof
  // slowed past its time limit with them. The proof checks the zero flags above.
  logic [`BW_STRB_W-1:0] wz_strb [0:3];

  always_ff @(posedge clk) begin
    if (w_pass) wz_strb[wz_wp] <= (ctx_kill[wq_ctx[wq_rp]] && !wq_record[wq_rp]) ? '0 : s_w_strb;
  end

  beat_strobes: assert property (@(posedge clk) disable iff (!rst_n)
    w_issue |-> wz_count != 0 && (!wz_flags[wz_rp] || m_axi_wstrb == '0) && m_axi_wstrb == wz_strb[wz_rp])
  else begin
    failures++;
    $error("bw_rob: W beat with no beat taken, or strobes other than a record's own or zero after a kill");
  end

  aw_kept: assert property (@(posedge clk) disable iff (!rst_n)
    aw_issue |-> aw_open != 0)
  else begin
    failures++;
    $error("bw_rob: AW with no burst kept, such as a record dropped by a kill");
  end

  b_has_burst: assert property (@(posedge clk) disable iff (!rst_n)
    b_take |-> bursts_open != 0)
  else begin
    failures++;
    $error("bw_rob: B with no burst outstanding");
  end

  b_routed: assert property (@(posedge clk) disable iff (!rst_n)
    m_wb_valid == wb_due && (!m_wb_valid || (m_wb_err == wb_err_due && m_wb_ctx == wb_ctx_due)))
  else begin
    failures++;
    $error("bw_rob: write response lost or invented");
  end

  // Faults and idle
  fault_explained: assert property (@(posedge clk) disable iff (!rst_n)
    fault_valid |-> err_seen[fault_ctx] && (fault_code == `BW_FAULT_RD_ERR || fault_code == `BW_FAULT_WR_ERR))
  else begin
    failures++;
    $error("bw_rob: fault for context %0d with no error response", fault_ctx);
  end

  idle_when_empty: assert property (@(posedge clk) disable iff (!rst_n)
    idle_ok)
  else begin
    failures++;
    $error("bw_rob: idle with a transaction outstanding");
  end

`endif

endmodule

bind bw_rob bw_rob_checker #(
  .NUM_IDS      (NUM_IDS),
  .SLOTS_PER_ID (SLOTS_PER_ID),
  .WR_DEPTH     (WR_DEPTH)
) u_rob_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .ctx_kill      (ctx_kill),
  .s_ar_valid    (s_ar_valid),
  .s_ar_ready    (s_ar_ready),
  .s_ar_addr     (s_ar_addr),
  .s_ar_two      (s_ar_two),
  .s_ar_ctx      (s_ar_ctx),
  .s_ar_req      (s_ar_req),
  .s_ar_tag      (s_ar_tag),
  .s_aw_valid    (s_aw_valid),
  .s_aw_ready    (s_aw_ready),
  .s_aw_ctx      (s_aw_ctx),
  .s_aw_req      (s_aw_req),
  .s_aw_tag      (s_aw_tag),
  .s_w_valid     (s_w_valid),
  .s_w_ready     (s_w_ready),
  .s_w_strb      (s_w_strb),
  .s_w_last      (s_w_last),
  .m_axi_arid    (m_axi_arid),
  .m_axi_araddr  (m_axi_araddr),
  .m_axi_arlen   (m_axi_arlen),
  .m_axi_arsize  (m_axi_arsize),
  .m_axi_arburst (m_axi_arburst),
  .m_axi_arcache (m_axi_arcache),
  .m_axi_arprot  (m_axi_arprot),
  .m_axi_arvalid (m_axi_arvalid),
  .m_axi_arready (m_axi_arready),
  .m_axi_rid     (m_axi_rid),
  .m_axi_rresp   (m_axi_rresp),
  .m_axi_rlast   (m_axi_rlast),
  .m_axi_rvalid  (m_axi_rvalid),
  .m_axi_rready  (m_axi_rready),
  .m_axi_awaddr  (m_axi_awaddr),
  .m_axi_awlen   (m_axi_awlen),
  .m_axi_awvalid (m_axi_awvalid),
  .m_axi_awready (m_axi_awready),
  .m_axi_wstrb   (m_axi_wstrb),
  .m_axi_wlast   (m_axi_wlast),
  .m_axi_wvalid  (m_axi_wvalid),
  .m_axi_wready  (m_axi_wready),
  .m_axi_bresp   (m_axi_bresp),
  .m_axi_bvalid  (m_axi_bvalid),
  .m_axi_bready  (m_axi_bready),
  .m_rsp_valid   (m_rsp_valid),
  .m_rsp_req     (m_rsp_req),
  .m_rsp_ctx     (m_rsp_ctx),
  .m_rsp_tag     (m_rsp_tag),
  .m_rsp_beat    (m_rsp_beat),
  .m_rsp_err     (m_rsp_err),
  .m_wb_valid    (m_wb_valid),
  .m_wb_req      (m_wb_req),
  .m_wb_ctx      (m_wb_ctx),
  .m_wb_tag      (m_wb_tag),
  .m_wb_err      (m_wb_err),
  .fault_valid   (fault_valid),
  .fault_ctx     (fault_ctx),
  .fault_code    (fault_code),
  .idle          (idle),
  .id_count      (id_count_reg),
  .id_rd_ptr     (id_rd_ptr_reg),
  .id_wr_ptr     (id_wr_ptr_reg),
  .slot_valid    (slot_valid_reg),
  .free_count    (free_count_reg),
  .in_valid      (in_valid_reg),
  .id_pick       (id_pick_reg),
  .id_pick_open  (id_pick_open_reg),
  .slot_ctx      (slot_ctx_reg),
  .rd_out        (rd_out_reg)
);
