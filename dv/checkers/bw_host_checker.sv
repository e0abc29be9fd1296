// Host register block checkers
`include "bw_defs.vh"

module bw_host_checker (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              s_axil_awready,
    input logic                              s_axil_wready,
    input logic                              s_axil_arready,
    input logic                              s_axil_bvalid,
    input logic                              s_axil_bready,
    input logic [1:0]                        s_axil_bresp,
    input logic                              s_axil_rvalid,
    input logic                              s_axil_rready,
    input logic [`BW_AXIL_DATA_W-1:0]        s_axil_rdata,
    input logic [`BW_NCTX-1:0]               irq,
    input logic [`BW_NCTX-1:0]               pending,
    input logic [`BW_NCTX-1:0]               quiet,
    input logic [`BW_NCTX-1:0]               cfg_open,
    input logic [`BW_NCTX-1:0]               ctx_kill,
    input logic [`BW_NCTX*`BW_RING_W-1:0]    cfg_ring_size,
    input logic                              db_valid,
    input logic [`BW_CTX_W-1:0]              db_ctx,
    input logic [`BW_RING_W-1:0]             db_tail,
    input logic [4:0]                        fault_valid,
    input logic [5*`BW_CTX_W-1:0]            fault_ctx,
    input logic [`BW_NCTX-1:0]               fault_held,
    input logic [`BW_NCTX-1:0]               fault_held_state,
    input logic [`BW_NCTX-1:0]               record_stop,
    input logic [`BW_NCTX-1:0]               cq_room,
    input logic                              m_wr_valid,
    input logic                              m_wr_ready,
    input logic [`BW_CTX_W-1:0]              m_wr_ctx,
    input logic [`BW_OFF_W-1:0]              m_wr_offset,
    input logic [`BW_TAG_W-1:0]              m_wr_tag,
    input logic                              m_wd_valid,
    input logic                              m_wd_ready,
    input logic [`BW_DATA_W-1:0]             m_wd_data,
    input logic                              s_wb0_valid,
    input logic [`BW_CTX_W-1:0]              s_wb0_ctx,
    input logic [`BW_TAG_W-1:0]              s_wb0_tag,
    input logic                              s_wb1_valid,
    input logic [`BW_CTX_W-1:0]              s_wb1_ctx,
    input logic [`BW_TAG_W-1:0]              s_wb1_tag
);

  localparam NCTX  = `BW_NCTX;
  localparam CTX_W = `BW_CTX_W;

  int failures = 0;

  // Remember outputs shown and not taken, with explicit registers so the checks do not depend
  // on when the simulator samples inputs driven by the testbench
  logic                                     b_waiting = 1'b0;
  logic                                     r_waiting = 1'b0;
  logic                                     wr_waiting = 1'b0;
  logic                                     wd_waiting = 1'b0;
  logic [1:0]                               bresp_past;
  logic [`BW_AXIL_DATA_W-1:0]               rdata_past;
  logic [CTX_W+`BW_OFF_W+`BW_TAG_W-1:0]     request_past;
  logic [`BW_DATA_W-1:0]                    data_past;

  always @(posedge clk) begin
    b_waiting    <= rst_n && s_axil_bvalid && !s_axil_bready;
    r_waiting    <= rst_n && s_axil_rvalid && !s_axil_rready;
    wr_waiting   <= rst_n && m_wr_valid && !m_wr_ready;
    wd_waiting   <= rst_n && m_wd_valid && !m_wd_ready;
    bresp_past   <= s_axil_bresp;
    rdata_past   <= s_axil_rdata;
    request_past <= {m_wr_ctx, m_wr_offset, m_wr_tag};
    data_past    <= m_wd_data;
  end

  // Reset
  reset_quiet: assert property (@(posedge clk)
    !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
               !s_axil_rvalid && !m_wr_valid && !m_wd_valid)
  else begin
    failures++;
    $error("bw_host: handshake output high in reset");
  end

  // Register port handshakes
  b_held: assert property (@(posedge clk) disable iff (!rst_n)
    b_waiting |-> s_axil_bvalid && s_axil_bresp == bresp_past)
  else begin
    failures++;
    $error("bw_host: write response changed before it was taken");
  end

  r_held: assert property (@(posedge clk) disable iff (!rst_n)
    r_waiting |-> s_axil_rvalid && s_axil_rdata == rdata_past)
  else begin
    failures++;
    $error("bw_host: read data changed before it was taken");
  end

  // Completion record lane
  record_request_held: assert property (@(posedge clk) disable iff (!rst_n)
    wr_waiting |-> m_wr_valid && {m_wr_ctx, m_wr_offset, m_wr_tag} == request_past)
  else begin
    failures++;
    $error("bw_host: record request changed before it was taken");
  end

  record_data_held: assert property (@(posedge clk) disable iff (!rst_n)
    wd_waiting |-> m_wd_valid && m_wd_data == data_past)
  else begin
    failures++;
    $error("bw_host: record data changed before it was taken");
  end

  record_tag_is_context: assert property (@(posedge clk) disable iff (!rst_n)
    m_wr_valid |-> m_wr_tag == {{(`BW_TAG_W-CTX_W){1'b0}}, m_wr_ctx})
  else begin
    failures++;
    $error("bw_host: record tag %0h for context %0d", m_wr_tag, m_wr_ctx);
  end

  ack_context_agrees: assert property (@(posedge clk) disable iff (!rst_n)
    (!s_wb0_valid || s_wb0_ctx == s_wb0_tag[CTX_W-1:0]) &&
    (!s_wb1_valid || s_wb1_ctx == s_wb1_tag[CTX_W-1:0]))
  else begin
    failures++;
    $error("bw_host: acknowledgement context differs from its tag");
  end

  // Doorbells
  doorbell_in_ring: assert property (@(posedge clk) disable iff (!rst_n)
    db_valid |-> db_tail < cfg_ring_size[db_ctx*`BW_RING_W +: `BW_RING_W])
  else begin
    failures++;
    $error("bw_host: doorbell tail %0d at or past the ring size", db_tail);
  end

  genvar c;
  genvar port;
  generate
    for (c = 0; c < NCTX; c = c + 1) begin : g_ctx
      // Kill and open
      kill_until_open: assert property (@(posedge clk) disable iff (!rst_n)
        ##1 $fell(ctx_kill[c]) |-> $rose(cfg_open[c]))
      else begin
        failures++;
        $error("bw_host: kill of context %0d fell without a reopen", c);
      end

      open_live: assert property (@(posedge clk) disable iff (!rst_n)
        ##1 $rose(cfg_open[c]) |-> !ctx_kill[c])
      else begin
        failures++;
        $error("bw_host: context %0d opened while killed", c);
      end

      quiet_when_killed: assert property (@(posedge clk) disable iff (!rst_n)
        quiet[c] && cfg_open[c] |-> ctx_kill[c])
      else begin
        failures++;
        $error("bw_host: open context %0d reported quiesced without a kill", c);
      end

      irq_from_pending: assert property (@(posedge clk) disable iff (!rst_n)
        irq[c] |-> pending[c])
      else begin
        failures++;
        $error("bw_host: irq %0d without PENDING", c);
      end

      // A fault of an open context kills it in the next cycle or is held
      for (port = 0; port < 5; port = port + 1) begin : g_port
        fault_kills: assert property (@(posedge clk) disable iff (!rst_n)
          fault_valid[port] && fault_ctx[port*CTX_W +: CTX_W] == c && cfg_open[c] |=>
          ctx_kill[c] || fault_held[c])
        else begin
          failures++;
          $error("bw_host: fault port %0d neither killed nor held context %0d", port, c);
        end
      end

      // A held fault leaves the context running and starts no layer, and a kill or a close drops
      // it from the hold register in the next cycle
      held_not_killed: assert property (@(posedge clk) disable iff (!rst_n)
        fault_held_state[c] && !(cfg_open[c] && !ctx_kill[c]) |=> !fault_held_state[c])
      else begin
        failures++;
        $error("bw_host: context %0d keeps a held fault after its kill or close", c);
      end

      held_due_kills: assert property (@(posedge clk) disable iff (!rst_n)
        record_stop[c] |=> ctx_kill[c] && !fault_held[c])
      else begin
        failures++;
        $error("bw_host: due fault of context %0d was not raised", c);
      end

      held_due_no_record: assert property (@(posedge clk) disable iff (!rst_n)
        record_stop[c] |=> !(m_wr_valid && !wr_waiting && m_wr_ctx == c))
      else begin
        failures++;
        $error("bw_host: record of context %0d started with its held fault due", c);
      end
    end
  endgenerate

endmodule

module bw_host_cq_checker (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`BW_NCTX-1:0]    ctx_live,
    input logic                   done_valid,
    input logic [`BW_CTX_W-1:0]   done_ctx,
    input logic [`BW_NCTX-1:0]    queue_ready,
    input logic [`BW_NCTX-1:0]    outstanding,
    input logic                   s_wb0_valid,
    input logic [`BW_TAG_W-1:0]   s_wb0_tag,
    input logic                   s_wb1_valid,
    input logic [`BW_TAG_W-1:0]   s_wb1_tag
);

  localparam CTX_W = `BW_CTX_W;

  int failures = 0;

  // Completions
  queue_has_room: assert property (@(posedge clk) disable iff (!rst_n)
    done_valid && ctx_live[done_ctx] |-> queue_ready[done_ctx])
  else begin
    failures++;
    $error("bw_host: completion of context %0d lost to a full queue", done_ctx);
  end

  // Acknowledgements name a context with a record in flight
  ack0_expected: assert property (@(posedge clk) disable iff (!rst_n)
    s_wb0_valid |-> outstanding[s_wb0_tag[CTX_W-1:0]])
  else begin
    failures++;
    $error("bw_host: acknowledgement on port 0 with tag %0h and no record in flight", s_wb0_tag);
  end

  ack1_expected: assert property (@(posedge clk) disable iff (!rst_n)
    s_wb1_valid |-> outstanding[s_wb1_tag[CTX_W-1:0]])
  else begin
    failures++;
    $error("bw_host: acknowledgement on port 1 with tag %0h and no record in flight", s_wb1_tag);
  end

  one_ack_per_context: assert property (@(posedge clk) disable iff (!rst_n)
    s_wb0_valid && s_wb1_valid |-> s_wb0_tag[CTX_W-1:0] != s_wb1_tag[CTX_W-1:0])
  else begin
    failures++;
    $error("bw_host: two acknowledgements for one context in one cycle");
  end

endmodule

bind bw_host bw_host_checker u_host_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .s_axil_awready (s_axil_awready),
  .s_axil_wready  (s_axil_wready),
  .s_axil_arready (s_axil_arready),
  .s_axil_bvalid  (s_axil_bvalid),
  .s_axil_bready  (s_axil_bready),
  .s_axil_bresp   (s_axil_bresp),
  .s_axil_rvalid  (s_axil_rvalid),
  .s_axil_rready  (s_axil_rready),
  .s_axil_rdata   (s_axil_rdata),
  .irq            (irq),
  .pending        (pending),
  .quiet          (quiet),
  .cfg_open       (cfg_open),
  .ctx_kill       (ctx_kill),
  .cfg_ring_size  (cfg_ring_size),
  .db_valid       (db_valid),
  .db_ctx         (db_ctx),
  .db_tail        (db_tail),
  .fault_valid    ({rob1_fault_valid, rob0_fault_valid, mpu_fault_valid, edge_fault_valid,
                    cmd_fault_valid}),
  .fault_ctx      ({rob1_fault_ctx, rob0_fault_ctx, mpu_fault_ctx, edge_fault_ctx,
                    cmd_fault_ctx}),
  .fault_held     (fault_held),
  .fault_held_state (fault_held_state),
  .record_stop    (record_stop),
  .cq_room        (cq_room),
  .m_wr_valid     (m_wr_valid),
  .m_wr_ready     (m_wr_ready),
  .m_wr_ctx       (m_wr_ctx),
  .m_wr_offset    (m_wr_offset),
  .m_wr_tag       (m_wr_tag),
  .m_wd_valid     (m_wd_valid),
  .m_wd_ready     (m_wd_ready),
  .m_wd_data      (m_wd_data),
  .s_wb0_valid    (s_wb0_valid),
  .s_wb0_ctx      (s_wb0_ctx),
  .s_wb0_tag      (s_wb0_tag),
  .s_wb1_valid    (s_wb1_valid),
  .s_wb1_ctx      (s_wb1_ctx),
  .s_wb1_tag      (s_wb1_tag)
);

bind bw_host_cq bw_host_cq_checker u_cq_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .ctx_live    (ctx_live),
  .done_valid  (done_valid),
  .done_ctx    (done_ctx),
  .queue_ready (queue_ready),
  .outstanding (outstanding_reg),
  .s_wb0_valid (s_wb0_valid),
  .s_wb0_tag   (s_wb0_tag),
  .s_wb1_valid (s_wb1_valid),
  .s_wb1_tag   (s_wb1_tag)
);
