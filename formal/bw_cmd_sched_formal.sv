// Scheduler wait-bound proof harness
`include "bw_defs.vh"
`include "bw_cmd_wu.vh"

module bw_cmd_sched_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] q_valid,
    input logic [7:0] q_charge,
    input logic [3:0] q_grid_end,
    input logic [3:0] q_first,
    input logic [3:0] q_last,
    input logic [7:0] q_beats,
    input logic [7:0] q_need,
    input logic [7:0] q_keep,
    input logic [3:0] clear,
    input logic [3:0] limited,
    input logic [3:0] wr_limited,
    input logic [11:0] avail,
    input logic       done_valid,
    input logic [1:0] done_ctx,
    input logic       out_ready,
    input logic [1:0] half_free,
    input logic       retire_valid,
    input logic [1:0] retire_ctx,
    input logic [1:0] retire_est,
    input logic       retire_bound,
    input logic [2:0] retire_cycles,
    input logic [1:0] progress_ctx,
    input logic [1:0] progress_done,
    input logic       rows_valid,
    input logic [1:0] rows_ctx,
    input logic       rows_half
);

  // Kills, layer ends, read reservation, the engine's progress and row-pass reports are free only
  // where
  // BW_FORMAL_EXTRAS is defined
`ifdef BW_FORMAL_EXTRAS
  localparam bit EXTRAS = 1'b1;
`else
  localparam bit EXTRAS = 1'b0;
`endif

  // Retire corrections are free only where BW_FORMAL_CORRECTIONS is defined
`ifdef BW_FORMAL_CORRECTIONS
  localparam bit CORRECTIONS = 1'b1;
`else
  localparam bit CORRECTIONS = 1'b0;
`endif

  localparam int NCTX = 4;
  localparam int CW = 2;
  localparam int QW = `BW_CMDQ_W;
  localparam int QUANTUM = 2;
  localparam int CMAX = 2;
  localparam int LOOKAHEAD = 3;
  localparam logic [7:0] WEIGHT0 = 8'd1;
  localparam logic [7:0] WEIGHT1 = 8'd2;
  localparam logic [7:0] WEIGHT2 = 8'd1;
  localparam logic [7:0] WEIGHT3 = 8'd1;
  localparam int CREDIT_SUM = (WEIGHT0 + WEIGHT1 + WEIGHT2 + WEIGHT3) * QUANTUM;

  logic [     NCTX-1:0] q_pop;
  logic [  NCTX*QW-1:0] q_data;
  logic                 out_valid;
  logic                 out_load;
  logic [       CW-1:0] out_ctx;
  logic [       QW-1:0] out_entry;
  logic                 out_iv_first;
  logic                 out_iv_close;
  logic                 out_half;
  logic [`BW_VTX_W-1:0] out_iv_base;
  logic [     NCTX-1:0] release_desc;
  logic [     NCTX-1:0] layer_out;
  logic [     NCTX-1:0] turn_hold;
  logic                 turn_active;
  logic [       CW-1:0] turn_ctx;
  logic [  NCTX*28-1:0] deficit_flat;

  // Free beats of each context, three bits sign-extended
  logic [NCTX*20-1:0] avail_wide;
  for (genvar c = 0; c < NCTX; c++) begin : g_avail
    assign avail_wide[c*20+:20] = 20'(signed'(avail[c*3+:3]));
  end

  bw_cmd_sched #(
      .NCTX     (NCTX),
      .CTX_W    (CW),
      .LOOKAHEAD(LOOKAHEAD)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_clear      (EXTRAS ? clear : 4'b0000),
      .cfg_weight     ({WEIGHT3, WEIGHT2, WEIGHT1, WEIGHT0}),
      .cfg_quantum    (16'(QUANTUM)),
      .q_valid        (q_valid),
      .q_data         (q_data),
      .q_pop          (q_pop),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_load       (out_load),
      .out_ctx        (out_ctx),
      .out_entry      (out_entry),
      .out_iv_first   (out_iv_first),
      .out_iv_close   (out_iv_close),
      .out_half       (out_half),
      .out_iv_base    (out_iv_base),
      .half_free      (half_free),
      .s_retire_valid (retire_valid),
      .s_retire_ctx   (retire_ctx),
      .s_retire_est   (`BW_CHARGE_W'(retire_est)),
      .s_retire_bound (CORRECTIONS && retire_bound),
      .s_retire_cycles(`BW_CHARGE_W'(retire_cycles)),
      .s_retire_charge(`BW_CHARGE_W'(retire_est)),
      .s_retire_beats ('0),
      .s_progress_ctx (progress_ctx),
      .s_progress_done(EXTRAS ? `BW_CHARGE_W'(progress_done) : '0),
      .s_rows_valid   (EXTRAS && rows_valid),
      .s_rows_ctx     (rows_ctx),
      .s_rows_half    (`BW_CHARGE_W'(rows_half)),
      .done_valid     (EXTRAS && done_valid),
      .done_ctx       (done_ctx),
      .cq_room        ({NCTX{1'b1}}),
      .wr_debt        (4'b0000),
      .wr_limited     (EXTRAS ? wr_limited : 4'b0000),
      .rd_limited     (EXTRAS ? limited : 4'b0000),
      .rd_avail       (avail_wide),
      .m_resv_valid   (),
      .m_resv_ctx     (),
      .m_resv_beats   (),
      .m_refund_valid (),
      .m_refund_ctx   (),
      .m_refund_left  (),
      .release_desc   (release_desc),
      .layer_out      (layer_out),
      .turn_hold      (turn_hold),
      .turn_active    (turn_active),
      .turn_ctx       (turn_ctx),
      .deficit_flat   (deficit_flat)
  );

  // Start in reset, then stay out of it
  logic started = 1'b0;
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Queue heads hold until popped, with charges of 1 to CMAX, layer ends and read bounds
  logic [NCTX-1:0] held_valid;
  logic [     7:0] held_charge;
  logic [     3:0] held_grid_end;
  logic [     3:0] held_first;
  logic [     3:0] held_last;
  logic [     7:0] held_beats;
  logic [     7:0] held_need;
  logic [     7:0] held_keep;
  logic [NCTX-1:0] held_pop;
  logic [NCTX-1:0] held_clear;
  always_ff @(posedge clk) begin
    held_valid    <= q_valid;
    held_charge   <= q_charge;
    held_grid_end <= q_grid_end;
    held_first    <= q_first;
    held_last     <= q_last;
    held_beats    <= q_beats;
    held_need     <= q_need;
    held_keep     <= q_keep;
    held_pop      <= q_pop;
    held_clear    <= clear;
  end

  // A context's read and write rates are configuration and hold while it is open
  logic [NCTX-1:0] held_limited;
  logic [NCTX-1:0] held_wr_limited;
  always_ff @(posedge clk) begin
    held_limited <= limited;
    held_wr_limited <= wr_limited;
  end
  always_comb begin
    if (EXTRAS && started && rst_n) begin
      for (int c = 0; c < NCTX; c++) begin
        if (!held_clear[c] && !clear[c]) begin
          assume (limited[c] == held_limited[c]);
          assume (wr_limited[c] == held_wr_limited[c]);
        end
      end
    end
  end

  for (genvar c = 0; c < NCTX; c++) begin : g_env
    logic [QW-1:0] head;
    always_comb begin
      head                    = '0;
      head[`BW_CMDQ_CHARGE]   = `BW_CMDQ_CHARGE_W'(q_charge[2*c+:2]);
      head[`BW_CMDQ_AGG_EST]  = 20'(q_charge[2*c+:2]);
      head[`BW_CMDQ_GRID_END] = q_grid_end[c];
      head[`BW_CMDQ_LAYER_FIRST] = EXTRAS && q_first[c];
      head[`BW_CMDQ_LAYER_LAST] = EXTRAS && q_last[c];
      head[`BW_CMDQ_RD_BEATS] = `BW_CMDQ_BEATS_W'(q_beats[2*c+:2]);
      head[`BW_CMDQ_RD_NEED] = `BW_CMDQ_BEATS_W'(q_need[2*c+:2]);
      head[`BW_CMDQ_RD_KEEP] = `BW_CMDQ_BEATS_W'(q_keep[2*c+:2]);
    end
    assign q_data[c*QW+:QW] = head;
    always_comb begin
      assume (q_charge[2*c+:2] >= 1 && q_charge[2*c+:2] <= CMAX);
      if (started && rst_n && held_valid[c] && !held_pop[c] && !(EXTRAS && held_clear[c])) begin
        assume (q_valid[c] && (q_charge[2*c +: 2] == held_charge[2*c +: 2]) &&
                (q_grid_end[c] == held_grid_end[c]));
        if (EXTRAS) begin
          assume ((q_first[c] == held_first[c]) && (q_last[c] == held_last[c]) &&
                  (q_beats[2*c +: 2] == held_beats[2*c +: 2]) &&
                  (q_need[2*c +: 2] == held_need[2*c +: 2]) &&
                  (q_keep[2*c +: 2] == held_keep[2*c +: 2]));
        end
      end
    end
  end

  // Retire one work unit in flight of 1 to CMAX, leaving 1 to CMAX for each one left
  logic [23:0] retire_flight;
  logic [ 7:0] retire_count;
  assign retire_flight = u_sched.flight_reg[retire_ctx];
  assign retire_count  = u_sched.count_reg[retire_ctx];
  always_comb begin
    if (retire_valid) begin
      assume (retire_count != 0);
      assume (retire_est >= 1 && retire_est <= CMAX);
      assume (24'(retire_est) + 24'(retire_count) - 24'd1 <= retire_flight);
      assume (retire_flight - 24'(retire_est) <= 24'(CMAX) * (24'(retire_count) - 24'd1));
      if (retire_count == 1) begin
        assume (24'(retire_est) == retire_flight);
      end
      assume (4'(retire_cycles) <= 4'(retire_est) * 4'd2 + 4'd3);
    end
  end

  // Progress of the unit in the engine: at most the charge of the context's oldest unit in flight,
  // growing while the unit runs, and back to zero in the cycle its retire report is presented
  // or its context is cleared. The engine moves to another unit only from zero.
  logic [1:0] progress_ctx_last;
  logic [1:0] progress_done_last;
  logic [23:0] progress_flight;
  logic [ 7:0] progress_count;
  assign progress_flight = u_sched.flight_reg[progress_ctx];
  assign progress_count  = u_sched.count_reg[progress_ctx];
  always_ff @(posedge clk) begin
    progress_ctx_last  <= progress_ctx;
    progress_done_last <= progress_done;
  end
  always_comb begin
    if (!EXTRAS) begin
      assume (progress_done == 2'd0);
    end
    assume (progress_done <= 2'(CMAX));
    if (progress_done != 2'd0) begin
      assume (progress_count != 0);
      assume (24'(progress_done) + 24'(progress_count) - 24'd1 <= progress_flight);
    end
    if (retire_valid && (retire_ctx == progress_ctx)) begin
      assume (progress_done == 2'd0);
    end
    if (started && rst_n && (progress_done_last != 2'd0)) begin
      if (retire_valid && (retire_ctx == progress_ctx_last)) begin
        assume (progress_done_last <= retire_est);
      end else if (!(EXTRAS && clear[progress_ctx_last])) begin
        assume ((progress_ctx == progress_ctx_last) && (progress_done >= progress_done_last));
      end
    end
  end

  // A row-pass report adds at most half of a unit of 1 to CMAX to a context with work in flight,
  // and the halves stay within half the charge in flight
  always_comb begin
    if (rows_valid) begin
      assume (u_sched.count_reg[rows_ctx] != 0);
      assume ((u_sched.half_reg[rows_ctx] + 24'(rows_half)) * 2 <= u_sched.flight_reg[rows_ctx]);
    end
  end

  // Charge the other contexts dispatch while a backlogged context waits. A context held by
  // its own work in flight, waiting for its read bucket or its own half, at the layer barrier or
  // cleared is not
  // backlogged, which is the scheduler's eligibility.
  // A round is a turn start of the waiting context that ends without a dispatch. A context is
  // marked overrun from a retire that charged it more than its estimate until it dispatches
  // with no correction pending. Retires take 0 to twice their estimate plus three cycles, and
  // the cycles beyond twice the estimate are charged.
  logic [7:0] others[NCTX];
  logic [2:0] rounds[NCTX];
  logic [NCTX-1:0] overrun;
  logic [7:0] load_charge;
  assign load_charge = 8'(u_sched.head[`BW_CMDQ_CHARGE]);
  logic retire_over;
  assign retire_over = CORRECTIONS && retire_valid && retire_bound &&
                       (retire_cycles > 3'(retire_est) * 3'd2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NCTX; c++) begin
        others[c] <= '0;
        rounds[c] <= '0;
      end
      overrun <= '0;
    end else begin
      for (int c = 0; c < NCTX; c++) begin
        if (!u_sched.eligible[c] || (out_load && (int'(turn_ctx) == c))) begin
          others[c] <= '0;
          rounds[c] <= '0;
        end else begin
          if (out_load && (others[c] != 8'hFF)) begin
            others[c] <= others[c] + load_charge;
          end
          if ((u_sched.state_reg == 2'd2) && (int'(turn_ctx) == c) && (rounds[c] != 3'd7)) begin
            rounds[c] <= rounds[c] + 3'd1;
          end
        end
        if (EXTRAS && clear[c]) begin
          overrun[c] <= 1'b0;
        end else if (retire_over && (int'(retire_ctx) == c)) begin
          overrun[c] <= 1'b1;
        end else if (out_load && (int'(turn_ctx) == c) && (u_sched.pend_reg[c] == '0)) begin
          overrun[c] <= 1'b0;
        end
      end
    end
  end

  // Owed per context: at most the limit plus two work units, each of 1 to CMAX
  localparam int FLIGHT_MAX1 = ((WEIGHT1 * QUANTUM > LOOKAHEAD) ? WEIGHT1 * QUANTUM : LOOKAHEAD) +
      2 * CMAX - 1;
  localparam int FLIGHT_MAX = LOOKAHEAD + 2 * CMAX - 1;
  logic [23:0] flight_last[NCTX];
  always_ff @(posedge clk) begin
    for (int c = 0; c < NCTX; c++) begin
      flight_last[c] <= (!rst_n || (EXTRAS && clear[c])) ? 24'd0 : u_sched.flight_reg[c];
    end
  end
  always_comb begin
    if (started && rst_n) begin
      for (int c = 0; c < NCTX; c++) begin
        assert (u_sched.owed_reg[c] <= 24'((c == 1) ? FLIGHT_MAX1 : FLIGHT_MAX));
        assert (u_sched.owed_reg[c] <= flight_last[c]);
        assert (24'(u_sched.count_reg[c]) <= u_sched.flight_reg[c]);
        assert ((u_sched.count_reg[c] == 0) == (u_sched.flight_reg[c] == 0));
      end
    end
  end

  // Beats are held only for the open interval of the context in its turn
  always_comb begin
    if (started && rst_n && u_sched.hold_valid_reg) begin
      assert (u_sched.iv_open_reg && (u_sched.hold_ctx_reg == turn_ctx) &&
              (u_sched.state_reg == 2'd3));
    end
  end

  // Deficits never exceed one turn's credit, corrections only ever charge more, and without an
  // overrun no deficit falls to the largest charge
  logic signed [27:0] deficit[NCTX];
  for (genvar c = 0; c < NCTX; c++) begin : g_deficit
    assign deficit[c] = signed'(deficit_flat[c*28+:28]);
  end
  localparam logic [7:0] WEIGHTS[NCTX] = '{WEIGHT0, WEIGHT1, WEIGHT2, WEIGHT3};
  always_comb begin
    if (started && rst_n) begin
      for (int c = 0; c < NCTX; c++) begin
        assert (deficit[c] <= $signed(28'(WEIGHTS[c] * QUANTUM)));
        if (CORRECTIONS) begin
          assert (!u_sched.pend_reg[c][25] || overrun[c]);
          assert ($signed(u_sched.pend_reg[c]) <= 26'sd0);
        end
        if (!overrun[c]) begin
          assert (deficit[c] > -$signed(28'(CMAX)) - 28'sd1);
        end
      end
    end
  end

  // Wait bound: each round, the others dispatch at most the sum over them of weight * quantum
  // plus the largest charge. Without an overrun, one round is enough.
  always_comb begin
    if (started && rst_n) begin
      for (int c = 0; c < NCTX; c++) begin
        if (CORRECTIONS) begin
          assert (others[c] <= 8'((CREDIT_SUM - WEIGHTS[c] * QUANTUM + 3 * CMAX) * (rounds[c] + 1)));
        end
        if (!overrun[c]) begin
          assert (others[c] <= 8'(CREDIT_SUM - WEIGHTS[c] * QUANTUM + 3 * CMAX));
        end
      end
    end
  end

  // Invariants of the plain configuration, without kills, layer ends, read reservations, the
  // engine's progress, row passes or corrections. Together with the properties above they are
  // inductive, which lets the prove task close by induction instead of searching for them.
  localparam bit PLAIN = !EXTRAS && !CORRECTIONS;
  localparam int WORK_W = 29;
  logic signed [WORK_W-1:0] work;
  assign work = u_sched.work_reg;
  logic [1:0] state;
  assign state = u_sched.state_reg;

  // Charge of each other context counted in others
  logic [7:0] part[NCTX][NCTX];
  always_ff @(posedge clk) begin
    for (int c = 0; c < NCTX; c++) begin
      for (int e = 0; e < NCTX; e++) begin
        if (!rst_n || !u_sched.eligible[c] || (out_load && (int'(turn_ctx) == c))) begin
          part[c][e] <= '0;
        end else if (out_load && (int'(turn_ctx) == e) && (part[c][e] != 8'hFF)) begin
          part[c][e] <= part[c][e] + load_charge;
        end
      end
    end
  end

  // Place of a context in the rotation that ends with context c
  function automatic logic [CW-1:0] place(input int x, input int c);
    return CW'(x - c - 1);
  endfunction

  logic [NCTX-1:0] counted;
  always_comb begin
    for (int c = 0; c < NCTX; c++) begin
      counted[c] = 1'b0;
      for (int e = 0; e < NCTX; e++) begin
        counted[c] = counted[c] || (part[c][e] != 0);
      end
    end
  end

  always_comb begin
    if (PLAIN && started && rst_n) begin
      // Turn state: credit, start credit, pointer and working deficit
      for (int c = 0; c < NCTX; c++) begin
        assert (u_sched.credit_of_reg[c] == 24'(WEIGHTS[c] * QUANTUM));
        assert ($signed(u_sched.deficit_reg[c]) >= $signed(28'(1 - CMAX)));
        assert (u_sched.pend_reg[c] == '0);
        assert (u_sched.half_reg[c] == '0);
      end
      assert (u_sched.snap_reg == '0);
      assert (u_sched.progress_done_reg == '0);
      if (state == 2'd1) begin
        assert (!u_sched.work_live_reg);
      end
      if ((state == 2'd2) || (state == 2'd3)) begin
        assert (u_sched.work_live_reg);
      end
      if (u_sched.work_live_reg) begin
        assert (work >= $signed(WORK_W'(1 - CMAX)));
        assert (work <= $signed(WORK_W'(WEIGHTS[turn_ctx] * QUANTUM)));
      end
      if ((state == 2'd2) || (state == 2'd3)) begin
        assert (u_sched.credit_reg == 24'(WEIGHTS[turn_ctx] * QUANTUM));
      end
      if (state == 2'd2) begin
        assert (u_sched.start_credit_reg == ((work > 0) ? 24'd0 : 24'(WEIGHTS[turn_ctx] * QUANTUM)));
      end
      if (u_sched.iv_open_reg) begin
        assert (state == 2'd3);
      end
      if (state == 2'd3) begin
        assert (work >= 1);
        assert (u_sched.pointer_reg == CW'(turn_ctx + 1));
      end

      // The charge taken at a load is that of the head, which has held since the cycle before
      if ((state == 2'd3) && u_sched.turn_fresh_reg) begin
        assert (held_valid[turn_ctx] && !held_pop[turn_ctx]);
        assert (u_sched.turn_charge_reg == 20'(held_charge[2*turn_ctx+:2]));
      end

      // In flight: one to CMAX per unit, the owed time one cycle behind, and no unit beyond the
      // limit except the one that closes a held interval
      for (int c = 0; c < NCTX; c++) begin
        assert (u_sched.flight_reg[c] <= 24'(CMAX) * 24'(u_sched.count_reg[c]));
        assert (u_sched.owed_reg[c] == flight_last[c]);
        if ((state == 2'd3) && (int'(turn_ctx) == c) && u_sched.turn_fresh_reg) begin
          assert (u_sched.flight_reg[c] <= u_sched.owed_reg[c]);
        end
        if ((state == 2'd3) && (int'(turn_ctx) == c) && u_sched.iv_open_reg) begin
          assert (u_sched.flight_reg[c] <= 24'(((c == 1) ? FLIGHT_MAX1 : FLIGHT_MAX) - CMAX));
        end
        assert (u_sched.flight_reg[c] <= 24'((c == 1) ? FLIGHT_MAX1 : FLIGHT_MAX));
      end

      // While context c waits, each other context dispatches at most the rest of one turn, and
      // only contexts that the pointer has passed have dispatched
      for (int c = 0; c < NCTX; c++) begin
        assert (10'(others[c]) == 10'(part[c][0]) + 10'(part[c][1]) + 10'(part[c][2]) +
                10'(part[c][3]));
        assert (part[c][c] == 0);
        for (int e = 0; e < NCTX; e++) begin
          if (e != c) begin
            assert (part[c][e] <= 8'(WEIGHTS[e] * QUANTUM + CMAX - 1));
            if ((part[c][e] != 0) && !((state == 2'd3) && (int'(turn_ctx) == c))) begin
              assert (place(e, c) < place(int'(u_sched.pointer_reg), c));
            end
            if ((state == 2'd3) && (int'(turn_ctx) == e)) begin
              assert ($signed(32'(part[c][e])) + 32'(work) <= $signed(32'(WEIGHTS[e] * QUANTUM)));
            end
          end
        end
        if (((state == 2'd1) || (state == 2'd2)) && (int'(turn_ctx) != c) && counted[c]) begin
          assert (place(int'(turn_ctx), c) >= place(int'(u_sched.pointer_reg), c));
        end
      end
    end
  end

  // Reach waits in which the others dispatch, so the prove task is not vacuous
`ifdef BW_FORMAL_REACH
  always_comb begin
    if (started && rst_n) begin
      cover (others[0] >= 8'd4);
      cover (others[1] >= 8'd4);
      cover (part[0][1] >= 8'd3);
    end
  end
`endif

endmodule
