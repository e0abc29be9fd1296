// Input buffer and feature read path
`include "bw_defs.vh"

module bw_gather_read #(
    parameter POSITIONS = 12,
    parameter LOOKUPS   = 16
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [5:0]                             geometry_stride,
    input  wire [$clog2(`BW_GATHER_SLOTS)-1:0]    geometry_mask,

    // Window counts and slot state from the row stage, one slot per entry lane and input lane
    input  wire [15:0]                            windows_open,
    output wire [LOOKUPS*$clog2(`BW_GATHER_SLOTS)-1:0] slots,
    input  wire [LOOKUPS-1:0]                     slots_ok,
    output wire [12:0]                            retire_count,
    output wire [12:0]                            release_count,
    output wire                                   retire_interval,
    output wire                                   retire_half,

    input  wire                                   s_edge_valid,
    output wire                                   s_edge_ready,
    input  wire                                   s_edge_marker,
    input  wire                                   s_edge_drop,
    input  wire [12:0]                            s_edge_windows,
    input  wire [2:0]                             s_edge_count,
    input  wire [`BW_EDGE_LANES*`BW_VTX_W-1:0]    s_edge_src,
    input  wire [`BW_EDGE_LANES*`BW_VOFF_W-1:0]   s_edge_dst,
    input  wire [`BW_EDGE_LANES*16-1:0]           s_edge_coef,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_self,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_run_first,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_run_last,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_dst_first,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_dst_last,
    input  wire                                   s_edge_win_last,
    input  wire [`BW_WUI_W-1:0]                   s_edge_info,

    // Buffer writes from the response queues
    input  wire                                   write0,
    input  wire [$clog2(`BW_GATHER_SLOTS):0]      write0_addr,
    input  wire [`BW_DATA_W-1:0]                  write0_data,
    input  wire                                   write1,
    input  wire [$clog2(`BW_GATHER_SLOTS):0]      write1_addr,
    input  wire [`BW_DATA_W-1:0]                  write1_data,

    output wire                                   m_feat_valid,
    input  wire                                   m_feat_ready,
    output wire                                   m_feat_marker,
    output wire [`BW_BEAT_BYTES*8-1:0]            m_feat_data,
    output wire [2:0]                             m_feat_terms,
    output wire [`BW_AGG_CHUNK_W-1:0]            m_feat_chunk,
    output wire                                   m_feat_chunk_last,
    output wire [`BW_BEAT_TERMS*`BW_VTX_W-1:0]    m_feat_src,
    output wire [`BW_VOFF_W-1:0]                  m_feat_dst,
    output wire [`BW_BEAT_TERMS*16-1:0]           m_feat_coef,
    output wire [`BW_BEAT_TERMS-1:0]              m_feat_self,
    output wire                                   m_feat_run_first,
    output wire                                   m_feat_run_last,
    output wire                                   m_feat_dst_first,
    output wire                                   m_feat_dst_last,
    output wire [`BW_WUI_W-1:0]                   m_feat_info,
    output wire                                   m_feat_pair,
    output wire [`BW_VOFF_W-1:0]                  m_feat_pair_dst,
    output wire [1:0]                             m_feat_pair_terms,
    output wire                                   m_feat_pair_dst_first,
    output wire                                   m_feat_pair_dst_last,
    output wire                                   m_feat_pair_run_last,

    output wire [`BW_NCTX-1:0]                    busy_ctx
);

  localparam LANES     = `BW_EDGE_LANES;
  localparam ENTRIES   = 3;
  localparam AHEAD     = 4;
  localparam EDGE_W    = `BW_VTX_W + `BW_VOFF_W + 16 + 5;
  localparam SLOT_W    = $clog2(`BW_GATHER_SLOTS);
  localparam BUF_W     = SLOT_W + 1;
  localparam BANKS     = `BW_GATHER_BANKS;
  localparam BANK_W    = $clog2(BANKS);
  // Rows of up to a quarter beat go four to a beat, rows of up to a chunk two
  localparam QUARTER_BYTES = `BW_BEAT_BYTES / 4;
  localparam FEAT_BYTES    = `BW_FEAT_BYTES;
  localparam FEAT_SHIFT    = $clog2(FEAT_BYTES);
  localparam CHUNK_INDEX_W = `BW_AGG_CHUNK_W;
  localparam CHUNK_SHIFT   = $clog2(FEAT_BYTES / 64);
  // Memory beats under a chunk at any offset in its first beat
  localparam CHUNK_SPAN    = FEAT_BYTES / 64 + 1;
  localparam WCOUNT_W  = 13;
  localparam INDEX_W   = 4;

  integer i;
  integer j;
  integer k;

  // Edge entries, kept in a ring of three with the head as the oldest
  reg [ENTRIES-1:0]      entry_marker_reg;
  reg [ENTRIES-1:0]      entry_drop_reg;
  reg [ENTRIES-1:0]      entry_dead_reg;
  reg [ENTRIES-1:0]      entry_win_last_reg;
  reg [WCOUNT_W-1:0]     entry_windows_reg [0:ENTRIES-1];
  reg [LANES*EDGE_W-1:0] entry_edges_reg   [0:ENTRIES-1];
  reg [1:0]              entry_max_reg     [0:ENTRIES-1];
  reg [LANES-1:0]        entry_staged_reg    [0:ENTRIES-1];
  reg [`BW_WUI_W-1:0]    entry_info_reg    [0:ENTRIES-1];
  reg [1:0]              head_reg;
  reg [1:0]              count_reg;
  reg [1:0]              next_lane_reg;
  reg [CHUNK_INDEX_W-1:0] chunk_reg;

  // Pack each lane as one edge word
  reg [LANES*EDGE_W-1:0] input_edges;
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      input_edges[i*EDGE_W +: EDGE_W] = {s_edge_src[i*`BW_VTX_W +: `BW_VTX_W], s_edge_dst[i*`BW_VOFF_W +: `BW_VOFF_W],
                                         s_edge_coef[i*16 +: 16], s_edge_self[i], s_edge_run_first[i],
                                         s_edge_run_last[i], s_edge_dst_first[i], s_edge_dst_last[i]};
    end
  end
  // A count of four wraps to lane 3
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] input_lane_max = s_edge_count - 3'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Input register ahead of the entries, so that the row places of a new entry come from registers
  reg                    in_valid_reg;
  reg                    in_marker_reg;
  reg                    in_drop_reg;
  reg                    in_win_last_reg;
  reg [WCOUNT_W-1:0]     in_windows_reg;
  reg [LANES*EDGE_W-1:0] in_edges_reg;
  reg [1:0]              in_max_reg;
  reg [`BW_WUI_W-1:0]    in_info_reg;
  reg                    in_dead_reg;

  // Take a shown edge transfer or plain marker of a killed context at once and drop it, so that
  // entries held up by another context never keep the killed one busy. A dropped win_last
  // transfer adds its window to the next marker, which retires it in stream order.
  reg  [WCOUNT_W-1:0] edge_carry_reg;
  wire   edge_shown_killed = s_edge_valid && ctx_kill[s_edge_info[`BW_WUI_CTX]];
  wire   edge_shown_drop   = edge_shown_killed &&
                             (!s_edge_marker || (!s_edge_drop && (edge_carry_reg == {WCOUNT_W{1'b0}})));
  assign s_edge_ready = rst_n && (edge_shown_drop || !in_valid_reg || count_reg != 2'd3);
  wire   edge_accept  = s_edge_valid && s_edge_ready;
  wire   edge_take    = edge_accept && !edge_shown_drop;
  wire   in_dead      = in_dead_reg || ctx_kill[in_info_reg[`BW_WUI_CTX]];
  wire   in_move      = in_valid_reg && (count_reg != 2'd3);

  // Slot, first buffer beat, byte offset and banks of the row of one edge. Rows over a chunk read
  // the banks of their first chunk here, and the head entry moves them on by its chunk.
  localparam PLACE_W = BANKS + 6 + BUF_W + SLOT_W;

  /* verilator lint_off UNUSEDSIGNAL */
  function [PLACE_W-1:0] place;
    input [EDGE_W-1:0]     edge_word;
    input [`BW_WUI_W-1:0]  info;
    input [5:0]            stride;
    input [SLOT_W-1:0]     mask;
    reg   [SLOT_W-1:0]     row;
    reg   [11:0]           bytes;
    reg   [SLOT_W-1:0]     offset;
    reg   [SLOT_W-1:0]     slot;
    reg   [SLOT_W+5:0]     base_full;
    reg   [11:0]           product;
    reg   [31:0]           x_in;
    reg   [5:0]            shift;
    reg   [12:0]           span_end;
    reg   [2:0]            span;
    reg   [BANKS-1:0]      run;
    reg   [2*BANKS-1:0]    rotated;
    begin
      row       = edge_word[EDGE_W-`BW_VTX_W +: SLOT_W];
      bytes     = info[`BW_D_FMT] ? {info[`BW_D_FLEN_IN], 1'b0} : {1'b0, info[`BW_D_FLEN_IN]};
      // Slots of the second half are offset by half the buffer, as in the row stage
      offset    = info[`BW_WUI_HALF] ? (mask >> 1) + 1'b1 : {SLOT_W{1'b0}};
      slot      = (row + offset) & mask;
      base_full = slot * stride;
      product   = row[5:0] * bytes[5:0];
      x_in      = info[`BW_D_X_IN];
      shift     = product[5:0] + x_in[5:0];
      span_end  = {7'd0, shift} + {1'b0, bytes} + 13'd63;
      span      = (!info[`BW_D_FMT] && bytes <= FEAT_BYTES) ? span_end[8:6] : CHUNK_SPAN[2:0];
      run       = ~({BANKS{1'b1}} << span);
      rotated   = {run, run} << base_full[BANK_W-1:0];
      place     = {rotated[2*BANKS-1:BANKS], shift, base_full[BUF_W-1:0], slot};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Places of the input lanes, and their slots looked up beside those of the entries
  wire [LANES*PLACE_W-1:0] in_place;

  genvar h;
  generate
    for (h = 0; h < LANES; h = h + 1) begin : g_in_place
      assign in_place[h*PLACE_W +: PLACE_W] = place(in_edges_reg[h*EDGE_W +: EDGE_W], in_info_reg,
                                                    geometry_stride, geometry_mask);
      assign slots[(POSITIONS+h)*SLOT_W +: SLOT_W] = in_place[h*PLACE_W +: SLOT_W];
    end
  endgenerate

  // Entries in age order
  wire [1:0] age_entry [0:ENTRIES-1];
  assign age_entry[0] = head_reg;
  assign age_entry[1] = (head_reg == 2'd2) ? 2'd0 : head_reg + 2'd1;
  assign age_entry[2] = (head_reg == 2'd0) ? 2'd2 : head_reg - 2'd1;

  // Layer fields of each entry by age
  reg [ENTRIES-1:0] age_valid;
  reg [ENTRIES-1:0] age_marker;
  reg [ENTRIES-1:0] age_win_last;
  reg [ENTRIES-1:0] age_killed;
  reg [ENTRIES-1:0] age_quad;
  reg [ENTRIES-1:0] age_pair;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ENTRIES-1:0] age_second_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENTRIES-1:0] age_half;
  reg [11:0]        age_bytes       [0:ENTRIES-1];
  reg [`BW_CTX_W-1:0] age_ctx       [0:ENTRIES-1];
  reg [ENTRIES-1:0] age_chain;
  reg [ENTRIES-1:0] age_readable;
  reg [1:0]         age_window      [0:ENTRIES-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [11:0]        age_granules;
  reg [`BW_WUI_W-1:0] age_info;
  /* verilator lint_on UNUSEDSIGNAL */
  always @* begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      age_info           = entry_info_reg[age_entry[k]];
      age_valid[k]       = (k < count_reg);
      age_marker[k]      = entry_marker_reg[age_entry[k]];
      age_win_last[k]    = entry_win_last_reg[age_entry[k]];
      age_ctx[k]         = age_info[`BW_WUI_CTX];
      age_killed[k]      = ctx_kill[age_ctx[k]] || entry_dead_reg[age_entry[k]];
      age_half[k]        = age_info[`BW_WUI_HALF];
      age_bytes[k]       = age_info[`BW_D_FMT] ? {age_info[`BW_D_FLEN_IN], 1'b0} : {1'b0, age_info[`BW_D_FLEN_IN]};
      age_quad[k]        = !age_info[`BW_D_FMT] && (age_bytes[k] <= QUARTER_BYTES);
      age_pair[k]        = !age_info[`BW_D_FMT] && (age_bytes[k] > QUARTER_BYTES) && (age_bytes[k] <= FEAT_BYTES);
      age_granules       = (age_bytes[k] + 12'd15) >> 4;
      // A second destination may join a beat when the padded row is a power of two of granules, so
      // rows of unlike parity fall on disjoint banks of the aggregation buffer
      age_second_ok[k]   = age_quad[k] && !age_info[`BW_WUI_HUB] &&
                           ((age_granules & (age_granules - 12'd1)) == 12'd0);
    end

    // Window of each entry counted from the head window, and whether its rows have all decided
    age_window[0] = 2'd0;
    age_window[1] = {1'b0, age_win_last[0]};
    age_window[2] = {1'b0, age_win_last[0]} + {1'b0, age_win_last[1]};

    // A beat runs on into the next entry only inside one window, and only for rows of up to a quarter beat
    age_chain[0] = 1'b1;
    age_chain[1] = age_quad[0] && age_valid[1] && !age_marker[0] && !age_marker[1] && !age_win_last[0];
    age_chain[2] = age_chain[1] && age_valid[2] && !age_marker[2] && !age_win_last[1];

    // Rows are read ahead only for live entries up to the first marker
    for (k = 0; k < ENTRIES; k = k + 1) begin
      age_readable[k] = age_valid[k] && !age_marker[k] && age_quad[k] &&
                        (windows_open > {14'd0, age_window[k]});
    end
    age_readable[1] = age_readable[1] && !age_marker[0];
    age_readable[2] = age_readable[2] && !age_marker[0] && !age_marker[1];
  end

  // Head entry
  wire [1:0]           head          = age_entry[0];
  wire [`BW_WUI_W-1:0] head_info     = entry_info_reg[head];
  wire                 head_valid    = age_valid[0];
  wire                 head_marker   = age_marker[0];
  wire                 head_killed   = age_killed[0];
  wire                 head_quad     = age_quad[0];
  wire                 head_pair     = age_pair[0];
  wire [11:0]          head_bytes    = age_bytes[0];
  wire [WCOUNT_W-1:0]  head_windows  = entry_windows_reg[head];
  wire                 head_drop     = entry_drop_reg[head];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0]          head_bytes_up = head_bytes + FEAT_BYTES - 1;
  wire [11:0]          chunk_max     = (head_bytes_up >> FEAT_SHIFT) - 12'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                 chunk_last    = head_quad || head_pair || (chunk_reg == chunk_max[CHUNK_INDEX_W-1:0]);
  wire [11:0]          head_left     = head_bytes - ({{(12-CHUNK_INDEX_W){1'b0}}, chunk_reg} << FEAT_SHIFT);
  wire [2:0]           head_limit    = head_quad ? 3'd4 : head_pair ? 3'd2 : 3'd1;
  wire                 windows_met   = windows_open >= {3'd0, head_windows};

  // Row places of every entry lane, formed again each cycle from the entry so that a geometry
  // change reaches them before any window of the new geometry opens, and their slots ready. The
  // ready bits are a cycle old, so the window count that opens an entry is a cycle old as well
  // and a slot is never seen ready from before the fill that its window started.
  reg [PLACE_W-1:0]   place_reg [0:POSITIONS-1];
  reg [POSITIONS-1:0] ready_reg;

  generate
    for (h = 0; h < POSITIONS; h = h + 1) begin : g_place
      assign slots[h*SLOT_W +: SLOT_W] = place_reg[h][SLOT_W-1:0];
    end
  endgenerate

  // Per-position slot, buffer position, byte offset and banks
  reg [POSITIONS-1:0]       position_present;
  reg [POSITIONS-1:0]       position_chain;
  reg [POSITIONS-1:0]       position_staged;
  reg [POSITIONS-1:0]       position_readable;
  reg [POSITIONS-1:0]       position_killed;
  reg [POSITIONS-1:0]       position_ready;
  reg [POSITIONS-1:0]       position_run_last;
  reg [POSITIONS-1:0]       position_parity;
  reg [POSITIONS*BANKS-1:0] position_banks;
  reg [EDGE_W-1:0]          position_edge  [0:POSITIONS-1];
  reg [SLOT_W-1:0]          position_slot  [0:POSITIONS-1];
  reg [BUF_W-1:0]           position_base  [0:POSITIONS-1];
  reg [BUF_W-1:0]           position_start [0:POSITIONS-1];
  reg [5:0]                 position_shift [0:POSITIONS-1];
  reg [INDEX_W-1:0]         position_index [0:POSITIONS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [PLACE_W-1:0]         position_place;
  reg [BANKS-1:0]           position_run;
  reg [2*BANKS-1:0]         position_rotated;
  /* verilator lint_on UNUSEDSIGNAL */
  always @* begin
    for (i = 0; i < POSITIONS; i = i + 1) begin
      k = i / LANES;
      j = i % LANES;
      position_edge[i]     = entry_edges_reg[age_entry[k]][j*EDGE_W +: EDGE_W];
      position_index[i]    = {age_entry[k], j[1:0]};
      position_present[i]  = age_valid[k] && !age_marker[k] && (j <= entry_max_reg[age_entry[k]]) &&
                             (k != 0 || j >= next_lane_reg);
      position_chain[i]    = age_chain[k];
      position_staged[i]     = entry_staged_reg[age_entry[k]][j];
      position_readable[i] = age_readable[k];
      position_killed[i]   = age_killed[k];
      position_run_last[i] = position_edge[i][2];
      position_parity[i]   = position_edge[i][21];
      position_place       = place_reg[age_entry[k]*LANES + j];
      position_ready[i]    = ready_reg[age_entry[k]*LANES + j];
      position_slot[i]     = position_place[SLOT_W-1:0];
      position_base[i]     = position_place[SLOT_W +: BUF_W];
      position_shift[i]    = position_place[SLOT_W+BUF_W +: 6];
      // A row over a chunk reads the chunk of the head entry
      position_start[i]    = position_base[i] +
                             ((age_quad[k] || age_pair[k] || k != 0) ? {BUF_W{1'b0}} :
                              ({{(BUF_W-CHUNK_INDEX_W){1'b0}}, chunk_reg} << CHUNK_SHIFT));
      position_run         = ~({BANKS{1'b1}} << CHUNK_SPAN);
      position_rotated     = {position_run, position_run} << position_start[i][BANK_W-1:0];
      position_banks[i*BANKS +: BANKS] = (age_quad[k] || age_pair[k] || k != 0) ?
                                         position_place[PLACE_W-1 -: BANKS] : position_rotated[2*BANKS-1:BANKS];
    end
  end


  // Room in the read stage
  wire                    r_free;

  // Choose the beat and the rows read ahead. The choice is registered in the read stage, which
  // reads the banks as it moves into the beat stage. Nothing is read while the beat stage is full,
  // so the read data of a waiting beat stays in the bank registers. The choice does not look at the
  // output stage or the kill, which only gate what it chose, to keep both inputs off its path.
  wire                   beat_open = head_valid && !head_marker && (windows_open != 16'd0);
  wire [POSITIONS-1:0]   take;
  wire [2:0]             take_count;
  wire [POSITIONS-1:0]   second_take;
  wire [1:0]             second_count;
  wire [POSITIONS-1:0]   ahead_pick;
  wire [LANES*POSITIONS-1:0] term_pick;
  wire [AHEAD*POSITIONS-1:0] ahead_lane_pick;

  bw_gather_pick #(
    .POSITIONS (POSITIONS),
    .BANKS     (BANKS),
    .AHEAD     (AHEAD),
    .TERMS     (LANES)
  ) u_pick (
    .present      (position_present),
    .chain        (position_chain),
    .staged       (position_staged),
    .ready        (position_ready),
    .readable     (position_readable),
    .banks        (position_banks),
    .run_last     (position_run_last),
    .parity       (position_parity),
    .beat_open    (beat_open),
    .limit        (head_limit),
    .second_ok    (age_second_ok[0]),
    .take         (take),
    .take_count   (take_count),
    .second_take  (second_take),
    .second_count (second_count),
    .term         (term_pick),
    .ahead        (ahead_pick),
    .ahead_lane   (ahead_lane_pick)
  );

  wire [POSITIONS-1:0] take_all   = take | second_take;
  wire                 edge_issue = beat_open && (take_count != 3'd0) && r_free && !head_killed;
  wire [POSITIONS-1:0] ahead      = r_free ? ahead_pick & ~position_killed : {POSITIONS{1'b0}};
  wire [POSITIONS-1:0] fresh_pick = take_all & ~position_staged;
  wire [POSITIONS-1:0] read_pick  = (edge_issue ? fresh_pick : {POSITIONS{1'b0}}) | ahead;

  // Markers, kill items and dropped entries at the head
  wire marker_wait  = head_valid && head_marker && windows_met;
  wire marker_issue = marker_wait && !head_drop && !head_killed && r_free;
  wire marker_drop  = marker_wait && (head_drop || head_killed) && r_free;
  wire edge_drop    = head_valid && !head_marker && head_killed && (!age_win_last[0] || windows_open != 16'd0) &&
                      r_free;

  // Entries the beat empties: the beat takes a prefix of the stream, so they lead
  reg [2:0]         lanes_taken [0:ENTRIES-1];
  reg [ENTRIES-1:0] entry_done;
  reg [1:0]         finished;
  reg [1:0]         new_next_lane;
  reg               window_done;
  always @* begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      lanes_taken[k] = 3'd0;
      for (j = 0; j < LANES; j = j + 1) begin
        lanes_taken[k] = lanes_taken[k] + {2'd0, take_all[k*LANES+j]};
      end
    end
    entry_done[0] = ({1'b0, next_lane_reg} + lanes_taken[0] > {1'b0, entry_max_reg[age_entry[0]]}) && chunk_last;
    entry_done[1] = entry_done[0] && age_valid[1] && (lanes_taken[1] > {1'b0, entry_max_reg[age_entry[1]]});
    entry_done[2] = entry_done[1] && age_valid[2] && (lanes_taken[2] > {1'b0, entry_max_reg[age_entry[2]]});
    finished      = 2'd0;
    new_next_lane = next_lane_reg;
    window_done   = 1'b0;
    if (edge_issue) begin
      if (!entry_done[0]) begin
        new_next_lane = chunk_last ? next_lane_reg + lanes_taken[0][1:0] : next_lane_reg;
      end else if (!entry_done[1]) begin
        finished      = 2'd1;
        new_next_lane = lanes_taken[1][1:0];
        window_done   = age_win_last[0];
      end else if (!entry_done[2]) begin
        finished      = 2'd2;
        new_next_lane = lanes_taken[2][1:0];
        window_done   = age_win_last[1];
      end else begin
        finished      = 2'd3;
        new_next_lane = 2'd0;
        window_done   = age_win_last[2];
      end
    end else if (marker_issue || marker_drop || edge_drop) begin
      finished      = 2'd1;
      new_next_lane = 2'd0;
    end
  end

  wire [1:0] load_entry  = (head_reg + count_reg >= 3'd3) ? head_reg + count_reg - 2'd3 : head_reg + count_reg;

  assign retire_count    = (window_done || (edge_drop && age_win_last[0])) ? 13'd1 :
                           (marker_issue || marker_drop) ? head_windows : 13'd0;
  assign retire_interval = marker_issue && head_info[`BW_WUI_IV_CLOSE];
  assign retire_half     = head_info[`BW_WUI_HALF];

  // Lane fields of the beat, term 0 first, and a second destination from term 2
  reg [LANES*EDGE_W-1:0]  beat_edges;
  reg [LANES*BANK_W-1:0]  beat_banks;
  reg [LANES*6-1:0]       beat_shifts;
  reg [LANES-1:0]         beat_term;
  reg [LANES-1:0]         beat_staged;
  reg [LANES*INDEX_W-1:0] beat_index;
  always @* begin
    beat_edges  = {(LANES*EDGE_W){1'b0}};
    beat_banks  = {(LANES*BANK_W){1'b0}};
    beat_shifts = {(LANES*6){1'b0}};
    beat_term   = {LANES{1'b0}};
    beat_staged = {LANES{1'b0}};
    beat_index  = {(LANES*INDEX_W){1'b0}};
    for (j = 0; j < LANES; j = j + 1) begin
      for (i = 0; i < POSITIONS; i = i + 1) begin
        if (term_pick[j*POSITIONS + i]) begin
          beat_edges[j*EDGE_W +: EDGE_W]   = beat_edges[j*EDGE_W +: EDGE_W] | position_edge[i];
          beat_banks[j*BANK_W +: BANK_W]   = beat_banks[j*BANK_W +: BANK_W] | position_start[i][BANK_W-1:0];
          beat_shifts[j*6 +: 6]            = beat_shifts[j*6 +: 6] | position_shift[i];
          beat_term[j]                     = 1'b1;
          beat_staged[j]                   = beat_staged[j] | position_staged[i];
          beat_index[j*INDEX_W +: INDEX_W] = beat_index[j*INDEX_W +: INDEX_W] | position_index[i];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      entry_marker_reg   <= {ENTRIES{1'b0}};
      entry_drop_reg     <= {ENTRIES{1'b0}};
      entry_win_last_reg <= {ENTRIES{1'b0}};
      head_reg         <= 2'd0;
      count_reg        <= 2'd0;
      in_valid_reg     <= 1'b0;
      in_dead_reg      <= 1'b0;
      entry_dead_reg   <= {ENTRIES{1'b0}};
      edge_carry_reg   <= {WCOUNT_W{1'b0}};
      ready_reg        <= {POSITIONS{1'b0}};
      next_lane_reg    <= 2'd0;
      chunk_reg        <= {CHUNK_INDEX_W{1'b0}};
      for (k = 0; k < ENTRIES; k = k + 1) begin
        entry_staged_reg[k]  <= {LANES{1'b0}};
        entry_max_reg[k]     <= 2'd0;
        entry_windows_reg[k] <= {WCOUNT_W{1'b0}};
      end
    end else begin
      // Mark rows read ahead as staged
      for (i = 0; i < POSITIONS; i = i + 1) begin
        if (ahead[i]) begin
          entry_staged_reg[position_index[i][INDEX_W-1:2]][position_index[i][1:0]] <= 1'b1;
        end
      end

      // Advance the head past the entries that left, then take a new transfer into the free entry
      head_reg      <= (head_reg + finished >= 3'd3) ? head_reg + finished - 2'd3 : head_reg + finished;
      count_reg     <= count_reg - finished + {1'b0, in_move};
      next_lane_reg <= new_next_lane;
      if (edge_issue && !chunk_last) begin
        chunk_reg <= chunk_reg + 1'b1;
      end else if (edge_issue || finished != 2'd0) begin
        chunk_reg <= {CHUNK_INDEX_W{1'b0}};
      end
      // Take a transfer into the input register, and move it into the free entry
      if (edge_accept && edge_shown_drop && !s_edge_marker && s_edge_win_last) begin
        edge_carry_reg <= edge_carry_reg + 1'b1;
      end else if (edge_take && s_edge_marker) begin
        edge_carry_reg <= {WCOUNT_W{1'b0}};
      end
      if (edge_take) begin
        in_valid_reg    <= 1'b1;
        in_marker_reg   <= s_edge_marker;
        in_drop_reg     <= s_edge_marker && (s_edge_drop || edge_shown_killed);
        in_win_last_reg <= s_edge_win_last && !s_edge_marker;
        in_windows_reg  <= s_edge_marker ? s_edge_windows + edge_carry_reg : {WCOUNT_W{1'b0}};
        in_edges_reg    <= input_edges;
        in_max_reg      <= s_edge_marker ? 2'd0 : input_lane_max[1:0];
        in_info_reg     <= s_edge_info;
      end else if (in_move) begin
        in_valid_reg <= 1'b0;
      end
      // Keep a killed entry dead after a reopen, so that it is still dropped and never keeps
      // its context busy once the kill has been seen
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (ctx_kill[entry_info_reg[k][`BW_WUI_CTX]]) begin
          entry_dead_reg[k] <= 1'b1;
        end
      end
      in_dead_reg <= edge_take ? edge_shown_killed : in_dead;
      if (in_move) begin
        entry_dead_reg[load_entry]     <= in_dead;
        entry_marker_reg[load_entry]   <= in_marker_reg;
        entry_drop_reg[load_entry]     <= in_drop_reg;
        entry_win_last_reg[load_entry] <= in_win_last_reg;
        entry_windows_reg[load_entry]  <= in_windows_reg;
        entry_edges_reg[load_entry]    <= in_edges_reg;
        entry_max_reg[load_entry]      <= in_max_reg;
        entry_info_reg[load_entry]     <= in_info_reg;
        entry_staged_reg[load_entry]   <= {LANES{1'b0}};
      end

      // Look up the slots of every entry lane again, and of the transfer moving in
      for (k = 0; k < ENTRIES; k = k + 1) begin
        for (j = 0; j < LANES; j = j + 1) begin
          ready_reg[k*LANES+j] <= (in_move && load_entry == k[1:0]) ? slots_ok[POSITIONS+j] : slots_ok[k*LANES+j];
        end
      end

    end
  end

  // Place the rows of every entry lane, a moving transfer from its own lanes
  always @(posedge clk) begin
    for (k = 0; k < ENTRIES; k = k + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        if (in_move && load_entry == k[1:0]) begin
          place_reg[k*LANES+j] <= in_place[j*PLACE_W +: PLACE_W];
        end else begin
          place_reg[k*LANES+j] <= place(entry_edges_reg[k][j*EDGE_W +: EDGE_W], entry_info_reg[k],
                                        geometry_stride, geometry_mask);
        end
      end
    end
  end

  // Hand the choice to the read stage, with the position fields flattened
  wire                         r_enter = edge_issue || marker_issue || (ahead != {POSITIONS{1'b0}}) ||
                                         (retire_count != 13'd0);
  reg  [POSITIONS*BUF_W-1:0]   choice_start;
  reg  [POSITIONS*INDEX_W-1:0] choice_index;
  reg  [POSITIONS*6-1:0]       choice_shift;
  reg  [ENTRIES*8-1:0]         choice_bytes;
  reg  [ENTRIES*`BW_CTX_W-1:0] choice_ctx;
  always @* begin
    for (i = 0; i < POSITIONS; i = i + 1) begin
      choice_start[i*BUF_W +: BUF_W]     = position_start[i];
      choice_index[i*INDEX_W +: INDEX_W] = position_index[i];
      choice_shift[i*6 +: 6]             = position_shift[i];
    end
    for (k = 0; k < ENTRIES; k = k + 1) begin
      choice_bytes[k*8 +: 8]                 = age_bytes[k][7:0];
      choice_ctx[k*`BW_CTX_W +: `BW_CTX_W]   = age_ctx[k];
    end
  end

  wire [`BW_NCTX-1:0] stage_busy;

  bw_gather_stage #(
    .POSITIONS (POSITIONS),
    .ENTRIES   (ENTRIES),
    .AHEAD     (AHEAD)
  ) u_stage (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ctx_kill              (ctx_kill),
    .free                  (r_free),
    .enter                 (r_enter),
    .choice_load           (edge_issue || marker_issue),
    .choice_marker         (marker_issue),
    .choice_release        (retire_count),
    .choice_read           (read_pick),
    .choice_banks          (position_banks),
    .choice_start          (choice_start),
    .choice_ahead_lane     (ahead_lane_pick),
    .choice_ahead          (ahead),
    .choice_index          (choice_index),
    .choice_shift          (choice_shift),
    .choice_bytes          (choice_bytes),
    .choice_ctx            (choice_ctx),
    .choice_terms          (take_count),
    .choice_quad           (head_quad),
    .choice_pair           (head_pair),
    .choice_info           (head_info),
    .choice_chunk          (chunk_reg),
    .choice_chunk_last     (chunk_last),
    .choice_left           (head_left),
    .choice_second         (second_count),
    .choice_edges          (beat_edges),
    .choice_beat_banks     (beat_banks),
    .choice_shifts         (beat_shifts),
    .choice_term           (beat_term),
    .choice_staged         (beat_staged),
    .choice_beat_index     (beat_index),
    .release_count         (release_count),
    .write0                (write0),
    .write0_addr           (write0_addr),
    .write0_data           (write0_data),
    .write1                (write1),
    .write1_addr           (write1_addr),
    .write1_data           (write1_data),
    .m_feat_valid          (m_feat_valid),
    .m_feat_ready          (m_feat_ready),
    .m_feat_marker         (m_feat_marker),
    .m_feat_data           (m_feat_data),
    .m_feat_terms          (m_feat_terms),
    .m_feat_chunk          (m_feat_chunk),
    .m_feat_chunk_last     (m_feat_chunk_last),
    .m_feat_src            (m_feat_src),
    .m_feat_dst            (m_feat_dst),
    .m_feat_coef           (m_feat_coef),
    .m_feat_self           (m_feat_self),
    .m_feat_run_first      (m_feat_run_first),
    .m_feat_run_last       (m_feat_run_last),
    .m_feat_dst_first      (m_feat_dst_first),
    .m_feat_dst_last       (m_feat_dst_last),
    .m_feat_info           (m_feat_info),
    .m_feat_pair           (m_feat_pair),
    .m_feat_pair_dst       (m_feat_pair_dst),
    .m_feat_pair_terms     (m_feat_pair_terms),
    .m_feat_pair_dst_first (m_feat_pair_dst_first),
    .m_feat_pair_dst_last  (m_feat_pair_dst_last),
    .m_feat_pair_run_last  (m_feat_pair_run_last),
    .busy_ctx              (stage_busy)
  );

  // Contexts with an edge or marker in flight. A dropped marker carries no data and may arrive after
  // its context was quiesced, so it does not hold the context busy.
  reg [`BW_NCTX-1:0] busy_next;
  always @* begin
    busy_next = stage_busy;
    if (in_valid_reg && !in_drop_reg && !in_dead) begin
      busy_next[in_info_reg[`BW_WUI_CTX]] = 1'b1;
    end
    for (k = 0; k < ENTRIES; k = k + 1) begin
      if (age_valid[k] && !entry_drop_reg[age_entry[k]] && !age_killed[k]) begin
        busy_next[age_ctx[k]] = 1'b1;
      end
    end
  end

  assign busy_ctx = busy_next;

  // Reads for the bound checker, held with the read stage that issues them
  /* verilator lint_off UNUSEDSIGNAL */
  reg [POSITIONS*SLOT_W-1:0]     check_slot;
  reg [POSITIONS*BUF_W-1:0]      check_base;
  reg [POSITIONS*6-1:0]          check_shift;
  reg [POSITIONS*12-1:0]         check_bytes;
  reg [POSITIONS*`BW_VTX_W-1:0]  check_row;
  reg [POSITIONS*`BW_CTX_W-1:0]  check_ctx;
  reg [POSITIONS-1:0]            check_half;
  reg [CHUNK_INDEX_W-1:0]        check_chunk;
  always @(posedge clk) begin
    if (r_free) begin
      for (i = 0; i < POSITIONS; i = i + 1) begin
        check_slot[i*SLOT_W +: SLOT_W]           <= position_slot[i];
        check_base[i*BUF_W +: BUF_W]             <= position_base[i];
        check_shift[i*6 +: 6]                    <= position_shift[i];
        check_bytes[i*12 +: 12]                  <= age_bytes[i/LANES];
        check_row[i*`BW_VTX_W +: `BW_VTX_W]      <= position_edge[i][EDGE_W-1 -: `BW_VTX_W];
        check_ctx[i*`BW_CTX_W +: `BW_CTX_W]      <= age_ctx[i/LANES];
        check_half[i]                            <= age_half[i/LANES];
      end
      check_chunk <= (head_quad || head_pair) ? {CHUNK_INDEX_W{1'b0}} : chunk_reg;
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
