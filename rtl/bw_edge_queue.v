// Edge queue regions
`include "bw_defs.vh"

module bw_edge_queue (
    input  wire                                 clk,
    input  wire                                 rst_n,

    // Edges of the scanned work unit, lane 0 first
    input  wire                                 edge_push,
    input  wire [2:0]                           edge_push_count,
    input  wire [`BW_EDGE_LANES*57-1:0]         edge_push_items,
    input  wire [`BW_EDGE_SLOT_W-1:0]           edge_slot,
    input  wire                                 release_push,
    input  wire [3:0]                           release_entry,
    input  wire [`BW_EDGE_SLOT_W-1:0]           release_slot,
    input  wire                                 release_whole,
    output wire                                 release_ready,
    input  wire                                 region_done,
    input  wire [`BW_EDGE_SLOTS-1:0]            slot_clear,

    // Window ends on the row stream
    input  wire                                 row_win_load,
    input  wire                                 row_win_drop,
    input  wire                                 row_win_taken,
    input  wire                                 row_hold_valid,
    input  wire [3:0]                           row_hold_entry,

    // Oldest work unit in dispatch order
    input  wire                                 head_valid,
    input  wire [3:0]                           head_entry,
    input  wire [`BW_EDGE_SLOT_W-1:0]           head_slot,
    input  wire                                 head_drop,
    input  wire                                 head_rows_done,
    input  wire [12:0]                          head_owed,
    input  wire [`BW_CTX_W-1:0]                 head_ctx,
    input  wire [15:0]                          entry_drop,
    output wire                                 head_pop,
    output wire                                 win_loaded,
    output wire                                 win_shown_valid,
    output wire [3:0]                           win_shown_entry,
    output wire                                 free_valid,
    output wire [`BW_EDGE_SLOT_W-1:0]           free_slot,
    output wire                                 hold_valid,
    output wire [`BW_EDGE_SLOT_W-1:0]           hold_slot,

    output wire                                 m_edge_valid,
    input  wire                                 m_edge_ready,
    output wire                                 m_edge_marker,
    output wire                                 m_edge_drop,
    output wire [12:0]                          m_edge_windows,
    output wire [2:0]                           m_edge_count,
    output wire [`BW_EDGE_LANES*`BW_VTX_W-1:0]  m_edge_src,
    output wire [`BW_EDGE_LANES*`BW_VOFF_W-1:0] m_edge_dst,
    output wire [`BW_EDGE_LANES*16-1:0]         m_edge_coef,
    output wire [`BW_EDGE_LANES-1:0]            m_edge_self,
    output wire [`BW_EDGE_LANES-1:0]            m_edge_run_first,
    output wire [`BW_EDGE_LANES-1:0]            m_edge_run_last,
    output wire [`BW_EDGE_LANES-1:0]            m_edge_dst_first,
    output wire [`BW_EDGE_LANES-1:0]            m_edge_dst_last,
    output wire                                 m_edge_win_last,
    output wire [`BW_EDGE_SLOT_W-1:0]           m_edge_slot,
    output wire [`BW_CTX_W-1:0]                 m_edge_ctx
);

  localparam NSLOT     = `BW_EDGE_SLOTS;
  localparam SLOT_W    = `BW_EDGE_SLOT_W;
  localparam LANES     = `BW_EDGE_LANES;
  localparam PUSH_W    = 57;
  localparam ITEM_W    = 56;
  localparam PTR_W     = 13;
  localparam LANE_ROWS = `BW_WU_CAP_MAX / LANES;
  localparam ROW_W     = $clog2(LANE_ROWS);
  localparam ADDR_W    = $clog2(NSLOT * LANE_ROWS);
  localparam BUF       = 16;
  localparam BUF_W     = 4;
  localparam REL_W     = 1 + SLOT_W + 4 + PTR_W;

  genvar g;
  integer i;

  // Region pointers per slot
  reg [PTR_W-1:0] wr_ptr_reg  [0:NSLOT-1];
  reg [PTR_W-1:0] rel_ptr_reg [0:NSLOT-1];
  reg [NSLOT-1:0] whole_reg;
  reg [NSLOT-1:0] done_reg;

  // Write the pushed items into the lanes of the scan's region
  wire [PTR_W-1:0] push_base = wr_ptr_reg[edge_slot];
  wire [PTR_W-1:0] push_end  = push_base + (edge_push ? {10'd0, edge_push_count} : {PTR_W{1'b0}});

  reg [LANES-1:0]  lane_we;
  reg [ADDR_W-1:0] lane_waddr [0:LANES-1];
  reg [ITEM_W-1:0] lane_wdata [0:LANES-1];
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_we[i]    = 1'b0;
      lane_waddr[i] = {edge_slot, push_base[ROW_W+1:2]};
      lane_wdata[i] = edge_push_items[0 +: ITEM_W];
    end
    for (i = 0; i < LANES; i = i + 1) begin
      if (edge_push && (i < edge_push_count)) begin
        lane_we[(push_base[1:0] + i[1:0])]    = 1'b1;
        lane_waddr[(push_base[1:0] + i[1:0])] = {edge_slot, position(push_base[ROW_W+1:0], i[1:0])};
        lane_wdata[(push_base[1:0] + i[1:0])] = edge_push_items[i * PUSH_W +: ITEM_W];
      end
    end
  end

  // Row of a lane RAM that holds item base + offset
  function [ROW_W-1:0] position;
    input [ROW_W+1:0] base;
    input [1:0]  offset;
    begin
      position = base[ROW_W+1:2] + {{(ROW_W - 1) {1'b0}}, ({1'b0, base[1:0]} + {1'b0, offset}) >= 3'd4};
    end
  endfunction

  // Release entries wait for their window's last row transfer
  wire             release_valid;
  wire [REL_W-1:0] release_head;
  wire [5:0]       release_level_unused;
  wire             release_pop = release_valid && (row_win_load || row_win_drop);

  bw_fifo #(
    .WIDTH (REL_W),
    .DEPTH (32)
  ) u_release_fifo (
    .clk     (clk),
    .rst_n   (rst_n),
    .s_valid (release_push),
    .s_ready (release_ready),
    .s_data  ({release_whole, release_slot, release_entry, push_end}),
    .m_valid (release_valid),
    .m_ready (release_pop),
    .m_data  (release_head),
    .level   (release_level_unused)
  );

  // Release of the window whose last rows sit in the row transfer register
  reg             pend_valid_reg;
  reg             pend_whole_reg;
  reg [SLOT_W-1:0] pend_slot_reg;
  reg [3:0]       pend_entry_reg;
  reg [PTR_W-1:0] pend_ptr_reg;

  wire apply = pend_valid_reg && row_win_taken;

  // A window counts for bw_gather once its last row transfer is shown, because a shown transfer is
  // always taken, also after a kill
  assign win_shown_valid = row_win_load && release_valid;
  assign win_shown_entry = release_head[PTR_W +: 4];

  // Output stage: items of the head region read ahead into a small buffer
  reg [PTR_W-1:0]  rd_reg;
  reg [PTR_W-1:0]  fetch_reg;
  reg [PTR_W-1:0]  ready_reg;
  reg              issue_valid_reg;
  reg [2:0]        issue_count_reg;
  reg [BUF_W-1:0]  issue_base_reg;
  reg [ITEM_W-1:0] buffer_reg [0:BUF-1];

  wire             live_head = head_valid && !head_drop;
  // A whole-region release lets every item the scan has written leave
  wire [PTR_W-1:0] head_rel  = whole_reg[head_slot] ? wr_ptr_reg[head_slot] : rel_ptr_reg[head_slot];
  wire [PTR_W-1:0] head_wr   = wr_ptr_reg[head_slot];
  wire [PTR_W-1:0] ahead     = fetch_reg - rd_reg;
  wire [PTR_W-1:0] fetchable = head_rel - fetch_reg;
  wire [2:0]       issue     = (!live_head || (ahead > (BUF - LANES))) ? 3'd0 :
                               (fetchable >= LANES) ? 3'd4 : fetchable[2:0];

  wire [LANES-1:0]  lane_re;
  wire [ADDR_W-1:0] lane_raddr [0:LANES-1];
  wire [ITEM_W-1:0] lane_rdata [0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      // Lane g reads the one item of the next four that it holds
      localparam [1:0] LANE = g;
      wire [1:0]       offset = LANE - fetch_reg[1:0];
      assign lane_re[g]    = ({1'b0, offset} < issue);
      assign lane_raddr[g] = {head_slot, position(fetch_reg[ROW_W+1:0], offset)};

      bw_ram_1r1w #(
        .WIDTH (ITEM_W),
        .DEPTH (NSLOT * LANE_ROWS)
      ) u_ram (
        .clk   (clk),
        .re    (lane_re[g]),
        .raddr (lane_raddr[g]),
        .rdata (lane_rdata[g]),
        .we    (lane_we[g]),
        .waddr (lane_waddr[g]),
        .wdata (lane_wdata[g])
      );
    end
  endgenerate

  // Edge transfer register, loaded whole so a shown transfer never changes
  reg                     out_valid_reg;
  reg                     out_marker_reg;
  reg                     out_drop_reg;
  reg [12:0]              out_windows_reg;
  reg [2:0]               out_count_reg;
  reg [LANES*ITEM_W-1:0]  out_items_reg;
  reg [SLOT_W-1:0]        out_slot_reg;
  reg [`BW_CTX_W-1:0]     out_ctx_reg;

  wire edge_pop = out_valid_reg && m_edge_ready;
  wire out_free = !out_valid_reg || edge_pop;

  // Consecutive buffered items of one window
  reg [ITEM_W-1:0] lane_item [0:LANES-1];
  reg [LANES-1:0]  lane_take;
  reg [2:0]        take_count;
  reg              last_win;
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      lane_item[i] = buffer_reg[rd_reg[BUF_W-1:0] + i[BUF_W-1:0]];
    end
    lane_take[0] = live_head && (ready_reg != rd_reg);
    for (i = 1; i < LANES; i = i + 1) begin
      lane_take[i] = lane_take[i-1] && ((ready_reg - rd_reg) > i[PTR_W-1:0]) && !lane_item[i-1][0];
    end
    take_count = 3'd0;
    last_win   = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      if (lane_take[i]) begin
        take_count = take_count + 3'd1;
        last_win   = lane_item[i][0];
      end
    end
  end

  wire load_edges  = out_free && lane_take[0];
  // A live marker also waits for its unit's end item to leave the row queue, so the row-stream report
  // always comes first, even for a unit with no window
  wire load_marker = out_free && live_head && done_reg[head_slot] && (rd_reg == head_wr) &&
                     (ready_reg == rd_reg) && head_rows_done;
  wire load_drop   = out_free && head_valid && head_drop && head_rows_done &&
                     !(row_hold_valid && (row_hold_entry == head_entry));

  assign head_pop   = load_marker || load_drop;
  assign win_loaded = load_edges && last_win;
  assign free_valid = edge_pop && out_marker_reg && !out_drop_reg;
  assign free_slot  = out_slot_reg;
  assign hold_valid = out_valid_reg && !out_drop_reg;
  assign hold_slot  = out_slot_reg;

  // Start every head region from its first item
  wire flush = head_pop || (head_valid && head_drop);

  always @(posedge clk) begin
    if (!rst_n) begin
      done_reg        <= {NSLOT{1'b0}};
      whole_reg       <= {NSLOT{1'b0}};
      pend_valid_reg  <= 1'b0;
      rd_reg          <= {PTR_W{1'b0}};
      fetch_reg       <= {PTR_W{1'b0}};
      ready_reg       <= {PTR_W{1'b0}};
      issue_valid_reg <= 1'b0;
      out_valid_reg   <= 1'b0;
      for (i = 0; i < NSLOT; i = i + 1) begin
        wr_ptr_reg[i]  <= {PTR_W{1'b0}};
        rel_ptr_reg[i] <= {PTR_W{1'b0}};
      end
    end else begin
      // Move the region pointers
      if (edge_push) begin
        wr_ptr_reg[edge_slot] <= push_end;
      end
      if (region_done) begin
        done_reg[edge_slot] <= 1'b1;
      end
      if (apply && !entry_drop[pend_entry_reg]) begin
        if (pend_whole_reg) begin
          whole_reg[pend_slot_reg] <= 1'b1;
        end else begin
          rel_ptr_reg[pend_slot_reg] <= pend_ptr_reg;
        end
      end
      for (i = 0; i < NSLOT; i = i + 1) begin
        if (slot_clear[i]) begin
          wr_ptr_reg[i]  <= {PTR_W{1'b0}};
          rel_ptr_reg[i] <= {PTR_W{1'b0}};
          whole_reg[i]   <= 1'b0;
          done_reg[i]    <= 1'b0;
        end
      end

      // Hold the release of the row transfer register's window until it is taken
      if (row_win_taken) begin
        pend_valid_reg <= 1'b0;
      end
      if (row_win_load && release_valid) begin
        pend_valid_reg <= 1'b1;
        pend_whole_reg <= release_head[REL_W-1];
        pend_slot_reg  <= release_head[REL_W-2 -: SLOT_W];
        pend_entry_reg <= release_head[PTR_W +: 4];
        pend_ptr_reg   <= release_head[PTR_W-1:0];
      end

      // Read ahead in the head region
      issue_valid_reg <= (issue != 3'd0) && !flush;
      issue_count_reg <= issue;
      issue_base_reg  <= fetch_reg[BUF_W-1:0];
      if (issue_valid_reg && !flush) begin
        ready_reg <= ready_reg + {10'd0, issue_count_reg};
      end
      fetch_reg <= fetch_reg + {10'd0, issue};
      if (load_edges) begin
        rd_reg <= rd_reg + {10'd0, take_count};
      end
      if (flush) begin
        rd_reg          <= {PTR_W{1'b0}};
        fetch_reg       <= {PTR_W{1'b0}};
        ready_reg       <= {PTR_W{1'b0}};
        issue_valid_reg <= 1'b0;
      end

      if (load_edges || load_marker || load_drop) begin
        out_valid_reg <= 1'b1;
      end else if (edge_pop) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // Store the items read a cycle ago
  always @(posedge clk) begin
    if (issue_valid_reg) begin
      for (i = 0; i < LANES; i = i + 1) begin
        if (i < issue_count_reg) begin
          buffer_reg[issue_base_reg + i[BUF_W-1:0]] <=
            lane_rdata[issue_base_reg[1:0] + i[1:0]];
        end
      end
    end
  end

  // A marker shows zero in every lane
  always @(posedge clk) begin
    if (load_edges || load_marker || load_drop) begin
      out_marker_reg  <= !load_edges;
      out_drop_reg    <= load_drop;
      out_windows_reg <= load_drop ? head_owed : 13'd0;
      out_count_reg   <= load_edges ? take_count : 3'd0;
      out_slot_reg    <= head_slot;
      out_ctx_reg     <= head_ctx;
      for (i = 0; i < LANES; i = i + 1) begin
        out_items_reg[i * ITEM_W +: ITEM_W] <= load_edges ? {lane_item[i][ITEM_W-1:1], last_win} : {ITEM_W{1'b0}};
      end
    end
  end

  assign m_edge_valid    = out_valid_reg;
  assign m_edge_marker   = out_marker_reg;
  assign m_edge_drop     = out_drop_reg;
  assign m_edge_windows  = out_windows_reg;
  assign m_edge_count    = out_count_reg;
  assign m_edge_win_last = out_items_reg[0];
  assign m_edge_slot     = out_slot_reg;
  assign m_edge_ctx      = out_ctx_reg;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_fields
      assign m_edge_src[g * `BW_VTX_W +: `BW_VTX_W]   = out_items_reg[g * ITEM_W + 32 +: 24];
      assign m_edge_dst[g * `BW_VOFF_W +: `BW_VOFF_W] = out_items_reg[g * ITEM_W + 22 +: 10];
      assign m_edge_coef[g * 16 +: 16]                = out_items_reg[g * ITEM_W + 6 +: 16];
      assign m_edge_self[g]                           = out_items_reg[g * ITEM_W + 5];
      assign m_edge_run_first[g]                      = out_items_reg[g * ITEM_W + 4];
      assign m_edge_run_last[g]                       = out_items_reg[g * ITEM_W + 3];
      assign m_edge_dst_first[g]                      = out_items_reg[g * ITEM_W + 2];
      assign m_edge_dst_last[g]                       = out_items_reg[g * ITEM_W + 1];
    end
  endgenerate

endmodule
