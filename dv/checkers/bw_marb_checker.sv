// Memory arbiter checkers
`include "bw_defs.vh"

module bw_marb_port_checker #(
  parameter ENTRIES    = 20,
  parameter WR_ENTRIES = 4,
  parameter SEL_W      = 5
) (
  input logic                 clk,
  input logic                 rst_n,
  input logic [`BW_NCTX-1:0]  ctx_kill,
  input logic [`BW_NCTX-1:0]  rd_held,
  input logic [15:0]          cfg_aging,
  input logic [`BW_NRD-1:0]   waive_next,
  input logic                 m_ar_valid,
  input logic                 m_ar_ready,
  input logic [`BW_ADDR_W-1:0] m_ar_addr,
  input logic [`BW_CTX_W-1:0] m_ar_ctx,
  input logic [`BW_REQ_W-1:0] m_ar_req,
  input logic [`BW_TAG_W-1:0] m_ar_tag,
  input logic                 m_aw_valid,
  input logic                 m_aw_ready,
  input logic [`BW_ADDR_W-1:0] m_aw_addr,
  input logic [`BW_CTX_W-1:0] m_aw_ctx,
  input logic [`BW_WRLEN_W-1:0] m_aw_len,
  input logic [`BW_NCTX-1:0]  ctx_busy,
  input logic                 lock,
  input logic                 batch_live,
  input logic [ENTRIES-1:0]   rd_cand,
  input logic [ENTRIES-1:0]   rd_aged,
  input logic                 wr_aged,
  input logic [ENTRIES-1:0]   ent_valid,
  input logic [ENTRIES-1:0]   ent_batch,
  input logic [SEL_W-1:0]     sel_index,
  input logic [1:0]           ent_bank [ENTRIES],
  input logic [`BW_CTX_W-1:0] ent_ctx [ENTRIES],
  input logic [15:0]          ent_age [ENTRIES],
  input logic [ENTRIES-1:0]   rd_ok,
  input logic                 wr_member,
  input logic [1:0]           bank_last,
  input logic [`BW_NRD*2-1:0] lane_class
);

  int failures = 0;

  // Keep the lane release of the arbiter, which it folds into its eligible flags
  logic [`BW_NRD-1:0] waive;

  always_ff @(posedge clk) begin
    if (!rst_n) waive <= '0;
    else waive <= waive_next;
  end

  logic [1:0] sel_class;
  logic       lower_class_waiting;
  logic [3:0] class_banks;
  logic [1:0] rotation_bank;

  always_comb begin
    sel_class = lane_class[(sel_index / (ENTRIES / `BW_NRD)) * 2 +: 2];
    lower_class_waiting = 1'b0;
    class_banks = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (rd_cand[e] && lane_class[(e / (ENTRIES / `BW_NRD)) * 2 +: 2] < sel_class) lower_class_waiting = 1'b1;
      if (rd_cand[e] && lane_class[(e / (ENTRIES / `BW_NRD)) * 2 +: 2] == sel_class) class_banks[ent_bank[e]] = 1'b1;
    end
  end

  // Recompute the registered eligible and aged flags and the batch flag from what they stand for
  localparam [`BW_NRD-1:0] RESERVED_LANES = (`BW_NRD'd1 << `BW_RD_EDGE) | (`BW_NRD'd1 << `BW_RD_GATHER);

  logic [15:0]        aging_last;
  logic [ENTRIES-1:0] ok_expected;
  logic [ENTRIES-1:0] aged_expected;

  always_ff @(posedge clk) aging_last <= cfg_aging;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      ok_expected[e] = ent_valid[e] && !ctx_kill[ent_ctx[e]] &&
                       !(rd_held[ent_ctx[e]] && !RESERVED_LANES[e / (ENTRIES / `BW_NRD)] &&
                         !waive[e / (ENTRIES / `BW_NRD)]);
      aged_expected[e] = ok_expected[e] && (ent_age[e] >= aging_last);
    end
  end

  flags_current: assert property (@(posedge clk) disable iff (!rst_n)
    ##1 rd_ok == ok_expected && rd_aged == aged_expected &&
        batch_live == ((|(rd_ok & ent_batch)) || wr_member))
  else begin
    failures++;
    $error("bw_marb: registered eligible, aged or batch flag differs from its definition");
  end

  // Find the first bank after the last read's bank that holds a read of the chosen class
  always_comb begin
    rotation_bank = bank_last;
    for (int step = 4; step >= 1; step--) begin
      if (class_banks[2'(bank_last + step)]) rotation_bank = 2'(bank_last + step);
    end
  end

  // Reset and handshakes
  quiet_in_reset: assert property (@(posedge clk)
    !rst_n |-> !m_ar_valid && !m_aw_valid)
  else begin
    failures++;
    $error("bw_marb: request presented in reset");
  end

  one_request: assert property (@(posedge clk) disable iff (!rst_n)
    !(m_ar_valid && m_aw_valid))
  else begin
    failures++;
    $error("bw_marb: read and write presented to one port in one cycle");
  end

  ar_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_ar_valid && !m_ar_ready |=> m_ar_valid && $stable(m_ar_addr) && $stable(m_ar_ctx) && $stable(m_ar_tag))
  else begin
    failures++;
    $error("bw_marb: read request changed before it was taken");
  end

  aw_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_aw_valid && !m_aw_ready |=> m_aw_valid && $stable(m_aw_addr) && $stable(m_aw_ctx) && $stable(m_aw_len))
  else begin
    failures++;
    $error("bw_marb: burst request changed before it was taken");
  end

  // A new choice never goes to a killed context, nor to a held one outside the reserved lanes
  // unless its lane is full while another context waits for it
  logic reserved_lane;
  assign reserved_lane = (m_ar_req == `BW_RD_EDGE) || (m_ar_req == `BW_RD_GATHER);

  no_killed_read: assert property (@(posedge clk) disable iff (!rst_n)
    m_ar_valid && !lock |-> !ctx_kill[m_ar_ctx] && (reserved_lane || !rd_held[m_ar_ctx] || waive[m_ar_req]))
  else begin
    failures++;
    $error("bw_marb: read of killed or held context %0d chosen", m_ar_ctx);
  end

  // Batch and class order, unless an aged request goes first
  batch_first: assert property (@(posedge clk) disable iff (!rst_n)
    m_ar_valid && !lock && !(|rd_aged) && batch_live |-> ent_batch[sel_index])
  else begin
    failures++;
    $error("bw_marb: read from outside the batch went ahead of it");
  end

  class_order: assert property (@(posedge clk) disable iff (!rst_n)
    m_ar_valid && !lock && !(|rd_aged) |-> !lower_class_waiting)
  else begin
    failures++;
    $error("bw_marb: read of class %0d went ahead of a higher class", sel_class);
  end

  writes_last: assert property (@(posedge clk) disable iff (!rst_n)
    m_aw_valid && !lock && !wr_aged |-> rd_cand == '0)
  else begin
    failures++;
    $error("bw_marb: burst went ahead of reads in its batch");
  end

  bank_rotation: assert property (@(posedge clk) disable iff (!rst_n)
    m_ar_valid && !lock && !(|rd_aged) |-> ent_bank[sel_index] == rotation_bank)
  else begin
    failures++;
    $error("bw_marb: class %0d read to bank %0d chosen, bank %0d comes first after bank %0d",
           sel_class, ent_bank[sel_index], rotation_bank, bank_last);
  end

  aged_reads_before_writes: assert property (@(posedge clk) disable iff (!rst_n)
    m_aw_valid && !lock |-> !(|rd_aged))
  else begin
    failures++;
    $error("bw_marb: burst chosen while an aged read waits");
  end

  aged_first: assert property (@(posedge clk) disable iff (!rst_n)
    m_ar_valid && !lock && (|rd_aged) |-> rd_aged[sel_index])
  else begin
    failures++;
    $error("bw_marb: aged read passed over");
  end

  chosen_is_queued: assert property (@(posedge clk) disable iff (!rst_n)
    m_ar_valid |-> ent_valid[sel_index])
  else begin
    failures++;
    $error("bw_marb: presented read entry is empty");
  end

endmodule

module bw_marb_checker #(
  parameter ORDER_DEPTH = 8
) (
  input logic                    clk,
  input logic                    rst_n,
  input logic [31:0]             cfg_port_mask,
  input logic [`BW_NRD-1:0]      s_rd_valid,
  input logic [`BW_NRD-1:0]      s_rd_ready,
  input logic [`BW_NWR-1:0]      s_wr_valid,
  input logic [`BW_NWR-1:0]      s_wr_ready,
  input logic [`BW_NWR-1:0]      s_wd_valid,
  input logic [`BW_NWR-1:0]      s_wd_ready,
  input logic                    m_ar0_valid,
  input logic [`BW_ADDR_W-1:0]   m_ar0_addr,
  input logic                    m_ar1_valid,
  input logic [`BW_ADDR_W-1:0]   m_ar1_addr,
  input logic                    m_aw0_valid,
  input logic                    m_aw0_ready,
  input logic [`BW_ADDR_W-1:0]   m_aw0_addr,
  input logic [`BW_WRLEN_W-1:0]  m_aw0_len,
  input logic                    m_aw1_valid,
  input logic                    m_aw1_ready,
  input logic [`BW_ADDR_W-1:0]   m_aw1_addr,
  input logic [`BW_WRLEN_W-1:0]  m_aw1_len,
  input logic                    m_w0_valid,
  input logic                    m_w0_ready,
  input logic                    m_w0_last,
  input logic                    m_w1_valid,
  input logic                    m_w1_ready,
  input logic                    m_w1_last,
  input logic [`BW_NCTX-1:0]     idle,
  input logic [`BW_NCTX-1:0]     busy0,
  input logic [`BW_NCTX-1:0]     busy1,
  input logic [`BW_NCTX-1:0]     ctx_kill,
  input logic [`BW_NCTX*6-1:0]   cfg_rd_rate,
  input logic                    m_ar0_ready,
  input logic [`BW_CTX_W-1:0]    m_ar0_ctx,
  input logic [`BW_REQ_W-1:0]    m_ar0_req,
  input logic                    m_ar0_two,
  input logic                    m_ar1_ready,
  input logic [`BW_CTX_W-1:0]    m_ar1_ctx,
  input logic [`BW_REQ_W-1:0]    m_ar1_req,
  input logic                    m_ar1_two,
  input logic                    s_resv_valid,
  input logic [`BW_CTX_W-1:0]    s_resv_ctx,
  input logic [`BW_CHARGE_W-1:0] s_resv_beats,
  input logic                    s_refund_valid,
  input logic [`BW_CTX_W-1:0]    s_refund_ctx,
  input logic [`BW_CHARGE_W-1:0] s_refund_left
);

  int failures = 0;

  // Edge and gather beats of a read-limited context must stay within its reservations. The
  // checker keeps its own count: reservations add, refunds cut to what stays in flight, and
  // every reserved-lane beat issued takes one.
  int reserved [`BW_NCTX];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < `BW_NCTX; c++) reserved[c] <= 0;
    end else begin
      for (int c = 0; c < `BW_NCTX; c++) begin
        int amount;
        amount = reserved[c];
        if (s_refund_valid && (int'(s_refund_ctx) == c) && (int'(s_refund_left) < amount)) begin
          amount = int'(s_refund_left);
        end
        if (s_resv_valid && (int'(s_resv_ctx) == c)) amount += int'(s_resv_beats);
        if (m_ar0_valid && m_ar0_ready && (int'(m_ar0_ctx) == c) &&
            ((m_ar0_req == `BW_RD_EDGE) || (m_ar0_req == `BW_RD_GATHER))) begin
          amount -= m_ar0_two ? 2 : 1;
        end
        if (m_ar1_valid && m_ar1_ready && (int'(m_ar1_ctx) == c) &&
            ((m_ar1_req == `BW_RD_EDGE) || (m_ar1_req == `BW_RD_GATHER))) begin
          amount -= m_ar1_two ? 2 : 1;
        end
        if ((amount < 0) && (cfg_rd_rate[c*6+:6] != 6'd0) && !ctx_kill[c]) begin
          failures++;
          $error("bw_marb: context %0d read %0d edge or gather beats beyond its reservations",
                 c, -amount);
        end
        reserved[c] <= (ctx_kill[c] || (cfg_rd_rate[c*6+:6] == 6'd0) || (amount < 0)) ? 0 : amount;
      end
    end
  end

  // Ports are checked only while the mask has not changed, because queued requests keep their port
  logic mask_moved;
  logic [31:0] mask_seen;

  // Beats per burst in the order each port issued them
  logic [4:0] len_q [2][ORDER_DEPTH * 2];
  int         len_wp [2];
  int         len_rp [2];
  int         beats  [2];
  logic       w_fire [2];
  logic       w_last [2];
  logic       aw_fire [2];
  logic [4:0] aw_beats [2];

  assign w_fire[0]   = m_w0_valid && m_w0_ready;
  assign w_fire[1]   = m_w1_valid && m_w1_ready;
  assign w_last[0]   = m_w0_last;
  assign w_last[1]   = m_w1_last;
  assign aw_fire[0]  = m_aw0_valid && m_aw0_ready;
  assign aw_fire[1]  = m_aw1_valid && m_aw1_ready;
  assign aw_beats[0] = m_aw0_len + 5'd1;
  assign aw_beats[1] = m_aw1_len + 5'd1;

  logic [1:0] last_ok;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      last_ok[p] = 1'b1;
      if (w_fire[p]) begin
        if (len_wp[p] == len_rp[p]) last_ok[p] = 1'b1;
        else last_ok[p] = (w_last[p] == (beats[p] + 1 == len_q[p][len_rp[p] % (ORDER_DEPTH * 2)]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_moved <= 1'b0;
      mask_seen  <= cfg_port_mask;
      for (int p = 0; p < 2; p++) begin
        len_wp[p] <= 0;
        len_rp[p] <= 0;
        beats[p]  <= 0;
      end
    end else begin
      if (cfg_port_mask != mask_seen) mask_moved <= 1'b1;
      for (int p = 0; p < 2; p++) begin
        if (aw_fire[p]) begin
          len_q[p][len_wp[p] % (ORDER_DEPTH * 2)] <= aw_beats[p];
          len_wp[p] <= len_wp[p] + 1;
        end
        if (w_fire[p]) begin
          if (w_last[p]) begin
            beats[p]  <= 0;
            len_rp[p] <= len_rp[p] + 1;
          end else begin
            beats[p] <= beats[p] + 1;
          end
        end
      end
    end
  end

  quiet_in_reset: assert property (@(posedge clk)
    !rst_n |-> s_rd_ready == '0 && s_wr_ready == '0 && !m_w0_valid && !m_w1_valid)
  else begin
    failures++;
    $error("bw_marb: transfer possible in reset");
  end

  port_select: assert property (@(posedge clk) disable iff (!rst_n || mask_moved)
    (m_ar0_valid |-> !(^(m_ar0_addr[38:7] & cfg_port_mask))) and
    (m_ar1_valid |-> (^(m_ar1_addr[38:7] & cfg_port_mask))) and
    (m_aw0_valid |-> !(^(m_aw0_addr[38:7] & cfg_port_mask))) and
    (m_aw1_valid |-> (^(m_aw1_addr[38:7] & cfg_port_mask))))
  else begin
    failures++;
    $error("bw_marb: request on the wrong port");
  end

  one_burst_accepted: assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(s_wr_ready))
  else begin
    failures++;
    $error("bw_marb: two bursts accepted in one cycle");
  end

  data_follows_burst: assert property (@(posedge clk) disable iff (!rst_n)
    last_ok == 2'b11)
  else begin
    failures++;
    $error("bw_marb: wlast does not end the burst issued on its port");
  end

  idle_when_empty: assert property (@(posedge clk) disable iff (!rst_n)
    ##1 (idle & $past(busy0 | busy1)) == '0)
  else begin
    failures++;
    $error("bw_marb: idle with a request queued");
  end

endmodule

bind bw_marb_port bw_marb_port_checker #(
  .ENTRIES    (ENTRIES),
  .WR_ENTRIES (WR_ENTRIES),
  .SEL_W      (SEL_W)
) u_port_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .ctx_kill   (ctx_kill),
  .rd_held    (rd_held),
  .cfg_aging  (aging_next),
  .waive_next (waive_next),
  .m_ar_valid (m_ar_valid),
  .m_ar_ready (m_ar_ready),
  .m_ar_addr  (m_ar_addr),
  .m_ar_ctx   (m_ar_ctx),
  .m_ar_req   (m_ar_req),
  .m_ar_tag   (m_ar_tag),
  .m_aw_valid (m_aw_valid),
  .m_aw_ready (m_aw_ready),
  .m_aw_addr  (m_aw_addr),
  .m_aw_ctx   (m_aw_ctx),
  .m_aw_len   (m_aw_len),
  .ctx_busy   (ctx_busy),
  .lock       (lock_reg),
  .batch_live (batch_live),
  .rd_cand    (rd_cand),
  .rd_aged    (rd_aged),
  .wr_aged    (wr_aged),
  .ent_valid  (ent_valid_reg),
  .ent_batch  (ent_batch_reg),
  .sel_index  (sel_index),
  .ent_bank   (ent_bank_reg),
  .ent_ctx    (ent_ctx_reg),
  .ent_age    (ent_age_reg),
  .rd_ok      (rd_ok),
  .wr_member  (wr_member),
  .bank_last  (bank_last_reg),
  .lane_class (LANE_CLASS)
);

bind bw_marb bw_marb_checker #(
  .ORDER_DEPTH (ORDER_DEPTH)
) u_marb_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .cfg_port_mask (port_mask_reg),
  .s_rd_valid    (s_rd_valid),
  .s_rd_ready    (s_rd_ready),
  .s_wr_valid    (s_wr_valid),
  .s_wr_ready    (s_wr_ready),
  .s_wd_valid    (s_wd_valid),
  .s_wd_ready    (s_wd_ready),
  .m_ar0_valid   (m_ar0_valid),
  .m_ar0_addr    (m_ar0_addr),
  .m_ar1_valid   (m_ar1_valid),
  .m_ar1_addr    (m_ar1_addr),
  .m_aw0_valid   (m_aw0_valid),
  .m_aw0_ready   (m_aw0_ready),
  .m_aw0_addr    (m_aw0_addr),
  .m_aw0_len     (m_aw0_len),
  .m_aw1_valid   (m_aw1_valid),
  .m_aw1_ready   (m_aw1_ready),
  .m_aw1_addr    (m_aw1_addr),
  .m_aw1_len     (m_aw1_len),
  .m_w0_valid    (m_w0_valid),
  .m_w0_ready    (m_w0_ready),
  .m_w0_last     (m_w0_last),
  .m_w1_valid    (m_w1_valid),
  .m_w1_ready    (m_w1_ready),
  .m_w1_last     (m_w1_last),
  .idle          (idle),
  .busy0         (busy0),
  .busy1         (busy1),
  .ctx_kill      (kill_reg),
  .cfg_rd_rate   (rd_rate_reg),
  .m_ar0_ready   (m_ar0_ready),
  .m_ar0_ctx     (m_ar0_ctx),
  .m_ar0_req     (m_ar0_req),
  .m_ar0_two     (m_ar0_two),
  .m_ar1_ready   (m_ar1_ready),
  .m_ar1_ctx     (m_ar1_ctx),
  .m_ar1_req     (m_ar1_req),
  .m_ar1_two     (m_ar1_two),
  .s_resv_valid  (s_resv_valid),
  .s_resv_ctx    (s_resv_ctx),
  .s_resv_beats  (s_resv_beats),
  .s_refund_valid(s_refund_valid),
  .s_refund_ctx  (s_refund_ctx),
  .s_refund_left (s_refund_left)
);
