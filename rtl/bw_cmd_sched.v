// Deficit round-robin scheduler
`include "bw_defs.vh"
`include "bw_cmd_wu.vh"

module bw_cmd_sched #(
    parameter NCTX      = `BW_NCTX,
    parameter CTX_W     = `BW_CTX_W,
    parameter DEF_W     = 28,
    parameter CORR_W    = 26,
    parameter QW        = `BW_CMDQ_W,
    parameter HOLD      = 3,
    parameter COUNT_W   = 8,
    parameter LOOKAHEAD = 4096,
    parameter AVAIL_W   = 20
) (
    input wire clk,
    input wire rst_n,

    input wire [  NCTX-1:0] ctx_clear,
    input wire [NCTX*8-1:0] cfg_weight,
    input wire [      15:0] cfg_quantum,

    // Queue heads from the planner
    input  wire [   NCTX-1:0] q_valid,
    input  wire [NCTX*QW-1:0] q_data,
    output reg  [   NCTX-1:0] q_pop,

    // Dispatch register
    output wire                 out_valid,
    input  wire                 out_ready,
    output wire                 out_load,
    output wire [    CTX_W-1:0] out_ctx,
    output wire [       QW-1:0] out_entry,
    output wire                 out_iv_first,
    output wire                 out_iv_close,
    output wire                 out_half,
    output wire [`BW_VTX_W-1:0] out_iv_base,

    input wire [1:0] half_free,

    input wire                    s_retire_valid,
    input wire [       CTX_W-1:0] s_retire_ctx,
    input wire [`BW_CHARGE_W-1:0] s_retire_est,
    input wire                    s_retire_bound,
    input wire [`BW_CHARGE_W-1:0] s_retire_cycles,
    input wire [`BW_CHARGE_W-1:0] s_retire_charge,
    input wire [`BW_CHARGE_W-1:0] s_retire_beats,

    input wire [       CTX_W-1:0] s_progress_ctx,
    input wire [`BW_CHARGE_W-1:0] s_progress_done,

    input wire                    s_rows_valid,
    input wire [       CTX_W-1:0] s_rows_ctx,
    input wire [`BW_CHARGE_W-1:0] s_rows_half,

    input wire             done_valid,
    input wire [CTX_W-1:0] done_ctx,
    input wire [ NCTX-1:0] cq_room,

    input wire [        NCTX-1:0] wr_debt,
    input wire [        NCTX-1:0] wr_limited,
    input wire [        NCTX-1:0] rd_limited,
    input wire [NCTX*AVAIL_W-1:0] rd_avail,

    // Read reservations and refunds to the token buckets
    output wire                    m_resv_valid,
    output wire [       CTX_W-1:0] m_resv_ctx,
    output wire [`BW_CHARGE_W-1:0] m_resv_beats,
    output wire                    m_refund_valid,
    output wire [       CTX_W-1:0] m_refund_ctx,
    output wire [`BW_CHARGE_W-1:0] m_refund_left,

    output reg  [NCTX-1:0] release_desc,
    output wire [NCTX-1:0] layer_out,
    output wire [NCTX-1:0] turn_hold,

    // Scheduler state seen by the checker and the proof
    output wire                  turn_active,
    output wire [     CTX_W-1:0] turn_ctx,
    output wire [NCTX*DEF_W-1:0] deficit_flat
);

  localparam [1:0] S_PICK = 2'd0;
  localparam [1:0] S_CREDIT = 2'd1;
  localparam [1:0] S_START = 2'd2;
  localparam [1:0] S_TURN = 2'd3;

  localparam CHW = `BW_CMDQ_CHARGE_W;
  localparam FLIGHT_W = 24;
  localparam BEATS_W = `BW_CMDQ_BEATS_W;
  localparam RESV_W = 28;
  localparam WORK_W = DEF_W + 1;
  localparam [FLIGHT_W-1:0] COMB_LONG = LOOKAHEAD;

  integer c;
  integer k;
  integer r;
  genvar g;

  reg signed [    DEF_W-1:0] deficit_reg      [0:NCTX-1];
  reg signed [   CORR_W-1:0] pend_reg         [0:NCTX-1];
  reg        [ FLIGHT_W-1:0] flight_reg       [0:NCTX-1];
  reg        [  COUNT_W-1:0] count_reg        [0:NCTX-1];
  reg        [ FLIGHT_W-1:0] owed_reg         [0:NCTX-1];
  reg        [ FLIGHT_W-1:0] half_reg         [0:NCTX-1];
  reg        [    CTX_W-1:0] progress_ctx_reg;
  reg        [      CHW-1:0] progress_done_reg;
  reg                        hold_valid_reg;
  reg        [    CTX_W-1:0] hold_ctx_reg;
  reg        [  BEATS_W-1:0] hold_beats_reg;
  reg        [  BEATS_W-1:0] turn_short_reg;
  reg                        cut_pend_reg;
  reg        [    CTX_W-1:0] cut_ctx_reg;
  reg        [  BEATS_W-1:0] cut_beats_reg;
  reg        [   RESV_W-1:0] resv_flight_reg  [0:NCTX-1];
  reg                        resv_valid_reg;
  reg        [    CTX_W-1:0] resv_ctx_reg;
  reg        [     NCTX-1:0] resv_of_reg;
  reg        [  BEATS_W-1:0] resv_beats_reg;
  reg                        refund_pend_reg;
  reg        [    CTX_W-1:0] refund_pend_ctx_reg;
  reg                        refund_valid_reg;
  reg        [    CTX_W-1:0] refund_ctx_reg;
  reg        [  BEATS_W-1:0] refund_left_reg;
  reg        [         23:0] credit_of_reg    [0:NCTX-1];
  reg        [     NCTX-1:0] layer_out_reg;

  reg        [          1:0] state_reg;
  reg        [    CTX_W-1:0] turn_reg;
  reg        [    CTX_W-1:0] pointer_reg;
  reg        [         23:0] credit_reg;
  reg        [         23:0] start_credit_reg;
  reg signed [   CORR_W-1:0] snap_reg;
  reg signed [   WORK_W-1:0] work_reg;
  reg                        work_live_reg;
  reg        [      CHW-1:0] turn_charge_reg;
  reg                        turn_fresh_reg;

  reg                        iv_open_reg;
  reg                        iv_half_reg;
  reg        [`BW_VTX_W-1:0] iv_base_reg;
  reg        [          1:0] hold_reg         [     0:1];
  reg        [    CTX_W-1:0] half_owner_reg   [     0:1];
  reg        [          1:0] half_rows_reg;
  reg        [ FLIGHT_W-1:0] half_comb_reg    [     0:1];
  reg        [          1:0] half_long_reg;
  reg        [          1:0] half_full_reg;
  reg        [ FLIGHT_W-1:0] turn_comb_reg;
  reg                        turn_long_reg;

  reg                        out_valid_reg;
  reg        [    CTX_W-1:0] out_ctx_reg;
  reg        [       QW-1:0] out_entry_reg;
  reg                        out_iv_first_reg;
  reg                        out_iv_close_reg;
  reg                        out_half_reg;
  reg        [`BW_VTX_W-1:0] out_iv_base_reg;

  // The working deficit has one bit more than the saved one and saturates only at the write
  // back, to keep the saturation out of the turn start sum
  wire signed [DEF_W-1:0] work_sat = (work_reg[WORK_W-1] ^ work_reg[DEF_W-1]) ?
                                     {work_reg[WORK_W-1], {(DEF_W - 1) {!work_reg[WORK_W-1]}}} :
                                     work_reg[DEF_W-1:0];

  // Credit and in-flight limit of every context, weight 0 acting as 1
  wire       [         23:0] limit_of         [0:NCTX-1];
  wire       [     NCTX-1:0] held;
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_limit
      wire [7:0] weight_raw = cfg_weight[g*8+:8];
      wire [7:0] weight_one = (weight_raw == 8'd0) ? 8'd1 : weight_raw;
      always @(posedge clk) begin
        credit_of_reg[g] <= weight_one * cfg_quantum;
      end

      // A context holding two or more work units that still owe a turn's credit of engine time
      // waits for them, so its dispatches stay close to the engine. The floor keeps enough
      // work ahead of the engine to cover the edge and feature fetch.
      assign limit_of[g] = (credit_of_reg[g] < LOOKAHEAD) ? LOOKAHEAD : credit_of_reg[g];
      assign held[g] = (count_reg[g] > {{(COUNT_W - 2) {1'b0}}, 2'd1}) &&
                       (owed_reg[g] >= limit_of[g]);
    end
  endgenerate

  // Queue heads, and read beats available once the reservation of the last load is counted
  wire [       QW-1:0] head_of  [0:NCTX-1];
  wire signed [AVAIL_W:0] avail_of [0:NCTX-1];
  wire [     NCTX-1:0] resv_ok;
  wire [     NCTX-1:0] eligible;
  wire [     NCTX-1:0] half_wait;

  // Free halves, minus one claimed by the dispatch register or just opened
  wire [1:0] claimed;
  assign claimed[0] = out_valid_reg && out_iv_first_reg && !out_half_reg;
  assign claimed[1] = out_valid_reg && out_iv_first_reg && out_half_reg;
  wire [1:0] half_ok = half_free & ~claimed & {(hold_reg[1] == 2'd0), (hold_reg[0] == 2'd0)};
  wire half_pick = !half_ok[0];

  // A layer starts after the previous one is done and while its completion has room
  wire [NCTX-1:0] layer_wait = layer_out_reg | ~cq_room;
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_head
      wire [QW-1:0] head_here = q_data[g*QW+:QW];
      wire [BEATS_W-1:0] need = head_here[`BW_CMDQ_RD_NEED];
      wire signed [AVAIL_W:0] avail_raw = $signed(
          {rd_avail[g*AVAIL_W+AVAIL_W-1], rd_avail[g*AVAIL_W+:AVAIL_W]}
      );
      wire signed [AVAIL_W:0] avail_less = avail_raw - $signed({1'b0, resv_beats_reg});
      wire pend_here = resv_of_reg[g];

      // Compare with and without the last load's reservation, then select, so the context of
      // that load stays off the subtractor. Each margin is one three-input sum whose sign is
      // the comparison.
      wire signed [AVAIL_W+2:0] avail_ext = {{2{avail_raw[AVAIL_W]}}, avail_raw};
      wire signed [AVAIL_W+2:0] margin_raw = avail_ext - $signed({3'b0, need});
      wire signed [AVAIL_W+2:0] margin_less = avail_ext - $signed({3'b0, resv_beats_reg}) -
                                              $signed({3'b0, need});
      wire fits_raw = !margin_raw[AVAIL_W+2];
      wire fits_less = !margin_less[AVAIL_W+2];
      assign head_of[g] = head_here;
      assign avail_of[g] = pend_here ? avail_less : avail_raw;
      assign resv_ok[g] = !rd_limited[g] || (pend_here ? fits_less : fits_raw);

      // A rate-limited context holding a half with rows waits for it before it opens another
      // interval. An interval of hub pieces before the last has no rows and is released
      // without combination, so it does not count.
      wire [1:0] own_rows;
      assign own_rows[0] = (half_owner_reg[0] == g) && !half_ok[0] && half_rows_reg[0];
      assign own_rows[1] = (half_owner_reg[1] == g) && !half_ok[1] && half_rows_reg[1];

      // Any context waits likewise while a half of its own holds a unit of long combination,
      // even when it is alone, because a context opened later would otherwise find both halves
      // taken for a whole half's combination. While another context is open it also waits
      // while its half holds an interval of more combination than the floor.
      wire others_open = |(~ctx_clear & ~({{(NCTX - 1) {1'b0}}, 1'b1} << g));
      assign half_wait[g] = ((wr_limited[g] || rd_limited[g]) && (own_rows != 2'b00)) ||
                            ((own_rows & half_long_reg) != 2'b00) ||
                            (others_open && ((own_rows & half_full_reg) != 2'b00));
      assign eligible[g] = q_valid[g] && !ctx_clear[g] && resv_ok[g] && !wr_debt[g] &&
                                 !held[g] && !half_wait[g] &&
                                 !(head_of[g][`BW_CMDQ_LAYER_FIRST] && layer_wait[g]);
      assign deficit_flat[g*DEF_W+:DEF_W] = (work_live_reg && (turn_reg == g)) ? work_sat :
                                                                                 deficit_reg[g];
      assign turn_hold[g] = (turn_reg == g) && (state_reg != S_PICK);
    end
  endgenerate

  assign layer_out   = layer_out_reg;
  assign turn_active = (state_reg == S_TURN);
  assign turn_ctx    = turn_reg;

  // Pick the next eligible context after the last turn
  reg [2*NCTX-1:0] eligible_twice;
  reg              pick_any;
  reg [ CTX_W-1:0] pick_ctx;
  reg [   CTX_W:0] pick_index;
  always @* begin
    eligible_twice = {eligible, eligible};
    pick_any       = |eligible;
    pick_ctx       = pointer_reg;
    for (k = NCTX - 1; k >= 0; k = k - 1) begin
      pick_index = {1'b0, pointer_reg} + k[CTX_W:0];
      if (eligible_twice[pick_index]) begin
        pick_ctx = (pick_index >= NCTX) ? pick_index[CTX_W-1:0] - NCTX[CTX_W-1:0] :
                                                  pick_index[CTX_W-1:0];
      end
    end
  end

  // Retire correction: the cycles beyond twice the estimate, when the aggregation estimate set
  // the charge. A unit stretched by memory latency or by other contexts' reads up to twice its
  // estimate keeps its estimate as its charge, so the charge follows the terms dispatched.
  wire signed [CORR_W-1:0] retire_corr = $signed(
      {{(CORR_W - `BW_CHARGE_W - 1) {1'b0}}, s_retire_est, 1'b0}
  ) - $signed(
      {{(CORR_W - `BW_CHARGE_W) {1'b0}}, s_retire_cycles}
  );
  wire retire_slow = ({1'b0, s_retire_cycles} > {s_retire_est, 1'b0});
  wire retire_take = s_retire_valid && s_retire_bound && retire_slow && !ctx_clear[s_retire_ctx];

  // Turn context and its head
  wire [QW-1:0] head = head_of[turn_reg];
  wire signed [WORK_W-1:0] deficit = work_reg;
  wire [CHW-1:0] charge = turn_charge_reg;
  wire signed [WORK_W-1:0] def_after = deficit - $signed({{(WORK_W - CHW) {1'b0}}, charge});
  wire positive = (deficit > 0);
  wire after_positive = (def_after > 0);
  wire in_debt = wr_debt[turn_reg];

  // A read-limited load that leaves less than the layer's largest need closes the interval,
  // because a later work unit could not be dispatched to close it
  wire [BEATS_W-1:0] beats = head[`BW_CMDQ_RD_BEATS];
  wire [BEATS_W-1:0] keep = head[`BW_CMDQ_RD_KEEP];
  wire signed [AVAIL_W:0] avail_turn = avail_of[turn_reg];
  wire signed [AVAIL_W+1:0] avail_after = {avail_turn[AVAIL_W], avail_turn} - $signed({2'b0, beats});

  // Rows of the interval in a half, from the end vertex of its latest work unit
  wire load_half = iv_open_reg ? iv_half_reg : half_pick;
  wire [`BW_VTX_W-1:0] load_base = iv_open_reg ? iv_base_reg : head[`BW_CMDQ_FIRST_VERTEX];
  wire load_rows = (head[`BW_CMDQ_END_VERTEX] != load_base);

  wire resv_low = rd_limited[turn_reg] && (avail_after < $signed({2'b0, turn_short_reg}));
  wire resv_turn = resv_ok[turn_reg] || hold_valid_reg;
  wire barrier = head[`BW_CMDQ_LAYER_FIRST] && layer_wait[turn_reg];

  // In-flight limit reached by this load. The owed time already holds the previous load of the
  // turn, which is at least two cycles back.
  wire [FLIGHT_W-1:0] load_charge = {4'd0, turn_charge_reg};
  wire [FLIGHT_W:0] owed_after = {1'b0, owed_reg[turn_reg]} + {1'b0, load_charge};
  wire held_now = held[turn_reg];
  wire held_after = (count_reg[turn_reg] != {COUNT_W{1'b0}}) &&
                    (owed_after >= {1'b0, limit_of[turn_reg]});

  wire in_turn = (state_reg == S_TURN) && !ctx_clear[turn_reg];
  // The turn waits for the planner while the layer has work units left, so an interval and
  // the credit of a turn are not lost to a queue that is momentarily empty
  wire [NCTX-1:0] turn_onehot = {{(NCTX - 1) {1'b0}}, 1'b1} << turn_reg;
  wire others_waiting = |(eligible & ~turn_onehot);

  // A held turn with an open interval can end only with a load that closes the interval, so
  // it takes one more work unit once another context waits
  wire held_stop = held_now && !(iv_open_reg && others_waiting);

  // A read-limited context alone keeps an interval without rows (hub pieces before the last)
  // open past its keep threshold and waits for its bucket in the turn, because closing it
  // would make every piece wait for a half of its own. The next work unit after another
  // context turns eligible closes the interval, and so does a load that cannot hold beats
  // while a cut is pending.
  wire keep_alone = !others_waiting && !load_rows;
  wire resv_short = (resv_low && !keep_alone) ||
                    (rd_limited[turn_reg] && !hold_valid_reg && cut_pend_reg && others_waiting);
  wire can_go   = in_turn && q_valid[turn_reg] && turn_fresh_reg && positive && !barrier &&
                    !held_stop &&
                    resv_turn && (!out_valid_reg || out_ready) &&
                    (iv_open_reg || ((half_ok != 2'b00) && !half_wait[turn_reg]));
  wire end_turn = ((!after_positive || held_after) && others_waiting) || in_debt ||
                  resv_short || head[`BW_CMDQ_LAYER_LAST];

  // A context alone keeps its interval open and takes the next round's credit at once, so a
  // single tenant fills whole halves; the credit is added again until the deficit is positive
  wire refill_now = !after_positive && !end_turn;
  wire refill_wait = in_turn && !positive && iv_open_reg;
  wire idle_end = in_turn &&
                  (((!positive || held_now || half_wait[turn_reg] || (q_valid[turn_reg] && !resv_turn)) &&
                    !iv_open_reg) || barrier);
  wire signed [WORK_W-1:0] credit_signed = $signed({{(WORK_W - 24) {1'b0}}, credit_reg});

  assign out_valid    = out_valid_reg;
  assign out_load     = can_go;
  assign out_ctx      = out_ctx_reg;
  assign out_entry    = out_entry_reg;
  assign out_iv_first = out_iv_first_reg;
  assign out_iv_close = out_iv_close_reg;
  assign out_half     = out_half_reg;
  assign out_iv_base  = out_iv_base_reg;

  always @* begin
    q_pop        = {NCTX{1'b0}};
    release_desc = {NCTX{1'b0}};
    if (can_go) begin
      q_pop[turn_reg]        = 1'b1;
      release_desc[turn_reg] = head[`BW_CMDQ_LAYER_LAST];
    end
  end

  wire opened = out_valid_reg && out_ready && out_iv_first_reg;

  // Combination estimate of the interval after this load, from its units whose combination
  // estimate set their charge, kept just above the floor so that it cannot wrap
  wire [FLIGHT_W-1:0] comb_sum = (iv_open_reg ? half_comb_reg[load_half] : {FLIGHT_W{1'b0}}) +
                                 turn_comb_reg;

  // A context alone closes its interval before another unit of the same size would take its
  // combination past the floor, so it keeps both halves busy and a context opened later never
  // waits for more than that in a half
  wire [FLIGHT_W:0] comb_next = {1'b0, comb_sum} + {1'b0, turn_comb_reg};
  wire turn_alone = !(|(~ctx_clear & ~turn_onehot));
  wire comb_full = turn_alone && (comb_next > {1'b0, COMB_LONG});
  wire iv_ends = end_turn || head[`BW_CMDQ_GRID_END] || comb_full;


  // Beats held for the next work unit of a read-limited open interval
  wire stays_open = !iv_ends;
  wire hold_take = can_go && rd_limited[turn_reg] && stays_open && !resv_low && !hold_valid_reg &&
                   !cut_pend_reg;
  wire idle_taken = !can_go && !refill_wait && idle_end;
  wire hold_drop = hold_valid_reg && ((can_go && (!stays_open || resv_low)) || idle_taken);
  wire [BEATS_W-1:0] beats_held = beats + keep;

  // Turn start sum. A turn that ended with credit left (debt or the in-flight limit) gets no
  // new credit, so no turn starts with more than one turn's credit.
  wire signed [DEF_W-1:0] deficit_saved = deficit_reg[turn_reg];
  wire signed [WORK_W-1:0] start_sum = deficit + $signed(
      {{(WORK_W - 24) {1'b0}}, start_credit_reg}
  ) + {{(WORK_W - CORR_W) {snap_reg[CORR_W-1]}}, snap_reg};

  // Work units in flight from load to retire
  wire retire_live = s_retire_valid && !ctx_clear[s_retire_ctx];
  wire [FLIGHT_W-1:0] retire_charge = {4'd0, s_retire_charge};
  wire [RESV_W-1:0] retire_beats = {{(RESV_W - `BW_CHARGE_W) {1'b0}}, s_retire_beats};

  wire [NCTX-1:0] load_of = {NCTX{can_go}} & turn_onehot;
  wire [NCTX-1:0] retire_of = {NCTX{retire_live}} & ({{(NCTX - 1) {1'b0}}, 1'b1} << s_retire_ctx);
  wire [NCTX-1:0] rows_of = {NCTX{s_rows_valid}} & ({{(NCTX - 1) {1'b0}}, 1'b1} << s_rows_ctx);

  // Halves of the aggregation estimates of the units whose row pass has finished. Row passes
  // finish in dispatch order and before their retire, so a retire takes its own half out, and a
  // context with nothing in flight keeps no half.
  wire [FLIGHT_W-1:0] retire_half = {5'd0, s_retire_est[CHW-1:1]};
  wire [FLIGHT_W-1:0] rows_half = {4'd0, s_rows_half};
  reg  [FLIGHT_W-1:0] half_next [0:NCTX-1];
  always @* begin
    for (r = 0; r < NCTX; r = r + 1) begin
      half_next[r] = half_reg[r];
      if (retire_of[r]) begin
        half_next[r] = (half_reg[r] > retire_half) ? half_reg[r] - retire_half : {FLIGHT_W{1'b0}};
      end
      if (rows_of[r] && (count_reg[r] != {COUNT_W{1'b0}})) begin
        half_next[r] = half_next[r] + rows_half;
      end
      if ((count_reg[r] == {COUNT_W{1'b0}}) ||
          ((count_reg[r] == {{(COUNT_W - 1) {1'b0}}, 1'b1}) && retire_of[r] && !load_of[r])) begin
        half_next[r] = {FLIGHT_W{1'b0}};
      end
    end
  end

  // Sum the charge in flight with and without the load, then select by the load, so the
  // dispatch decision meets only a multiplexer
  reg [FLIGHT_W-1:0] flight_kept[0:NCTX-1];
  reg [FLIGHT_W-1:0] flight_more[0:NCTX-1];
  always @* begin
    for (r = 0; r < NCTX; r = r + 1) begin
      flight_kept[r] = flight_reg[r] - (retire_of[r] ? retire_charge : {FLIGHT_W{1'b0}});
      flight_more[r] = flight_kept[r] + load_charge;
    end
  end

  // Owed time: the charge in flight less the halves and the engine's progress, never below zero.
  // While halves are counted the unit in the engine is one of them, so its progress counts half,
  // rounded up so that a finished unit owes exactly its combination excess.
  reg [FLIGHT_W-1:0] owed_new[0:NCTX-1];
  reg [FLIGHT_W-1:0] done_of;
  reg                done_round;
  reg [  FLIGHT_W:0] owed_diff;
  always @* begin
    for (r = 0; r < NCTX; r = r + 1) begin
      done_of = (progress_ctx_reg == r[CTX_W-1:0]) ? {{(FLIGHT_W - CHW) {1'b0}}, progress_done_reg} :
                                                     {FLIGHT_W{1'b0}};
      done_round = 1'b0;
      if (half_reg[r] != {FLIGHT_W{1'b0}}) begin
        done_round = done_of[0];
        done_of = {1'b0, done_of[FLIGHT_W-1:1]};
      end

      // Subtract the rounding bit as a fourth operand, so no incrementer precedes the sum
      owed_diff = {1'b0, flight_reg[r]} - {1'b0, half_reg[r]} - {1'b0, done_of} -
                  {{FLIGHT_W{1'b0}}, done_round};
      owed_new[r] = owed_diff[FLIGHT_W] ? {FLIGHT_W{1'b0}} : owed_diff[FLIGHT_W-1:0];
    end
  end

  // Reserved beats in flight take each load from its report register, one cycle after the load.
  // A refund then leaves out the load reported in its own cycle, whose reservation bw_marb adds
  // after the cut, and the dispatch decision stays off the refund sum.
  wire [RESV_W-1:0] resv_added = {{(RESV_W - BEATS_W) {1'b0}}, resv_beats_reg};

  // Cut the held beats after the interval closes, in a cycle without a retire report
  wire refund_now = refund_pend_reg && !ctx_clear[refund_pend_ctx_reg];
  wire cut_now = cut_pend_reg && !refund_pend_reg && !ctx_clear[cut_ctx_reg];
  wire [RESV_W-1:0] cut_held = {{(RESV_W - BEATS_W) {1'b0}}, cut_beats_reg};
  reg [RESV_W-1:0] resv_next [0:NCTX-1];
  always @* begin
    for (r = 0; r < NCTX; r = r + 1) begin
      resv_next[r] = resv_flight_reg[r] + (resv_of_reg[r] ? resv_added : {RESV_W{1'b0}}) -
                     (retire_of[r] ? retire_beats : {RESV_W{1'b0}}) -
                     ((cut_now && (cut_ctx_reg == r[CTX_W-1:0])) ? cut_held : {RESV_W{1'b0}});
    end
  end

  // Refund a retire in the cycle after it, from the registered context, so the report port
  // stays off the refund sum. The sum then already leaves the retired unit out, and the cut of
  // held beats shares the same sum in a cycle without a retire to refund.
  wire [CTX_W-1:0] refund_sel = refund_pend_reg ? refund_pend_ctx_reg : cut_ctx_reg;
  wire [RESV_W-1:0] refund_sum = resv_flight_reg[refund_sel] +
                                 (resv_of_reg[refund_sel] ? resv_added : {RESV_W{1'b0}}) -
                                 (refund_pend_reg ? {RESV_W{1'b0}} : cut_held);

  assign m_resv_valid   = resv_valid_reg;
  assign m_resv_ctx     = resv_ctx_reg;
  assign m_resv_beats   = resv_beats_reg;
  assign m_refund_valid = refund_valid_reg;
  assign m_refund_ctx   = refund_ctx_reg;
  assign m_refund_left  = refund_left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_PICK;
      turn_reg      <= {CTX_W{1'b0}};
      pointer_reg   <= {CTX_W{1'b0}};
      credit_reg    <= 24'd0;
      snap_reg      <= {CORR_W{1'b0}};
      iv_open_reg   <= 1'b0;
      iv_half_reg   <= 1'b0;
      iv_base_reg   <= {`BW_VTX_W{1'b0}};
      work_reg      <= {WORK_W{1'b0}};
      work_live_reg <= 1'b0;
      turn_fresh_reg <= 1'b0;
      out_valid_reg <= 1'b0;
      layer_out_reg <= {NCTX{1'b0}};
      hold_reg[0]   <= 2'd0;
      hold_reg[1]   <= 2'd0;
      half_owner_reg[0] <= {CTX_W{1'b0}};
      half_owner_reg[1] <= {CTX_W{1'b0}};
      half_rows_reg <= 2'b00;
      half_comb_reg[0] <= {FLIGHT_W{1'b0}};
      half_comb_reg[1] <= {FLIGHT_W{1'b0}};
      half_long_reg <= 2'b00;
      half_full_reg <= 2'b00;
      turn_long_reg <= 1'b0;
      for (c = 0; c < NCTX; c = c + 1) begin
        deficit_reg[c] <= {DEF_W{1'b0}};
        pend_reg[c]    <= {CORR_W{1'b0}};
        flight_reg[c]  <= {FLIGHT_W{1'b0}};
        count_reg[c]   <= {COUNT_W{1'b0}};
        resv_flight_reg[c] <= {RESV_W{1'b0}};
      end
      resv_valid_reg   <= 1'b0;
      resv_of_reg      <= {NCTX{1'b0}};
      refund_valid_reg <= 1'b0;
      refund_pend_reg  <= 1'b0;
      refund_pend_ctx_reg <= {CTX_W{1'b0}};
      hold_valid_reg   <= 1'b0;
      hold_ctx_reg     <= {CTX_W{1'b0}};
      hold_beats_reg   <= {BEATS_W{1'b0}};
      cut_pend_reg     <= 1'b0;
      cut_ctx_reg      <= {CTX_W{1'b0}};
      cut_beats_reg    <= {BEATS_W{1'b0}};
      progress_ctx_reg <= {CTX_W{1'b0}};
      for (c = 0; c < NCTX; c = c + 1) begin
        owed_reg[c] <= {FLIGHT_W{1'b0}};
        half_reg[c] <= {FLIGHT_W{1'b0}};
      end
      progress_done_reg <= {CHW{1'b0}};
    end else begin
      // Count the estimate in flight per context
      for (c = 0; c < NCTX; c = c + 1) begin
        flight_reg[c] <= load_of[c] ? flight_more[c] : flight_kept[c];
        if (load_of[c] && !retire_of[c]) begin
          count_reg[c] <= count_reg[c] + 1'b1;
        end else if (retire_of[c] && !load_of[c]) begin
          count_reg[c] <= count_reg[c] - 1'b1;
        end
        resv_flight_reg[c] <= resv_next[c];
      end

      // Take the engine's progress and subtract it and the halves from the charge in flight of
      // its context
      progress_ctx_reg  <= s_progress_ctx;
      progress_done_reg <= s_progress_done;
      for (c = 0; c < NCTX; c = c + 1) begin
        half_reg[c] <= half_next[c];
        owed_reg[c] <= owed_new[c];
      end

      // Register the charge of the turn's queue head. The head after a load is new, so the
      // next load of the turn waits one cycle for its charge, which keeps the queue's read
      // multiplexer out of the deficit arithmetic. The planner keeps every unit's aggregation
      // estimate within LOOKAHEAD, so a charge of LOOKAHEAD or more that the combination estimate
      // set marks a layer whose single group of 32 vertices combines for that long at least.
      turn_charge_reg <= head[`BW_CMDQ_CHARGE];
      turn_comb_reg   <= head[`BW_CMDQ_AGG_BOUND] ? {FLIGHT_W{1'b0}} :
                                                    {4'd0, head[`BW_CMDQ_CHARGE]};
      turn_long_reg   <= !head[`BW_CMDQ_AGG_BOUND] && (head[`BW_CMDQ_CHARGE] >= COMB_LONG[CHW-1:0]);
      turn_fresh_reg  <= q_valid[turn_reg] && !can_go;
      turn_short_reg  <= !hold_valid_reg ? keep :
                         (keep > hold_beats_reg) ? keep - hold_beats_reg : {BEATS_W{1'b0}};

      // Report reservations and refunds one cycle after the load and the retire
      resv_valid_reg   <= can_go;
      resv_ctx_reg     <= turn_reg;
      resv_of_reg      <= load_of;
      resv_beats_reg   <= hold_take ? beats_held : beats;
      refund_pend_reg     <= retire_live;
      refund_pend_ctx_reg <= s_retire_ctx;
      refund_valid_reg    <= refund_now || cut_now;
      refund_ctx_reg      <= refund_sel;
      refund_left_reg  <= (refund_sum[RESV_W-1:BEATS_W] != {(RESV_W - BEATS_W) {1'b0}}) ?
                          {BEATS_W{1'b1}} : refund_sum[BEATS_W-1:0];

      // Hold beats while a read-limited interval stays open, and cut them once it closes
      if (hold_take) begin
        hold_valid_reg <= 1'b1;
        hold_ctx_reg   <= turn_reg;
        hold_beats_reg <= keep;
      end else if (hold_drop) begin
        hold_valid_reg <= 1'b0;
      end
      if (hold_drop) begin
        cut_pend_reg  <= 1'b1;
        cut_ctx_reg   <= hold_ctx_reg;
        cut_beats_reg <= hold_beats_reg;
      end else if (cut_now) begin
        cut_pend_reg <= 1'b0;
      end

      // Mark halves whose interval holds more combination than the floor
      for (k = 0; k < 2; k = k + 1) begin
        half_full_reg[k] <= (half_comb_reg[k] > COMB_LONG);
      end

      // Hold a half just opened until the pipe shows it taken
      for (k = 0; k < 2; k = k + 1) begin
        if (opened && (out_half_reg == k[0])) begin
          hold_reg[k] <= HOLD[1:0];
        end else if (hold_reg[k] != 2'd0) begin
          hold_reg[k] <= hold_reg[k] - 2'd1;
        end
      end

      // Collect retire corrections
      if (retire_take) begin
        pend_reg[s_retire_ctx] <= pend_reg[s_retire_ctx] + retire_corr;
      end

      // Layer barrier
      if (done_valid) begin
        layer_out_reg[done_ctx] <= 1'b0;
      end

      if (out_valid_reg && out_ready) begin
        out_valid_reg <= 1'b0;
      end

      case (state_reg)
        S_PICK: begin
          // Write back the deficit of the turn just ended
          if (work_live_reg) begin
            deficit_reg[turn_reg] <= work_sat;
            work_live_reg <= 1'b0;
          end
          if (pick_any) begin
            turn_reg  <= pick_ctx;
            state_reg <= S_CREDIT;
          end
        end

        S_CREDIT: begin
          work_reg <= {deficit_saved[DEF_W-1], deficit_saved};
          work_live_reg <= 1'b1;
          credit_reg <= credit_of_reg[turn_reg];
          start_credit_reg <= (deficit_saved > 0) ? 24'd0 : credit_of_reg[turn_reg];
          snap_reg <= pend_reg[turn_reg];
          pend_reg[turn_reg] <= (retire_take && (s_retire_ctx == turn_reg)) ?
                                          retire_corr : {CORR_W{1'b0}};
          state_reg <= S_START;
        end

        S_START: begin
          work_reg <= start_sum;
          pointer_reg <= (turn_reg == NCTX[CTX_W-1:0] - 1'b1) ? {CTX_W{1'b0}} : turn_reg + 1'b1;
          state_reg <= S_TURN;
        end

        default: begin
          if (can_go) begin
            out_valid_reg    <= 1'b1;
            out_ctx_reg      <= turn_reg;
            out_entry_reg    <= head;
            out_iv_first_reg <= !iv_open_reg;
            out_iv_close_reg <= iv_ends;
            out_half_reg     <= load_half;
            half_rows_reg[load_half] <= load_rows;
            half_comb_reg[load_half] <= (comb_sum > COMB_LONG) ? COMB_LONG + 1'b1 : comb_sum;
            half_long_reg[load_half] <= (iv_open_reg && half_long_reg[load_half]) || turn_long_reg;
            out_iv_base_reg  <= iv_open_reg ? iv_base_reg : head[`BW_CMDQ_FIRST_VERTEX];
            if (!iv_open_reg) begin
              iv_half_reg <= half_pick;
              iv_base_reg <= head[`BW_CMDQ_FIRST_VERTEX];
              half_owner_reg[half_pick] <= turn_reg;
            end
            iv_open_reg <= !iv_ends;
            // A turn cut short for want of read beats drops the credit it has left, as at the
            // layer end, so the next turn starts with a whole credit. Carried over, the rest
            // would stand in for that credit and lose the context a turn's worth every other
            // round.
            if ((head[`BW_CMDQ_LAYER_LAST] || resv_short) && after_positive) begin
              work_reg <= {WORK_W{1'b0}};
            end else if (refill_now) begin
              work_reg <= def_after + credit_signed;
            end else begin
              work_reg <= def_after;
            end
            if (head[`BW_CMDQ_LAYER_LAST]) begin
              layer_out_reg[turn_reg] <= 1'b1;
            end
            if (end_turn) begin
              state_reg <= S_PICK;
            end
          end else if (refill_wait) begin
            work_reg <= deficit + credit_signed;
          end else if (idle_end) begin
            iv_open_reg <= 1'b0;
            state_reg   <= S_PICK;
          end
        end
      endcase

      // Drop a killed or closed context
      for (c = 0; c < NCTX; c = c + 1) begin
        if (ctx_clear[c]) begin
          deficit_reg[c]   <= {DEF_W{1'b0}};
          pend_reg[c]      <= {CORR_W{1'b0}};
          flight_reg[c]    <= {FLIGHT_W{1'b0}};
          count_reg[c]     <= {COUNT_W{1'b0}};
          resv_flight_reg[c] <= {RESV_W{1'b0}};
          owed_reg[c]      <= {FLIGHT_W{1'b0}};
          half_reg[c]      <= {FLIGHT_W{1'b0}};
          layer_out_reg[c] <= 1'b0;
          if (hold_valid_reg && (hold_ctx_reg == c[CTX_W-1:0])) begin
            hold_valid_reg <= 1'b0;
          end
          if (cut_pend_reg && (cut_ctx_reg == c[CTX_W-1:0])) begin
            cut_pend_reg <= 1'b0;
          end
          if (out_valid_reg && (out_ctx_reg == c[CTX_W-1:0]) && !can_go) begin
            out_valid_reg <= 1'b0;
          end
          if (turn_reg == c[CTX_W-1:0]) begin
            work_live_reg <= 1'b0;
          end
          if ((turn_reg == c[CTX_W-1:0]) && (state_reg != S_PICK)) begin
            state_reg   <= S_PICK;
            iv_open_reg <= 1'b0;
          end
        end
      end
    end
  end

endmodule
