// Command unit checker
`include "bw_defs.vh"
`include "bw_cmd_wu.vh"

module bw_cmd_checker (
    input logic                  clk,
    input logic                  rst_n,
    input logic [  `BW_NCTX-1:0] ctx_kill,
    input logic [  `BW_NCTX-1:0] cfg_open,
    input logic [`BW_NCTX*8-1:0] cfg_weight,
    input logic [          15:0] cfg_quantum,

    input logic                 m_ring_rd_valid,
    input logic                 m_ring_rd_ready,
    input logic [`BW_CTX_W-1:0] m_ring_rd_ctx,
    input logic [`BW_OFF_W-1:0] m_ring_rd_offset,
    input logic                 m_plan_rd_valid,
    input logic                 m_plan_rd_ready,
    input logic [`BW_CTX_W-1:0] m_plan_rd_ctx,
    input logic [`BW_OFF_W-1:0] m_plan_rd_offset,
    input logic                 m_plan_rd_two,

    input logic                 m_wu_valid,
    input logic                 m_wu_ready,
    input logic [`BW_WUI_W-1:0] m_wu_info,
    input logic [          1:0] half_free,
    input logic                 m_ivopen_valid,
    input logic                 m_ivopen_half,

    input logic                   fault_valid,
    input logic [`BW_FAULT_W-1:0] fault_code,

    // Scheduler internals
    input logic                           out_load,
    input logic [          `BW_CTX_W-1:0] turn_ctx,
    input logic [           `BW_NCTX-1:0] q_valid,
    input logic [`BW_NCTX*`BW_CMDQ_W-1:0] q_data,
    input logic [           `BW_NCTX-1:0] wr_debt,
    input logic [         `BW_NCTX*6-1:0] cfg_rd_rate,
    input logic [         `BW_NCTX*6-1:0] cfg_wr_rate,
    input logic [        `BW_NCTX*16-1:0] cfg_rd_depth,
    input logic [        `BW_NCTX*20-1:0] rd_avail,
    input logic                           m_resv_valid,
    input logic [          `BW_CTX_W-1:0] m_resv_ctx,
    input logic [       `BW_CHARGE_W-1:0] m_resv_beats,
    input logic [           `BW_NCTX-1:0] layer_out,
    input logic                           s_retire_valid,
    input logic [          `BW_CTX_W-1:0] s_retire_ctx,
    input logic                           s_retire_bound,
    input logic [       `BW_CHARGE_W-1:0] s_retire_est,
    input logic [       `BW_CHARGE_W-1:0] s_retire_cycles,
    input logic [       `BW_CHARGE_W-1:0] s_retire_charge,
    input logic [          `BW_CTX_W-1:0] s_progress_ctx,
    input logic [       `BW_CHARGE_W-1:0] s_progress_done,
    input logic                           rows_valid,
    input logic [          `BW_CTX_W-1:0] rows_ctx,
    input logic [       `BW_CHARGE_W-1:0] rows_half,
    input logic                           done_valid,
    input logic [          `BW_CTX_W-1:0] done_ctx,
    input logic [           `BW_NCTX-1:0] sched_eligible
);

  localparam int NCTX = `BW_NCTX;

  int                   failures = 0;

  logic [`BW_CTX_W-1:0] wu_ctx;
  logic [         10:0] wu_num_vertex;
  logic [         23:0] wu_first_vertex;
  logic [         23:0] wu_end_vertex;
  logic [         23:0] wu_iv_base;
  assign wu_ctx          = m_wu_info[`BW_WUI_CTX];
  assign wu_num_vertex   = m_wu_info[`BW_WUI_NUM_VERTEX];
  assign wu_first_vertex = m_wu_info[`BW_WUI_FIRST_VERTEX];
  assign wu_end_vertex   = m_wu_info[`BW_WUI_END_VERTEX];
  assign wu_iv_base      = m_wu_info[`BW_WUI_IV_BASE];

  logic [NCTX-1:0] clear;
  assign clear = ctx_kill | ~cfg_open;

  // Handshakes
  wu_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_wu_valid && !m_wu_ready && !clear[wu_ctx] |=> m_wu_valid && $stable(
      m_wu_info
  ))
  else begin
    failures++;
    $error("bw_cmd: work unit changed or withdrawn before it was taken");
  end

  ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_ring_rd_valid && !m_ring_rd_ready |=>
            m_ring_rd_valid && $stable(
      m_ring_rd_offset
  ) && $stable(
      m_ring_rd_ctx
  ))
  else begin
    failures++;
    $error("bw_cmd: descriptor read changed before it was taken");
  end

  plan_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_plan_rd_valid && !m_plan_rd_ready |=>
            m_plan_rd_valid && $stable(
      m_plan_rd_offset
  ) && $stable(
      m_plan_rd_two
  ) && $stable(
      m_plan_rd_ctx
  ))
  else begin
    failures++;
    $error("bw_cmd: colptr read changed before it was taken");
  end

  // Read alignment
  ring_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_ring_rd_valid |-> m_ring_rd_offset[5:0] == 6'd0)
  else begin
    failures++;
    $error("bw_cmd: descriptor read at %h is not 64-byte aligned", m_ring_rd_offset);
  end

  plan_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_plan_rd_valid |-> (m_plan_rd_offset[5:0] == 6'd0) &&
                            (!m_plan_rd_two || (m_plan_rd_offset[6] == 1'b0)))
  else begin
    failures++;
    $error("bw_cmd: colptr read at %h crosses a 128-byte boundary", m_plan_rd_offset);
  end

  // Interval opening
  ivopen_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_ivopen_valid |-> m_wu_valid && m_wu_ready && m_wu_info[`BW_WUI_IV_FIRST])
  else begin
    failures++;
    $error("bw_cmd: interval opened without its first work unit");
  end

  ivopen_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) m_ivopen_valid |-> half_free[m_ivopen_half])
  else begin
    failures++;
    $error("bw_cmd: interval opened on busy half %0d", m_ivopen_half);
  end

  // Track each half from its opening until half_free shows it released. The pipe may take
  // three cycles to show a half taken, so a half still free four cycles on counts as released.
  logic [           1:0] half_held;
  logic [`BW_CTX_W-1:0] half_ctx  [2];
  logic [           2:0] half_age  [2];
  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      if (!rst_n) begin
        half_held[h] <= 1'b0;
        half_age[h]  <= '0;
      end else if (m_ivopen_valid && (m_ivopen_half == h[0])) begin
        half_held[h] <= 1'b1;
        half_ctx[h]  <= wu_ctx;
        half_age[h]  <= '0;
      end else if (half_held[h]) begin
        if (half_age[h] != 3'd7) half_age[h] <= half_age[h] + 3'd1;
        if ((half_free[h] && (half_age[h] >= 3'd3)) || clear[half_ctx[h]]) half_held[h] <= 1'b0;
      end
    end
  end

  // Note whether each half's interval has rows, from the end vertex of its latest work unit
  logic [1:0] half_rows;
  logic       wu_half;
  logic       wu_rows;
  assign wu_half = m_wu_info[`BW_WUI_HALF];
  assign wu_rows = (wu_end_vertex != wu_iv_base);
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_rows <= 2'b00;
    end else if (m_wu_valid && m_wu_ready) begin
      half_rows[wu_half] <= wu_rows;
    end
  end

  ivopen_limited_one_half :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_ivopen_valid &&
        ((cfg_wr_rate[wu_ctx*6+:6] != 6'd0) || (cfg_rd_rate[wu_ctx*6+:6] != 6'd0)) |->
        !(half_held[!m_ivopen_half] && (half_ctx[!m_ivopen_half] == wu_ctx) &&
          half_rows[!m_ivopen_half]))
  else begin
    failures++;
    $error("bw_cmd: rate-limited context %0d opened half %0d while it holds the other with rows",
           wu_ctx, m_ivopen_half);
  end

  ivopen_all_firsts :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_wu_valid && m_wu_ready && m_wu_info[`BW_WUI_IV_FIRST] && !clear[wu_ctx] |-> m_ivopen_valid)
  else begin
    failures++;
    $error("bw_cmd: first work unit of an interval without its opening");
  end

  // Work-unit shape
  wu_vertices :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_wu_valid |-> (wu_num_vertex >= 11'd1) && (wu_num_vertex <= 11'd1024))
  else begin
    failures++;
    $error("bw_cmd: work unit with %0d vertices", wu_num_vertex);
  end

  wu_in_interval :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_wu_valid |-> (wu_first_vertex >= wu_iv_base) &&
                       (wu_end_vertex - wu_iv_base <= 24'd1024))
  else begin
    failures++;
    $error("bw_cmd: work unit %0d..%0d outside interval at %0d", wu_first_vertex, wu_end_vertex,
           wu_iv_base);
  end

  hub_single :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_wu_valid && m_wu_info[`BW_WUI_HUB] |-> wu_num_vertex == 11'd1)
  else begin
    failures++;
    $error("bw_cmd: hub piece with %0d vertices", wu_num_vertex);
  end

  last_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_wu_valid && m_wu_info[`BW_WUI_LAYER_LAST] |-> m_wu_info[`BW_WUI_IV_CLOSE])
  else begin
    failures++;
    $error("bw_cmd: layer ends inside an open interval");
  end

  fault_coded :
  assert property (@(posedge clk) disable iff (!rst_n) fault_valid |-> fault_code != `BW_FAULT_NONE)
  else begin
    failures++;
    $error("bw_cmd: fault reported without a code");
  end

  // Layer barrier and hub pieces, tracked per context
  logic [NCTX-1:0] outstanding;
  logic [NCTX-1:0] seen;
  logic [     7:0] last_seq    [NCTX];
  logic [NCTX-1:0] hub_open;
  logic [    23:0] hub_vertex  [NCTX];
  logic            wu_take;
  logic [     7:0] wu_seq;
  assign wu_take = m_wu_valid && m_wu_ready;
  assign wu_seq  = m_wu_info[`BW_WUI_LAYER_SEQ];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      seen        <= '0;
      hub_open    <= '0;
    end else begin
      if (wu_take) begin
        seen[wu_ctx]       <= 1'b1;
        last_seq[wu_ctx]   <= wu_seq;
        hub_open[wu_ctx]   <= m_wu_info[`BW_WUI_HUB] && !m_wu_info[`BW_WUI_HUB_LAST];
        hub_vertex[wu_ctx] <= wu_first_vertex;
        if (m_wu_info[`BW_WUI_LAYER_LAST]) begin
          outstanding[wu_ctx] <= 1'b1;
        end
      end
      if (done_valid) begin
        outstanding[done_ctx] <= 1'b0;
      end
      for (int c = 0; c < NCTX; c++) begin
        if (clear[c]) begin
          outstanding[c] <= 1'b0;
          seen[c]        <= 1'b0;
          hub_open[c]    <= 1'b0;
        end
      end
    end
  end

  layer_barrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      wu_take && !clear[wu_ctx] && seen[wu_ctx] && (wu_seq != last_seq[wu_ctx]) |->
      !outstanding[wu_ctx])
  else begin
    failures++;
    $error("bw_cmd: context %0d started layer %0d before the previous layer completed", wu_ctx,
           wu_seq);
  end

  hub_pieces_follow :
  assert property (@(posedge clk) disable iff (!rst_n)
      wu_take && !clear[wu_ctx] && hub_open[wu_ctx] |->
      m_wu_info[`BW_WUI_HUB] && !m_wu_info[`BW_WUI_HUB_FIRST] &&
      (wu_first_vertex == hub_vertex[wu_ctx]) && (wu_seq == last_seq[wu_ctx]))
  else begin
    failures++;
    $error("bw_cmd: context %0d broke off hub %0d", wu_ctx, hub_vertex[wu_ctx]);
  end

  // Intervals never interleave: after a work unit without IV_CLOSE the next is of the same context
  logic                 iv_open;
  logic [`BW_CTX_W-1:0] iv_ctx;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iv_open <= 1'b0;
    end else begin
      if (m_wu_valid && m_wu_ready) begin
        iv_open <= !m_wu_info[`BW_WUI_IV_CLOSE];
        iv_ctx  <= wu_ctx;
      end
      if (iv_open && clear[iv_ctx]) begin
        iv_open <= 1'b0;
      end
    end
  end

  interval_continues :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_wu_valid && m_wu_ready && iv_open && !clear[iv_ctx] |->
            (wu_ctx == iv_ctx) && !m_wu_info[`BW_WUI_IV_FIRST])
  else begin
    failures++;
    $error("bw_cmd: context %0d dispatched into the open interval of context %0d", wu_ctx, iv_ctx);
  end

  // Wait bound: charge others dispatch while a backlogged context waits
  logic [          31:0] charge_max;
  logic [          31:0] credit_sum;
  logic                  corrected;
  logic                  bound_applies;
  logic [          31:0] others        [NCTX];
  logic [      NCTX-1:0] backlogged;
  logic [          31:0] load_charge;

  logic [`BW_CMDQ_W-1:0] head          [NCTX];
  for (genvar h = 0; h < NCTX; h++) begin : g_head
    assign head[h] = q_data[h*`BW_CMDQ_W+:`BW_CMDQ_W];
  end
  assign load_charge = 32'(head[turn_ctx][`BW_CMDQ_CHARGE]);

  // Contexts with a read rate
  logic [NCTX-1:0] limited;
  for (genvar c = 0; c < NCTX; c++) begin : g_limited
    assign limited[c] = (cfg_rd_rate[c*6+:6] != 6'd0);
  end

  localparam int LOOKAHEAD = 4096;

  // Aggregation estimate of a work unit
  logic [31:0] wu_agg_est;
  assign wu_agg_est   = 32'(m_wu_info[`BW_WUI_AGG_EST]);

  // Mark each half whose latest unit's combination estimate set a charge of LOOKAHEAD or more
  logic [1:0] half_long;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_long <= 2'b00;
    end else if (m_wu_valid && m_wu_ready) begin
      half_long[wu_half] <= !m_wu_info[`BW_WUI_AGG_BOUND] && (32'(m_wu_info[`BW_WUI_CHARGE]) >= LOOKAHEAD);
    end
  end

  // A work unit's aggregation estimate stays within LOOKAHEAD
  wu_agg_within_lookahead :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_wu_valid |-> (wu_agg_est <= LOOKAHEAD))
  else begin
    failures++;
    $error("bw_cmd: context %0d work unit with %0d cycles of aggregation estimate", wu_ctx,
           wu_agg_est);
  end

  // A context holding an interval of long combination opens no second half, alone or not
  ivopen_long_one_half :
  assert property (@(posedge clk) disable iff (!rst_n)
        m_ivopen_valid |->
        !(half_held[!m_ivopen_half] && (half_ctx[!m_ivopen_half] == wu_ctx) &&
          half_rows[!m_ivopen_half] && half_long[!m_ivopen_half]))
  else begin
    failures++;
    $error("bw_cmd: context %0d opened half %0d while the other holds its interval of long combination",
           wu_ctx, m_ivopen_half);
  end

  // Charge in flight per context, from load to retire
  logic [    31:0] flight      [NCTX];
  logic [    31:0] flight_units[NCTX];
  logic [    31:0] owed        [NCTX];
  logic [    31:0] owed_seen   [NCTX];
  logic [    31:0] est_max;
  logic [NCTX-1:0] flight_held;
  logic [    31:0] load_est;
  logic [`BW_CTX_W-1:0] progress_ctx_seen;
  logic [    31:0] progress_seen;
  assign load_est = 32'(head[turn_ctx][`BW_CMDQ_CHARGE]);

  // Halves of the aggregation estimates of the units whose row pass has finished: added by a
  // report while the context has work in flight, taken out by a retire, and gone with the last
  // unit in flight
  logic [31:0] halves[NCTX];
  always_ff @(posedge clk) begin
    for (int c = 0; c < NCTX; c++) begin
      logic [31:0] amount;
      logic [31:0] count;
      amount = halves[c];
      count  = flight_units[c];
      if (s_retire_valid && (int'(s_retire_ctx) == c) && !clear[c]) begin
        count--;
        amount = (amount > 32'(s_retire_est >> 1)) ? amount - 32'(s_retire_est >> 1) : 0;
      end
      if (rows_valid && (int'(rows_ctx) == c) && (flight_units[c] != 0)) begin
        amount += 32'(rows_half);
      end
      if (out_load && (int'(turn_ctx) == c)) begin
        count++;
      end
      halves[c] <= (!rst_n || clear[c] || (count == 0)) ? 0 : amount;
    end
  end

  // Owed time, the charge in flight less the halves and the engine's progress, which counts half
  // rounded up while halves are counted
  function automatic logic [31:0] owed_of(logic [31:0] charge, logic [31:0] half,
                                          logic [31:0] done);
    logic [31:0] done_part;
    done_part = (half != 0) ? ((done + 1) >> 1) : done;
    return (charge > half + done_part) ? charge - half - done_part : 0;
  endfunction

  // Engine time owed. The scheduler sees it two cycles late, so its hold follows owed_seen, and
  // the bound is checked on the current value.
  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      logic [31:0] credit;
      logic [31:0] done;
      done = (int'(s_progress_ctx) == c) ? 32'(s_progress_done) : 0;

      // A unit owes nothing while its retire report is driven, when progress already reads zero
      if (s_retire_valid && (int'(s_retire_ctx) == c) && !clear[c]) begin
        owed[c] = owed_of((flight[c] > 32'(s_retire_charge)) ? flight[c] - 32'(s_retire_charge) : 0,
                          (halves[c] > 32'(s_retire_est >> 1)) ? halves[c] - 32'(s_retire_est >> 1) : 0,
                          done);
      end else begin
        owed[c] = owed_of(flight[c], halves[c], done);
      end
      credit = ((cfg_weight[c*8+:8] == 8'd0) ? 32'd1 : 32'(cfg_weight[c*8+:8])) * 32'(cfg_quantum);
      flight_held[c] = (flight_units[c] >= 2) &&
                       (owed_seen[c] >= ((credit < LOOKAHEAD) ? LOOKAHEAD : credit));
    end
  end

  always_ff @(posedge clk) begin
    progress_ctx_seen <= s_progress_ctx;
    progress_seen     <= 32'(s_progress_done);
    for (int c = 0; c < NCTX; c++) begin
      logic [31:0] done;
      done = (int'(progress_ctx_seen) == c) ? progress_seen : 0;
      owed_seen[c] <= (!rst_n || clear[c]) ? 0 : owed_of(flight[c], halves[c], done);
    end
  end

  // Progress never passes what the context has in flight
  progress_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear[s_progress_ctx] && (s_progress_done != '0) |-> 32'(s_progress_done) <= flight[s_progress_ctx])
  else begin
    failures++;
    $error("bw_cmd: progress %0d for context %0d, which has %0d in flight", s_progress_done,
           s_progress_ctx, flight[s_progress_ctx]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      est_max <= 0;
      for (int c = 0; c < NCTX; c++) begin
        flight[c]       <= 0;
        flight_units[c] <= 0;
      end
    end else begin
      if (out_load && (load_est > est_max)) begin
        est_max <= load_est;
      end
      for (int c = 0; c < NCTX; c++) begin
        logic [31:0] amount;
        logic [31:0] count;
        amount = flight[c];
        count  = flight_units[c];
        if (out_load && (int'(turn_ctx) == c)) begin
          amount += load_est;
          count++;
        end
        if (s_retire_valid && (int'(s_retire_ctx) == c) && !clear[c]) begin
          if ((flight_units[c] == 0) || (32'(s_retire_charge) > flight[c])) begin
            failures++;
            $error("bw_cmd: retire of %0d cycles for context %0d, which has %0d in flight",
                   s_retire_charge, c, flight[c]);
          end
          amount -= 32'(s_retire_charge);
          count--;
        end
        flight[c]       <= clear[c] ? 0 : amount;
        flight_units[c] <= clear[c] ? 0 : count;
      end
    end
  end

  // A load may pass the in-flight limit by one work unit, two work units are always allowed, and
  // one more may close an interval
  generate
    for (genvar c = 0; c < NCTX; c++) begin : g_flight
      logic [31:0] credit;
      assign credit = ((cfg_weight[c*8 +: 8] == 8'd0) ? 32'd1 : 32'(cfg_weight[c*8 +: 8])) *
                      32'(cfg_quantum);
      owed_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          owed[c] <= ((((credit < LOOKAHEAD) ? LOOKAHEAD : credit) > est_max) ?
                      ((credit < LOOKAHEAD) ? LOOKAHEAD : credit) + 2 * est_max : 3 * est_max))
      else begin
        failures++;
        $error("bw_cmd: context %0d owes %0d cycles in %0d units, largest charge %0d", c,
               owed[c], flight_units[c], est_max);
      end
    end
  endgenerate


  always_comb begin
    credit_sum    = 0;
    bound_applies = !corrected && (charge_max != 0);
    for (int c = 0; c < NCTX; c++) begin
      logic [7:0] weight;
      weight = (cfg_weight[c*8+:8] == 8'd0) ? 8'd1 : cfg_weight[c*8+:8];
      credit_sum += weight * cfg_quantum;
      if (weight * cfg_quantum < charge_max) begin
        bound_applies = 1'b0;
      end
      backlogged[c] = q_valid[c] && !clear[c] && !limited[c] && !wr_debt[c] && !flight_held[c] &&
                            !(head[c][`BW_CMDQ_LAYER_FIRST] && layer_out[c]);
    end
    if ((limited | wr_debt) != '0) begin
      bound_applies = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charge_max <= 0;
      corrected  <= 1'b0;
      for (int c = 0; c < NCTX; c++) begin
        others[c] <= 0;
      end
    end else begin
      if (out_load && (load_charge > charge_max)) begin
        charge_max <= load_charge;
      end
      if (s_retire_valid && s_retire_bound && (s_retire_est != s_retire_cycles)) begin
        corrected <= 1'b1;
      end
      for (int c = 0; c < NCTX; c++) begin
        if (!backlogged[c] || (out_load && (int'(turn_ctx) == c))) begin
          others[c] <= 0;
        end else if (out_load) begin
          others[c] <= others[c] + load_charge;
        end
      end
    end
  end

  // A read-limited context is dispatched only when its bucket, less the reservation of the
  // previous load, holds the unit's need, or from the beats held for its open interval. The need
  // is the bound plus eight, at most the depth.

  // Beats held for the next work unit, from a read-limited load that leaves its interval open
  // (seen on the dispatch register in the next cycle) to the load that closes it
  logic signed [31:0] avail_seen;
  logic signed [31:0] avail_last;
  logic               hold_model;
  logic [`BW_CTX_W-1:0] hold_ctx;
  logic [       31:0] hold_beats;
  logic               load_seen;
  logic [`BW_CTX_W-1:0] load_ctx_seen;
  logic [       31:0] load_keep_seen;
  logic [       31:0] load_beats_seen;
  logic               load_limited_seen;
  logic               load_held_seen;
  logic               load_others_seen;
  logic               load_opens_hold;
  logic               load_short_seen;
  logic signed [31:0] load_left_seen;

  // Beats left free and held after the load. A load that leaves fewer than its keep threshold
  // keeps the interval open only while no other context is eligible, and then holds nothing.
  assign load_left_seen  = avail_last + (load_held_seen ? signed'(hold_beats) : 0) -
                           signed'(load_beats_seen);
  assign load_short_seen = load_left_seen < signed'(load_keep_seen);
  assign load_opens_hold = load_seen && load_limited_seen && !load_held_seen &&
                           !m_wu_info[`BW_WUI_IV_CLOSE] && (32'(m_resv_beats) != load_beats_seen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_model <= 1'b0;
      load_seen  <= 1'b0;
    end else begin
      load_seen <= out_load;
      avail_last <= avail_seen;
      if (out_load) begin
        load_ctx_seen     <= turn_ctx;
        load_keep_seen    <= 32'(head[turn_ctx][`BW_CMDQ_RD_KEEP]);
        load_beats_seen   <= 32'(head[turn_ctx][`BW_CMDQ_RD_BEATS]);
        load_limited_seen <= limited[turn_ctx];
        load_held_seen    <= hold_model && (hold_ctx == turn_ctx);
        load_others_seen  <= |(sched_eligible & ~(NCTX'(1) << turn_ctx));
      end
      if (hold_model && clear[hold_ctx]) begin
        hold_model <= 1'b0;
      end
      if (load_opens_hold) begin
        hold_model <= 1'b1;
        hold_ctx   <= load_ctx_seen;
        hold_beats <= load_keep_seen;
      end else if (load_seen && (m_wu_info[`BW_WUI_IV_CLOSE] || (load_held_seen && load_short_seen))) begin
        hold_model <= 1'b0;
      end
    end
  end

  logic        [31:0] need_expected;
  logic               held_load;
  always_comb begin
    avail_seen = 32'(signed'(rd_avail[turn_ctx*20+:20]));
    if (m_resv_valid && (m_resv_ctx == turn_ctx)) avail_seen -= 32'(m_resv_beats);
    need_expected = 32'(head[turn_ctx][`BW_CMDQ_RD_BEATS]) + 8;
    if (need_expected > 32'(cfg_rd_depth[turn_ctx*16+:16])) begin
      need_expected = 32'(cfg_rd_depth[turn_ctx*16+:16]);
    end
    held_load = hold_model && (hold_ctx == turn_ctx);
  end

  reserve_first: assert property (@(posedge clk) disable iff (!rst_n)
      out_load && limited[turn_ctx] && !held_load |-> avail_seen >= signed'(need_expected))
  else begin
    failures++;
    $error("bw_cmd: context %0d dispatched with %0d beats free, need %0d", turn_ctx, avail_seen,
           need_expected);
  end

  reserve_held: assert property (@(posedge clk) disable iff (!rst_n)
      out_load && held_load |-> 32'(head[turn_ctx][`BW_CMDQ_RD_BEATS]) <= hold_beats)
  else begin
    failures++;
    $error("bw_cmd: context %0d dispatched %0d beats from %0d held", turn_ctx,
           head[turn_ctx][`BW_CMDQ_RD_BEATS], hold_beats);
  end

  // A load that leaves a read-limited interval open keeps the need of the largest unit free and
  // held together, unless no other context is eligible and the interval has no rows yet
  stay_open_rule: assert property (@(posedge clk) disable iff (!rst_n)
      load_seen && load_limited_seen && !m_wu_info[`BW_WUI_IV_CLOSE] &&
      (load_others_seen || wu_rows) |-> !load_short_seen)
  else begin
    failures++;
    $error("bw_cmd: context %0d left its interval open with too few beats", load_ctx_seen);
  end

  // A hold opens only with the keep threshold free after the load
  hold_open_rule: assert property (@(posedge clk) disable iff (!rst_n)
      load_opens_hold |-> !load_short_seen)
  else begin
    failures++;
    $error("bw_cmd: context %0d held beats it did not have free", load_ctx_seen);
  end

  need_rule: assert property (@(posedge clk) disable iff (!rst_n)
      out_load |-> 32'(head[turn_ctx][`BW_CMDQ_RD_NEED]) == need_expected)
  else begin
    failures++;
    $error("bw_cmd: context %0d work unit needs %0d beats, expected %0d", turn_ctx,
           head[turn_ctx][`BW_CMDQ_RD_NEED], need_expected);
  end

  // Every load reports its bound, and the held beats with it when it opens a hold
  reserve_report: assert property (@(posedge clk) disable iff (!rst_n)
      load_seen |-> m_resv_valid &&
      ((32'(m_resv_beats) == load_beats_seen) ||
       (load_limited_seen && !load_held_seen && !m_wu_info[`BW_WUI_IV_CLOSE] &&
        (32'(m_resv_beats) == load_beats_seen + load_keep_seen))))
  else begin
    failures++;
    $error("bw_cmd: reservation of a load not reported");
  end

  generate
    for (genvar c = 0; c < NCTX; c++) begin : g_wait
      logic [31:0] own_credit;
      logic [31:0] limit;
      assign own_credit = ((cfg_weight[c*8 +: 8] == 8'd0) ? 32'd1 : 32'(cfg_weight[c*8 +: 8])) *
                                32'(cfg_quantum);
      assign limit = credit_sum - own_credit + (NCTX - 1) * charge_max;

      wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n) bound_applies |-> others[c] <= limit)
      else begin
        failures++;
        $error("bw_cmd: context %0d waited through %0d cycles of charge, bound %0d", c, others[c],
               limit);
      end
    end
  endgenerate

endmodule

bind bw_cmd bw_cmd_checker u_cmd_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .ctx_kill        (ctx_kill),
    .cfg_open        (cfg_open),
    .cfg_weight      (cfg_weight),
    .cfg_quantum     (cfg_quantum),
    .m_ring_rd_valid (m_ring_rd_valid),
    .m_ring_rd_ready (m_ring_rd_ready),
    .m_ring_rd_ctx   (m_ring_rd_ctx),
    .m_ring_rd_offset(m_ring_rd_offset),
    .m_plan_rd_valid (m_plan_rd_valid),
    .m_plan_rd_ready (m_plan_rd_ready),
    .m_plan_rd_ctx   (m_plan_rd_ctx),
    .m_plan_rd_offset(m_plan_rd_offset),
    .m_plan_rd_two   (m_plan_rd_two),
    .m_wu_valid      (m_wu_valid),
    .m_wu_ready      (m_wu_ready),
    .m_wu_info       (m_wu_info),
    .half_free       (half_free),
    .m_ivopen_valid  (m_ivopen_valid),
    .m_ivopen_half   (m_ivopen_half),
    .fault_valid     (fault_valid),
    .fault_code      (fault_code),
    .out_load        (out_load),
    .turn_ctx        (turn_ctx),
    .q_valid         (q_valid),
    .q_data          (q_data),
    .wr_debt         (wr_debt),
    .cfg_rd_rate     (cfg_rd_rate),
    .cfg_wr_rate     (cfg_wr_rate),
    .cfg_rd_depth    (cfg_rd_depth),
    .rd_avail        (rd_avail),
    .m_resv_valid    (m_resv_valid),
    .m_resv_ctx      (m_resv_ctx),
    .m_resv_beats    (m_resv_beats),
    .layer_out       (layer_out),
    .s_retire_valid  (s_retire_valid),
    .s_retire_ctx    (s_retire_ctx),
    .s_retire_bound  (s_retire_bound),
    .s_retire_est    (s_retire_est),
    .s_retire_cycles (s_retire_cycles),
    .s_retire_charge (s_retire_charge),
    .s_progress_ctx  (s_progress_ctx),
    .s_progress_done (s_progress_done),
    .rows_valid      (rows_valid_reg),
    .rows_ctx        (rows_ctx_reg),
    .rows_half       (rows_half_reg),
    .done_valid      (done_valid),
    .done_ctx        (done_ctx),
    .sched_eligible  (u_sched.eligible)
);
