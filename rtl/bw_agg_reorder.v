// BF16 run reorder window
`include "bw_defs.vh"

module bw_agg_reorder #(
    parameter ENTRIES = 32
) (
    input wire clk,
    input wire rst_n,

    input wire [`BW_NCTX-1:0] ctx_kill,

    // Feature stream in edge order
    input  wire                         s_valid,
    output wire                         s_ready,
    input  wire                         s_marker,
    input  wire [ `BW_BEAT_BYTES*8-1:0] s_data,
    input  wire [                  2:0] s_terms,
    input  wire [  `BW_AGG_CHUNK_W-1:0] s_chunk,
    input  wire                         s_chunk_last,
    input  wire [       `BW_VOFF_W-1:0] s_dst,
    input  wire [`BW_BEAT_TERMS*16-1:0] s_coef,
    input  wire [   `BW_BEAT_TERMS-1:0] s_self,
    input  wire                         s_run_first,
    input  wire                         s_run_last,
    input  wire                         s_dst_first,
    input  wire                         s_dst_last,
    input  wire [        `BW_WUI_W-1:0] s_info,
    input  wire                         s_pair,
    input  wire [       `BW_VOFF_W-1:0] s_pair_dst,
    input  wire [                  1:0] s_pair_terms,
    input  wire                         s_pair_dst_first,
    input  wire                         s_pair_dst_last,
    input  wire                         s_pair_run_last,

    // Feature stream with up to three BF16 runs interleaved
    output wire                         m_valid,
    input  wire                         m_ready,
    output wire                         m_marker,
    output wire [ `BW_BEAT_BYTES*8-1:0] m_data,
    output wire [                  2:0] m_terms,
    output wire [  `BW_AGG_CHUNK_W-1:0] m_chunk,
    output wire                         m_chunk_last,
    output wire [       `BW_VOFF_W-1:0] m_dst,
    output wire [`BW_BEAT_TERMS*16-1:0] m_coef,
    output wire [   `BW_BEAT_TERMS-1:0] m_self,
    output wire                         m_run_first,
    output wire                         m_run_last,
    output wire                         m_dst_first,
    output wire                         m_dst_last,
    output wire [        `BW_WUI_W-1:0] m_info,
    output wire                         m_pair,
    output wire [       `BW_VOFF_W-1:0] m_pair_dst,
    output wire [                  1:0] m_pair_terms,
    output wire                         m_pair_dst_first,
    output wire                         m_pair_dst_last,
    output wire                         m_pair_run_last,
    output wire [                  1:0] m_track,

    // Contexts with items in the window
    output wire [`BW_NCTX-1:0] busy
);

  localparam PTR_W = $clog2(ENTRIES);
  localparam TRACKS = 3;
  localparam TRACK_W = 2;
  localparam CHUNK_BITS = `BW_BEAT_BYTES * 4;

  // Window entry fields
  localparam POS_DATA = 0;
  localparam POS_DST = POS_DATA + CHUNK_BITS;
  localparam POS_COEF = POS_DST + `BW_VOFF_W;
  localparam POS_SELF = POS_COEF + 16;
  localparam POS_CHUNK = POS_SELF + 1;
  localparam POS_CHUNK_LAST = POS_CHUNK + 1;
  localparam POS_RUN_FIRST = POS_CHUNK_LAST + 1;
  localparam POS_RUN_LAST = POS_RUN_FIRST + 1;
  localparam POS_DST_FIRST = POS_RUN_LAST + 1;
  localparam POS_DST_LAST = POS_DST_FIRST + 1;
  localparam ENTRY_W = POS_DST_LAST + 1;

  // Output buffer, deep enough to read one entry per cycle without looking at m_ready
  localparam OUT_DEPTH = 3;
  localparam [1:0] OUT_FULL = 2'd3;

  localparam [`BW_FLEN_W-1:0] TWO_CHUNKS = `BW_LANES;

  integer t;

  // Window pointers, one bit wider than an index
  reg [PTR_W:0] write_ptr_reg;
  reg [PTR_W:0] free_ptr_reg;
  reg [PTR_W:0] free_ptr_next;
  reg [ENTRIES-1:0] end_reg;
  reg [ENTRIES-1:0] term_end_reg;
  reg [`BW_WUI_W-1:0] info_reg;

  // Run starts in stream order
  reg [PTR_W:0] start_ptr_reg[0:ENTRIES-1];
  reg [`BW_VOFF_W-1:0] start_dst_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] start_dst_first_reg;
  reg [PTR_W:0] start_wptr_reg;
  reg [PTR_W:0] start_rptr_reg;

  // Open runs
  reg [TRACKS-1:0] track_open_reg;
  reg [PTR_W:0] track_ptr_reg[0:TRACKS-1];
  reg [`BW_VOFF_W-1:0] track_dst_reg[0:TRACKS-1];
  reg [TRACK_W-1:0] last_track_reg;
  reg [TRACKS-1:0] track_continues_reg;

  // Last run closed, which the engine continues in its accumulators
  reg closed_valid_reg;
  reg [`BW_VOFF_W-1:0] closed_dst_reg;
  reg [TRACK_W-1:0] closed_track_reg;

  // Read in flight and output buffer
  reg read_valid_reg;
  reg [TRACK_W-1:0] read_track_reg;
  wire [OUT_DEPTH*ENTRY_W-1:0] out_entries;
  wire [OUT_DEPTH*TRACK_W-1:0] out_tracks;
  reg [1:0] out_level_reg;

  wire [ENTRY_W-1:0] read_entry;

  // Items that take the window
  wire [`BW_FLEN_W-1:0] input_flen = s_info[`BW_D_FLEN_IN];
  wire input_window = !s_marker && s_info[`BW_D_FMT] && !s_info[`BW_WUI_HUB] && (input_flen <= TWO_CHUNKS);
  wire input_killed = ctx_kill[s_info[`BW_WUI_CTX]];

  wire [PTR_W:0] occupancy = write_ptr_reg - free_ptr_reg;
  wire window_room = occupancy != ENTRIES[PTR_W:0];
  wire window_empty = (occupancy == {(PTR_W + 1) {1'b0}}) && (track_open_reg == {TRACKS{1'b0}}) &&
                      !read_valid_reg && (out_level_reg == 2'd0);
  wire flush = !window_empty && ctx_kill[info_reg[`BW_WUI_CTX]];

  // Take window items while there is room, pass other items through an empty window
  wire pass = window_empty && !input_window;
  wire write_entry = rst_n && s_valid && input_window && !input_killed && window_room && !flush;
  wire run_start = write_entry && s_run_first && (s_chunk == {`BW_AGG_CHUNK_W{1'b0}});

  assign s_ready = rst_n && (input_window ? (input_killed || (window_room && !flush)) : (pass && m_ready));

  wire [ENTRY_W-1:0] write_data;
  assign write_data[POS_DATA+:CHUNK_BITS] = s_data[CHUNK_BITS-1:0];
  assign write_data[POS_DST+:`BW_VOFF_W]  = s_dst;
  assign write_data[POS_COEF+:16]         = s_coef[15:0];
  assign write_data[POS_SELF]             = s_self[0];
  assign write_data[POS_CHUNK]            = s_chunk[0];
  assign write_data[POS_CHUNK_LAST]       = s_chunk_last;
  assign write_data[POS_RUN_FIRST]        = s_run_first;
  assign write_data[POS_RUN_LAST]         = s_run_last;
  assign write_data[POS_DST_FIRST]        = s_dst_first;
  assign write_data[POS_DST_LAST]         = s_dst_last;

  // Open the next run on a free track
  // A run of a destination that is still open waits for it, because its terms come later in
  // the edge order. A run that the engine will continue in its accumulators must take the track
  // of the run it continues, because the accumulator word follows the track. It also opens
  // alone and no other run closes before its first term has left, because the engine judges the
  // continuation again on every chunk of that term against the last run closed.
  wire start_ready = start_wptr_reg != start_rptr_reg;
  wire [PTR_W-1:0] start_index = start_rptr_reg[PTR_W-1:0];
  wire [PTR_W:0] head_ptr = start_ptr_reg[start_index];
  wire [`BW_VOFF_W-1:0] head_dst = start_dst_reg[start_index];
  wire head_continues = !start_dst_first_reg[start_index] && closed_valid_reg && (closed_dst_reg == head_dst);

  reg head_blocked;
  reg [TRACK_W-1:0] free_track;
  reg free_found;
  always @* begin
    head_blocked = 1'b0;
    free_found   = 1'b0;
    free_track   = {TRACK_W{1'b0}};
    for (t = TRACKS - 1; t >= 0; t = t - 1) begin
      if (track_open_reg[t] && track_dst_reg[t] == head_dst) begin
        head_blocked = 1'b1;
      end
      if (!track_open_reg[t]) begin
        free_found = 1'b1;
        free_track = t[TRACK_W-1:0];
      end
    end
    if (head_continues) begin
      free_found = track_open_reg == {TRACKS{1'b0}};
      free_track = closed_track_reg;
    end
  end

  wire open_run = start_ready && !head_blocked && free_found && !flush;

  // Pick the next track round the ring after the last one read, so one track's items are spaced
  // by the others and the adder of a chunk is free when its next term arrives
  wire [TRACKS-1:0] track_ready;
  genvar track;
  generate
    for (track = 0; track < TRACKS; track = track + 1) begin : g_ready
      wire others_continue = |(track_continues_reg & ~(1 << track));
      assign track_ready[track] = track_open_reg[track] && (track_ptr_reg[track] != write_ptr_reg) &&
                                  !(others_continue && end_reg[track_ptr_reg[track][PTR_W-1:0]]);
    end
  endgenerate

  reg [TRACK_W-1:0] pick;
  reg pick_found;
  reg [TRACK_W:0] candidate;
  integer step;
  always @* begin
    pick       = {TRACK_W{1'b0}};
    pick_found = 1'b0;
    for (step = TRACKS; step >= 1; step = step - 1) begin
      candidate = {1'b0, last_track_reg} + step[TRACK_W:0];
      if (candidate >= TRACKS[TRACK_W:0]) begin
        candidate = candidate - TRACKS[TRACK_W:0];
      end
      if (track_ready[candidate[TRACK_W-1:0]]) begin
        pick       = candidate[TRACK_W-1:0];
        pick_found = 1'b1;
      end
    end
  end

  wire out_room = ({1'b0, out_level_reg} + {2'b00, read_valid_reg}) < {1'b0, OUT_FULL};
  wire read_issue = pick_found && out_room && !flush;
  wire [PTR_W-1:0] read_ptr = track_ptr_reg[pick][PTR_W-1:0];
  wire read_end = end_reg[read_ptr];

  bw_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ENTRIES)
  ) u_window (
      .clk  (clk),
      .re   (read_issue),
      .raddr(read_ptr),
      .rdata(read_entry),
      .we   (write_entry),
      .waddr(write_ptr_reg[PTR_W-1:0]),
      .wdata(write_data)
  );

  // Free entries up to the oldest entry still wanted
  // The pointers are taken a cycle late, which only frees entries later, because every
  // pointer moves forward and a new run start is never older than the write pointer.
  reg [PTR_W:0] wanted_write_reg;
  reg [PTR_W:0] wanted_start_reg;
  reg wanted_start_valid_reg;
  reg [PTR_W:0] wanted_track_reg[0:TRACKS-1];
  reg [TRACKS-1:0] wanted_track_valid_reg;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      wanted_start_valid_reg <= 1'b0;
      wanted_track_valid_reg <= {TRACKS{1'b0}};
      wanted_write_reg       <= {(PTR_W + 1) {1'b0}};
    end else begin
      wanted_start_valid_reg <= start_ready;
      wanted_track_valid_reg <= track_open_reg;
      wanted_write_reg       <= write_ptr_reg;
    end
    wanted_start_reg <= head_ptr;
    for (t = 0; t < TRACKS; t = t + 1) begin
      wanted_track_reg[t] <= track_ptr_reg[t];
    end
  end

  reg [PTR_W:0] distance;
  reg [PTR_W:0] nearest;
  always @* begin
    nearest = wanted_write_reg - free_ptr_reg;
    if (wanted_start_valid_reg && (wanted_start_reg - free_ptr_reg) < nearest) begin
      nearest = wanted_start_reg - free_ptr_reg;
    end
    for (t = 0; t < TRACKS; t = t + 1) begin
      distance = wanted_track_reg[t] - free_ptr_reg;
      if (wanted_track_valid_reg[t] && distance < nearest) begin
        nearest = distance;
      end
    end
    free_ptr_next = free_ptr_reg + nearest;
  end

  // Window control
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      write_ptr_reg       <= {(PTR_W + 1) {1'b0}};
      free_ptr_reg        <= {(PTR_W + 1) {1'b0}};
      start_wptr_reg      <= {(PTR_W + 1) {1'b0}};
      start_rptr_reg      <= {(PTR_W + 1) {1'b0}};
      track_open_reg      <= {TRACKS{1'b0}};
      track_continues_reg <= {TRACKS{1'b0}};
      last_track_reg      <= {TRACK_W{1'b0}};
      closed_valid_reg    <= 1'b0;
      read_valid_reg      <= 1'b0;
    end else begin
      free_ptr_reg   <= free_ptr_next;
      read_valid_reg <= read_issue;
      if (write_entry) begin
        write_ptr_reg <= write_ptr_reg + 1'b1;
      end
      if (run_start) begin
        start_wptr_reg <= start_wptr_reg + 1'b1;
      end
      if (open_run) begin
        start_rptr_reg                  <= start_rptr_reg + 1'b1;
        track_open_reg[free_track]      <= 1'b1;
        track_continues_reg[free_track] <= head_continues;
      end
      if (read_issue) begin
        last_track_reg <= pick;
        if (term_end_reg[read_ptr]) begin
          track_continues_reg[pick] <= 1'b0;
        end
        if (read_end) begin
          track_open_reg[pick] <= 1'b0;
          closed_valid_reg     <= 1'b1;
          closed_dst_reg       <= track_dst_reg[pick];
          closed_track_reg     <= pick;
        end
      end
      // The engine forgets its last run at every marker, which passes an empty window
      if (pass && s_valid && m_ready) begin
        closed_valid_reg <= 1'b0;
      end
    end
  end

  // Track pointers and entry flags
  always @(posedge clk) begin
    for (t = 0; t < TRACKS; t = t + 1) begin
      if (open_run && free_track == t[TRACK_W-1:0]) begin
        track_ptr_reg[t] <= head_ptr;
        track_dst_reg[t] <= head_dst;
      end else if (read_issue && pick == t[TRACK_W-1:0]) begin
        track_ptr_reg[t] <= track_ptr_reg[t] + 1'b1;
      end
    end
    if (write_entry) begin
      end_reg[write_ptr_reg[PTR_W-1:0]]      <= s_run_last && s_chunk_last;
      term_end_reg[write_ptr_reg[PTR_W-1:0]] <= s_chunk_last;
      if (write_ptr_reg == free_ptr_reg) begin
        info_reg <= s_info;
      end
    end
    if (run_start) begin
      start_ptr_reg[start_wptr_reg[PTR_W-1:0]]       <= write_ptr_reg;
      start_dst_reg[start_wptr_reg[PTR_W-1:0]]       <= s_dst;
      start_dst_first_reg[start_wptr_reg[PTR_W-1:0]] <= s_dst_first;
    end
  end

  // Output buffer
  wire out_pop = m_valid && m_ready && (out_level_reg != 2'd0);
  wire [1:0] out_target = out_level_reg - {1'b0, out_pop};
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_level_reg <= 2'd0;
    end else begin
      out_level_reg <= out_level_reg + {1'b0, read_valid_reg} - {1'b0, out_pop};
    end
    if (read_issue) begin
      read_track_reg <= pick;
    end
  end

  // Keep each output item in its own register and the oldest in slot 0
  // The items move down on every pop, so the output comes straight from a register and not
  // through a select of the slots, because it feeds the engine's input logic.
  genvar slot;
  generate
    for (slot = 0; slot < OUT_DEPTH; slot = slot + 1) begin : g_out
      reg  [ENTRY_W-1:0] entry_reg;
      reg  [TRACK_W-1:0] track_reg;
      wire [ENTRY_W-1:0] entry_above;
      wire [TRACK_W-1:0] track_above;

      assign out_entries[slot*ENTRY_W+:ENTRY_W] = entry_reg;
      assign out_tracks[slot*TRACK_W+:TRACK_W]  = track_reg;

      if (slot < OUT_DEPTH - 1) begin : g_above
        assign entry_above = out_entries[(slot+1)*ENTRY_W+:ENTRY_W];
        assign track_above = out_tracks[(slot+1)*TRACK_W+:TRACK_W];
      end else begin : g_top
        assign entry_above = entry_reg;
        assign track_above = track_reg;
      end

      always @(posedge clk) begin
        if (read_valid_reg && out_target == slot) begin
          entry_reg <= read_entry;
          track_reg <= read_track_reg;
        end else if (out_pop) begin
          entry_reg <= entry_above;
          track_reg <= track_above;
        end
      end
    end
  endgenerate

  // Drive the output from the buffer, or from the input while the window is empty
  wire [ENTRY_W-1:0] head = out_entries[ENTRY_W-1:0];
  wire from_window = out_level_reg != 2'd0;

  assign m_valid = from_window || (pass && s_valid);
  assign m_marker = from_window ? 1'b0 : s_marker;
  assign m_data = from_window ? {{CHUNK_BITS{1'b0}}, head[POS_DATA+:CHUNK_BITS]} : s_data;
  assign m_terms = from_window ? 3'd1 : s_terms;
  assign m_chunk = from_window ? {{(`BW_AGG_CHUNK_W - 1) {1'b0}}, head[POS_CHUNK]} : s_chunk;
  assign m_chunk_last = from_window ? head[POS_CHUNK_LAST] : s_chunk_last;
  assign m_dst = from_window ? head[POS_DST+:`BW_VOFF_W] : s_dst;
  assign m_coef = from_window ? {{(`BW_BEAT_TERMS * 16 - 16) {1'b0}}, head[POS_COEF+:16]} : s_coef;
  assign m_self = from_window ? {{(`BW_BEAT_TERMS - 1) {1'b0}}, head[POS_SELF]} : s_self;
  assign m_run_first = from_window ? head[POS_RUN_FIRST] : s_run_first;
  assign m_run_last = from_window ? head[POS_RUN_LAST] : s_run_last;
  assign m_dst_first = from_window ? head[POS_DST_FIRST] : s_dst_first;
  assign m_dst_last = from_window ? head[POS_DST_LAST] : s_dst_last;
  assign m_info = from_window ? info_reg : s_info;
  assign m_pair = from_window ? 1'b0 : s_pair;
  assign m_pair_dst = s_pair_dst;
  assign m_pair_terms = from_window ? 2'd0 : s_pair_terms;
  assign m_pair_dst_first = from_window ? 1'b0 : s_pair_dst_first;
  assign m_pair_dst_last = from_window ? 1'b0 : s_pair_dst_last;
  assign m_pair_run_last = from_window ? 1'b1 : s_pair_run_last;
  assign m_track = from_window ? out_tracks[TRACK_W-1:0] : {TRACK_W{1'b0}};

  // Report the window's context while it holds an item
  genvar owner;
  generate
    for (owner = 0; owner < `BW_NCTX; owner = owner + 1) begin : g_busy
      assign busy[owner] = !window_empty && (info_reg[`BW_WUI_CTX] == owner);
    end
  endgenerate

endmodule
