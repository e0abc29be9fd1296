// Edge unit row pass
`include "bw_defs.vh"

module bw_edge_rows #(
    parameter SLOT_W       = 3,
    parameter [8:0] ROWIDX_BEATS = 9'd264,
    parameter ADDR_W       = 12
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Work unit whose rows go next into the row queue
    input  wire                                   s_valid,
    output wire                                   s_ready,
    output wire                                   s_own,
    input  wire [SLOT_W-1:0]                      s_slot,
    input  wire [3:0]                             s_entry,
    input  wire [`BW_WUI_W-1:0]                   s_info,

    // Claims of a half dropped when an interval opens
    input  wire [1:0]                             clear,

    // Copy of the rowidx slot RAM
    output wire                                   rowidx_re,
    input  wire                                   rowidx_ready,
    output wire [ADDR_W-1:0]                      rowidx_raddr,
    input  wire [`BW_DATA_W-1:0]                  rowidx_rdata,

    // Row queue
    output wire                                   start_push,
    output wire [3:0]                             start_entry,
    output wire [`BW_WUI_W-1:0]                   start_info,
    input  wire                                   start_ready,
    output reg                                    row_push,
    output reg  [2:0]                             row_push_count,
    output reg  [`BW_EDGE_LANES*27-1:0]           row_push_items,
    output wire [`BW_CTX_W-1:0]                   row_push_ctx,
    input  wire                                   row_space,

    // Release of the unit's window
    output wire                                   release_push,
    output wire [SLOT_W-1:0]                      release_slot,
    output wire [3:0]                             release_entry,
    input  wire                                   release_ready,

    output wire                                   done,
    output wire                                   owner_valid,
    output wire [SLOT_W-1:0]                      owner_slot,
    output reg  [`BW_NCTX-1:0]                    busy
);

  localparam LANES   = 16;
  localparam GROUP   = `BW_EDGE_LANES;
  localparam CLAIMS  = `BW_GATHER_SLOTS / 2;
  localparam CLAIM_W = $clog2(CLAIMS);
  localparam ROW_W   = `BW_VTX_W;

  localparam S_IDLE = 3'd0;
  localparam S_RUN  = 3'd1;
  localparam S_HALT = 3'd2;
  localparam S_LAST = 3'd3;
  localparam S_END  = 3'd4;

  integer i;
  integer j;

  `include "bw_edge_height.vh"

  // Take the rows of a single-window unit, as the scan's single-window pass takes its edges
  assign s_own = single_window(s_info);

  reg [2:0]            state_reg;
  reg [SLOT_W-1:0]     slot_reg;
  reg [3:0]            entry_reg;
  reg [`BW_CTX_W-1:0]  ctx_reg;
  reg                  half_reg;
  reg [23:0]           nv_reg;
  reg [23:0]           first_v_reg;
  reg [10:0]           num_v_reg;
  reg [3:0]            lane0_reg;
  reg [13:0]           lane_end_reg;
  reg [9:0]            beats_reg;
  reg [6:0]            chunks_reg;
  reg [9:0]            beat_reg;
  reg [6:0]            chunk_reg;
  reg                  first_reg;

  wire in_beats  = (beat_reg != beats_reg);
  wire in_chunks = (chunk_reg != chunks_reg);

  // Edge range of the unit within its rowidx beats
  // Only the lane of the first edge within its beat is needed from the offsets
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] start_first  = s_info[`BW_WUI_FIRST_EDGE];
  wire [31:0] start_rowidx = s_info[`BW_D_ROWIDX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0]  start_lane   = start_rowidx[5:2] + start_first[3:0];
  wire [12:0] start_edges  = s_info[`BW_WUI_NUM_EDGE];
  wire [13:0] start_end    = {10'd0, start_lane} + {1'b0, start_edges};
  wire [10:0] start_num_v  = s_info[`BW_WUI_NUM_VERTEX];
  wire        start_self   = s_info[`BW_D_SELF] && (start_num_v != 11'd0);

  reg [`BW_NCTX-1:0] kill_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      kill_reg <= {`BW_NCTX{1'b0}};
    end else begin
      kill_reg <= ctx_kill;
    end
  end

  wire killed = kill_reg[ctx_reg];

  assign s_ready      = rst_n && (state_reg == S_IDLE) && start_ready;
  wire   take         = s_valid && s_ready;
  assign start_push   = take;
  assign start_entry  = s_entry;
  assign start_info   = s_info;
  assign owner_valid  = (state_reg != S_IDLE);
  assign owner_slot   = slot_reg;
  assign row_push_ctx = ctx_reg;

  // Claims bitmap of each half
  reg [CLAIMS-1:0] claims_reg [0:1];

  // Stage: the new rows of one beat, taken four at a time
  reg               stage_valid_reg;
  reg [LANES-1:0]   stage_mask_reg;
  reg [ROW_W-1:0]   stage_row_reg [0:LANES-1];

  // Beat read a cycle ago, and a beat that waits for the stage
  reg               read_pending_reg;
  reg [9:0]         read_beat_reg;
  reg               wait_valid_reg;
  reg [9:0]         wait_beat_reg;
  reg [`BW_DATA_W-1:0] wait_data_reg;

  // Group held back so that the unit's last row can carry the window end
  reg               held_valid_reg;
  reg [2:0]         held_count_reg;
  reg [ROW_W-1:0]   held_row_reg [0:GROUP-1];

  // Rows left over from earlier beats, so that every transfer but a window's last holds four
  reg [1:0]         left_count_reg;
  reg [ROW_W-1:0]   left_row_reg [0:GROUP-2];

  // The left-over rows and the lowest new rows of the stage, up to four
  reg [LANES-1:0] pick_mask;
  reg [2:0]       pick_count;
  reg [ROW_W-1:0] pick_row [0:GROUP-1];
  reg [4:0]       stage_left;
  reg [2:0]       room;
  always @* begin
    pick_mask  = {LANES{1'b0}};
    pick_count = {1'b0, left_count_reg};
    room       = GROUP[2:0] - {1'b0, left_count_reg};
    stage_left = 5'd0;
    for (j = 0; j < GROUP; j = j + 1) begin
      pick_row[j] = {ROW_W{1'b1}};
    end
    for (j = 0; j < GROUP - 1; j = j + 1) begin
      if (j < left_count_reg) begin
        pick_row[j] = left_row_reg[j];
      end
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (stage_valid_reg && stage_mask_reg[i]) begin
        stage_left = stage_left + 5'd1;
        if (pick_count != GROUP[2:0]) begin
          pick_mask[i]              = 1'b1;
          pick_row[pick_count[1:0]] = stage_row_reg[i];
          pick_count                = pick_count + 3'd1;
        end
      end
    end
  end

  // Sort the group: compare-exchange of lanes 0-1 and 2-3, 0-2 and 1-3, then 1-2. Unused lanes
  // hold all ones, so they sort last.
  reg [ROW_W-1:0] sort_a [0:GROUP-1];
  reg [ROW_W-1:0] sort_b [0:GROUP-1];
  reg [ROW_W-1:0] sort_c [0:GROUP-1];
  always @* begin
    sort_a[0] = (pick_row[0] < pick_row[1]) ? pick_row[0] : pick_row[1];
    sort_a[1] = (pick_row[0] < pick_row[1]) ? pick_row[1] : pick_row[0];
    sort_a[2] = (pick_row[2] < pick_row[3]) ? pick_row[2] : pick_row[3];
    sort_a[3] = (pick_row[2] < pick_row[3]) ? pick_row[3] : pick_row[2];
    sort_b[0] = (sort_a[0] < sort_a[2]) ? sort_a[0] : sort_a[2];
    sort_b[2] = (sort_a[0] < sort_a[2]) ? sort_a[2] : sort_a[0];
    sort_b[1] = (sort_a[1] < sort_a[3]) ? sort_a[1] : sort_a[3];
    sort_b[3] = (sort_a[1] < sort_a[3]) ? sort_a[3] : sort_a[1];
    sort_c[0] = sort_b[0];
    sort_c[1] = (sort_b[1] < sort_b[2]) ? sort_b[1] : sort_b[2];
    sort_c[2] = (sort_b[1] < sort_b[2]) ? sort_b[2] : sort_b[1];
    sort_c[3] = sort_b[3];
  end

  // A group moves into the held register, and the held group goes to the queue
  // A full group moves on, and fewer rows than a group wait for the next beat. The last rows of the
  // unit move on as a short group once nothing more can come.
  wire stage_some   = stage_valid_reg && (stage_mask_reg != {LANES{1'b0}});
  wire group_full   = (pick_count == GROUP[2:0]);
  wire input_over   = !in_beats && !in_chunks && !read_pending_reg && !wait_valid_reg;
  wire group_tail   = !group_full && (pick_count != 3'd0) && input_over;
  wire group_move   = (state_reg == S_RUN) && (group_full || group_tail) && (!held_valid_reg || row_space);
  wire group_absorb = (state_reg == S_RUN) && stage_some && !group_full && !input_over;
  wire stage_free   = !stage_some || (group_move && ({2'b00, stage_left} <= {4'd0, room})) || group_absorb;

  // Beat entering the stage: a waiting beat, the beat read a cycle ago, or a chunk of self rows
  wire from_wait = wait_valid_reg;
  wire from_read = !wait_valid_reg && read_pending_reg;
  wire from_self = !wait_valid_reg && !read_pending_reg && !in_beats && in_chunks;
  wire load      = (state_reg == S_RUN) && stage_free && (from_wait || from_read || from_self);

  wire [`BW_DATA_W-1:0] load_data = from_wait ? wait_data_reg : rowidx_rdata;
  wire [9:0]            load_beat = from_wait ? wait_beat_reg : read_beat_reg;

  // Read the next beat while nothing else waits for the stage after this cycle
  wire waiting_after = (wait_valid_reg || read_pending_reg) && !load;
  assign rowidx_re    = (state_reg == S_RUN) && in_beats && rowidx_ready && !waiting_after &&
                        !(wait_valid_reg && read_pending_reg);
  localparam [31:0] BEATS_WORD = {23'd0, ROWIDX_BEATS};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] raddr_word = {{(32-SLOT_W){1'b0}}, slot_reg} * BEATS_WORD + {22'd0, beat_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  assign rowidx_raddr = raddr_word[ADDR_W-1:0];

  // Candidate rows of the entering beat
  reg [LANES-1:0] cand_valid;
  reg [ROW_W-1:0] cand_row [0:LANES-1];
  reg [13:0]      lane_pos;
  reg [10:0]      self_pos;
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_pos = {load_beat, 4'd0} + i[13:0];
      self_pos = {chunk_reg, 4'd0} + i[10:0];
      if (from_self) begin
        cand_valid[i] = (self_pos < num_v_reg);
        cand_row[i]   = first_v_reg + {13'd0, self_pos};
      end else begin
        cand_valid[i] = (lane_pos >= {10'd0, lane0_reg}) && (lane_pos < lane_end_reg);
        cand_row[i]   = load_data[i*32 +: ROW_W];
      end
    end
  end

  // A row at or above nv stops the pass before it, and the scan reports the fault
  reg [LANES-1:0] bad;
  reg [LANES-1:0] ahead_ok;
  reg             seen_bad;
  always @* begin
    seen_bad = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      bad[i]      = cand_valid[i] && !from_self &&
                    ((load_data[i*32 +: 32] >= {8'd0, nv_reg}));
      ahead_ok[i] = cand_valid[i] && !seen_bad && !bad[i];
      seen_bad    = seen_bad || bad[i];
    end
  end

  // New rows: not claimed by the interval and not repeated in the beat, and the unit's first row
  reg [LANES-1:0] fresh;
  reg [LANES-1:0] dup;
  reg             first_taken;
  always @* begin
    first_taken = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      dup[i] = 1'b0;
      for (j = 0; j < LANES; j = j + 1) begin
        if ((j < i) && ahead_ok[j] && (cand_row[j][CLAIM_W-1:0] == cand_row[i][CLAIM_W-1:0])) begin
          dup[i] = 1'b1;
        end
      end
      fresh[i] = ahead_ok[i] && !dup[i] &&
                 (!claims_reg[half_reg][cand_row[i][CLAIM_W-1:0]] || (first_reg && !first_taken));
      first_taken = first_taken || ahead_ok[i];
    end
  end

  reg [CLAIMS-1:0] claims_set;
  always @* begin
    claims_set = {CLAIMS{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      if (fresh[i]) begin
        claims_set[cand_row[i][CLAIM_W-1:0]] = 1'b1;
      end
    end
  end

  // Queue writes: a held group, the last group with the window end, or the end item
  wire last_ready = (state_reg == S_LAST) && row_space && (!held_valid_reg || release_ready);
  wire end_push   = (state_reg == S_END) && row_space;
  wire run_done   = input_over && !stage_some && (left_count_reg == 2'd0);

  assign release_push  = last_ready && held_valid_reg && !killed;
  assign release_slot  = slot_reg;
  assign release_entry = entry_reg;
  assign done          = end_push;

  always @* begin
    row_push       = 1'b0;
    row_push_count = held_count_reg;
    row_push_items = {(GROUP*27){1'b0}};
    for (j = 0; j < GROUP; j = j + 1) begin
      row_push_items[j*27 +: 27] = {(j == 0), 1'b0, held_row_reg[j], 1'b0};
    end
    if (group_move && held_valid_reg) begin
      row_push = 1'b1;
    end
    if (last_ready && held_valid_reg && !killed) begin
      row_push = 1'b1;
      for (j = 0; j < GROUP; j = j + 1) begin
        if (j[2:0] == held_count_reg - 3'd1) begin
          row_push_items[j*27] = 1'b1;
        end
      end
    end
    if (end_push) begin
      row_push       = 1'b1;
      row_push_count = 3'd1;
      row_push_items = {{((GROUP-1)*27){1'b0}}, 2'b11, 25'd0};
    end
  end

  always @* begin
    busy = {`BW_NCTX{1'b0}};
    if (state_reg != S_IDLE) begin
      busy[ctx_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg        <= S_IDLE;
      stage_valid_reg  <= 1'b0;
      read_pending_reg <= 1'b0;
      wait_valid_reg   <= 1'b0;
      held_valid_reg   <= 1'b0;
      left_count_reg   <= 2'd0;
      claims_reg[0]    <= {CLAIMS{1'b0}};
      claims_reg[1]    <= {CLAIMS{1'b0}};
    end else begin
      read_pending_reg <= rowidx_re;
      if (rowidx_re) begin
        read_beat_reg <= beat_reg;
        beat_reg      <= beat_reg + 10'd1;
      end

      // Keep a beat that arrives while the stage is full
      if (read_pending_reg && (wait_valid_reg || !load) && (state_reg == S_RUN)) begin
        wait_valid_reg <= 1'b1;
        wait_data_reg  <= rowidx_rdata;
        wait_beat_reg  <= read_beat_reg;
      end else if (load && from_wait) begin
        wait_valid_reg <= 1'b0;
      end

      if (load) begin
        stage_valid_reg <= 1'b1;
        stage_mask_reg  <= fresh;
        for (i = 0; i < LANES; i = i + 1) begin
          stage_row_reg[i] <= cand_row[i];
        end
        claims_reg[half_reg] <= claims_reg[half_reg] | claims_set;
        if (cand_valid != {LANES{1'b0}}) begin
          first_reg <= 1'b0;
        end
        if (from_self) begin
          chunk_reg <= chunk_reg + 7'd1;
        end
      end else if (group_move || group_absorb) begin
        stage_mask_reg <= stage_mask_reg & ~pick_mask;
      end

      if (group_move) begin
        held_valid_reg <= 1'b1;
        held_count_reg <= pick_count;
        left_count_reg <= 2'd0;
        for (j = 0; j < GROUP; j = j + 1) begin
          held_row_reg[j] <= sort_c[j];
        end
      end
      if (group_absorb) begin
        left_count_reg <= pick_count[1:0];
        for (j = 0; j < GROUP - 1; j = j + 1) begin
          left_row_reg[j] <= pick_row[j];
        end
      end

      for (i = 0; i < 2; i = i + 1) begin
        if (clear[i]) begin
          claims_reg[i] <= {CLAIMS{1'b0}};
        end
      end

      case (state_reg)
        S_IDLE: begin
          if (take) begin
            state_reg    <= S_RUN;
            slot_reg     <= s_slot;
            entry_reg    <= s_entry;
            ctx_reg      <= s_info[`BW_WUI_CTX];
            half_reg     <= s_info[`BW_WUI_HALF];
            nv_reg       <= s_info[`BW_D_NV];
            first_v_reg  <= s_info[`BW_WUI_FIRST_VERTEX];
            num_v_reg    <= start_num_v;
            lane0_reg    <= start_lane;
            lane_end_reg <= start_end;
            beats_reg    <= (start_edges == 13'd0) ? 10'd0 : start_end[13:4] + {9'd0, (start_end[3:0] != 4'd0)};
            chunks_reg   <= start_self ? (start_num_v[10:4] + {6'd0, (start_num_v[3:0] != 4'd0)}) : 7'd0;
            beat_reg     <= 10'd0;
            chunk_reg    <= 7'd0;
            first_reg    <= 1'b1;
            stage_valid_reg  <= 1'b0;
            wait_valid_reg   <= 1'b0;
            held_valid_reg   <= 1'b0;
            left_count_reg   <= 2'd0;
          end
        end
        S_RUN: begin
          if (load && (bad != {LANES{1'b0}})) begin
            state_reg <= S_HALT;
          end else if (run_done) begin
            state_reg <= S_LAST;
          end
        end
        S_LAST: begin
          if (last_ready) begin
            held_valid_reg <= 1'b0;
            state_reg      <= S_END;
          end
        end
        S_END: begin
          if (end_push) begin
            state_reg <= S_IDLE;
          end
        end
        default: begin
        end
      endcase

      // Leave a killed unit with its end item, so the row queue moves on to the next unit
      if (killed && ((state_reg == S_RUN) || (state_reg == S_HALT) || (state_reg == S_LAST))) begin
        state_reg       <= S_END;
        stage_valid_reg <= 1'b0;
        wait_valid_reg  <= 1'b0;
        held_valid_reg  <= 1'b0;
        left_count_reg  <= 2'd0;
      end
    end
  end

endmodule
