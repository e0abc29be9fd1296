// Gather unit checker
`include "bw_defs.vh"

module bw_gather_checker (
  input logic                       clk,
  input logic                       rst_n,
  input logic [`BW_NCTX-1:0]        ctx_kill,
  input logic                       s_edge_valid,
  input logic                       s_edge_ready,
  input logic                       s_edge_marker,
  input logic                       s_edge_drop,
  input logic [2:0]                 s_edge_count,
  input logic [`BW_EDGE_LANES*`BW_VTX_W-1:0]  s_edge_src,
  input logic [`BW_EDGE_LANES*`BW_VOFF_W-1:0] s_edge_dst,
  input logic [`BW_EDGE_LANES*16-1:0]         s_edge_coef,
  input logic                       s_edge_win_last,
  input logic [`BW_WUI_W-1:0]       s_edge_info,
  input logic                       m_rd_valid,
  input logic                       m_rd_ready,
  input logic [1:0]                 m_rd_win,
  input logic [`BW_OFF_W-1:0]       m_rd_offset,
  input logic                       m_rd_two,
  input logic [`BW_TAG_W-1:0]       m_rd_tag,
  input logic                       m_feat_valid,
  input logic                       m_feat_ready,
  input logic                       m_feat_marker,
  input logic [`BW_BEAT_BYTES*8-1:0] m_feat_data,
  input logic [2:0]                 m_feat_terms,
  input logic [`BW_AGG_CHUNK_W-1:0]            m_feat_chunk,
  input logic                       m_feat_chunk_last,
  input logic [`BW_BEAT_TERMS*`BW_VTX_W-1:0] m_feat_src,
  input logic [`BW_VOFF_W-1:0]      m_feat_dst,
  input logic [`BW_BEAT_TERMS*16-1:0] m_feat_coef,
  input logic [`BW_WUI_W-1:0]       m_feat_info,
  input logic                       m_feat_pair,
  input logic [`BW_VOFF_W-1:0]      m_feat_pair_dst,
  input logic [1:0]                 m_feat_pair_terms,
  // Buffer events
  input logic                       s_row_valid,
  input logic                       s_row_ready,
  input logic [2:0]                 s_row_count,
  input logic                       s_row_win_last,
  input logic [`BW_WUI_W-1:0]       s_row_info,
  input logic [`BW_ROW_LANES*`BW_VTX_W-1:0] s_row_index,
  input logic [`BW_GATHER_TAG_BANKS-1:0] alloc,
  input logic [`BW_GATHER_TAG_BANKS*$clog2(`BW_GATHER_SLOTS)-1:0] alloc_slot,
  input logic [`BW_CTX_W-1:0]       alloc_ctx,
  input logic                       alloc_half,
  input logic [`BW_GATHER_TAG_BANKS*24-1:0] alloc_row,
  input logic [`BW_GATHER_TAG_BANKS*$clog2(`BW_GATHER_FILLS)-1:0] alloc_fill,
  input logic                       write0,
  input logic [$clog2(`BW_GATHER_SLOTS):0] write0_addr,
  input logic [$clog2(`BW_GATHER_FILLS)-1:0] write0_fill,
  input logic                       write1,
  input logic [$clog2(`BW_GATHER_SLOTS):0] write1_addr,
  input logic [$clog2(`BW_GATHER_FILLS)-1:0] write1_fill,
  input logic                       clear_all,
  input logic [1:0]                 clear_half,
  input logic [11:0]                read_issue,
  input logic [12*$clog2(`BW_GATHER_SLOTS)-1:0] read_slot,
  input logic [12*($clog2(`BW_GATHER_SLOTS)+1)-1:0] read_base,
  input logic [`BW_AGG_CHUNK_W-1:0]            read_chunk,
  input logic [12*6-1:0]            read_shift,
  input logic [12*12-1:0]           read_bytes,
  input logic [12*`BW_VTX_W-1:0]    read_row,
  input logic [12*`BW_CTX_W-1:0]    read_ctx,
  input logic [11:0]                read_half,
  input logic                       rsp0_push,
  input logic                       rsp0_room,
  input logic                       rsp1_push,
  input logic                       rsp1_room,
  input logic [9:0]                 credits,
  input logic [9:0]                 read_need,
  input logic [`BW_NCTX-1:0]        idle,
  input logic [15:0]                windows_open,
  input logic [12:0]                retire_count,
  input logic [12:0]                queued_total,
  input logic [9:0]                 queue_level0,
  input logic [9:0]                 queue_level1
);

  localparam int CREDITS = `BW_GATHER_CREDITS;
  localparam int FILL_W = $clog2(`BW_GATHER_FILLS);
  localparam int SLOTS = `BW_GATHER_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int BUF_W = SLOT_W + 1;
  localparam int CHUNK = `BW_FEAT_BYTES;

  int failures = 0;

  // Handshakes
  feat_hold: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_feat_valid && !m_feat_ready |=> m_feat_valid &&
      $stable({m_feat_marker, m_feat_data, m_feat_terms, m_feat_chunk, m_feat_chunk_last, m_feat_src, m_feat_dst,
               m_feat_coef, m_feat_info}))
  else begin
    failures++;
    $error("bw_gather: feature beat changed before it was taken");
  end

  read_hold: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_rd_valid && !m_rd_ready |=> m_rd_valid && $stable({m_rd_offset, m_rd_two, m_rd_tag}))
  else begin
    failures++;
    $error("bw_gather: read request changed before it was taken");
  end

  read_shape: assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid |-> m_rd_win == `BW_WIN_FEAT_IN && m_rd_offset[5:0] == 6'd0 &&
      (!m_rd_two || m_rd_offset[6] == 1'b0))
  else begin
    failures++;
    $error("bw_gather: read at offset %h two %0d", m_rd_offset, m_rd_two);
  end

  queue_room0: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rsp0_push |-> rsp0_room)
  else begin
    failures++;
    $error("bw_gather: response beat arrived at a full queue of port 0");
  end

  queue_room1: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rsp1_push |-> rsp1_room)
  else begin
    failures++;
    $error("bw_gather: response beat arrived at a full queue of port 1");
  end

  // At most CREDITS beats requested and not yet written, and all credits back once the unit is idle
  credit_bound: assert property (@(posedge clk) disable iff (!rst_n)
    credits <= CREDITS[9:0] && (!m_rd_valid || credits >= read_need))
  else begin
    failures++;
    $error("bw_gather: %0d credits, read of %0d beats offered", credits, read_need);
  end

  credit_idle: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && idle == {`BW_NCTX{1'b1}} && $past(idle == {`BW_NCTX{1'b1}}) && !m_rd_valid |->
      credits == CREDITS[9:0])
  else begin
    failures++;
    $error("bw_gather: idle with %0d of %0d credits", credits, CREDITS);
  end

  // Windows retire only after the row stage has counted them
  retire_order: assert property (@(posedge clk) disable iff (!rst_n)
    windows_open < 16'h8000 && {3'd0, retire_count} <= windows_open)
  else begin
    failures++;
    $error("bw_gather: %0d windows retired with %0d open", retire_count, windows_open);
  end

  // The per-context counts of queued response beats, which idle reads, add up to the queue levels
  queued_count: assert property (@(posedge clk) disable iff (!rst_n)
    queued_total == {3'd0, queue_level0} + {3'd0, queue_level1})
  else begin
    failures++;
    $error("bw_gather: %0d beats counted per context, %0d and %0d queued", queued_total, queue_level0,
           queue_level1);
  end

  row_count: assert property (@(posedge clk) disable iff (!rst_n)
    s_row_valid |-> s_row_count >= 3'd1 && s_row_count <= `BW_ROW_LANES)
  else begin
    failures++;
    $error("bw_gather: row transfer with count %0d", s_row_count);
  end

  // Rows of a transfer ascend, so their slots differ
  row_order: assert property (@(posedge clk) disable iff (!rst_n)
    s_row_valid |-> (s_row_count < 3'd2 || s_row_index[`BW_VTX_W +: `BW_VTX_W] > s_row_index[0 +: `BW_VTX_W]) &&
                    (s_row_count < 3'd3 || s_row_index[2*`BW_VTX_W +: `BW_VTX_W] > s_row_index[`BW_VTX_W +: `BW_VTX_W]) &&
                    (s_row_count < 3'd4 || s_row_index[3*`BW_VTX_W +: `BW_VTX_W] > s_row_index[2*`BW_VTX_W +: `BW_VTX_W]))
  else begin
    failures++;
    $error("bw_gather: rows of a transfer out of order");
  end

  // A window's transfers belong to one work unit, which the row lookup relies on to join them
  logic                 row_open;
  logic [`BW_WUI_W-1:0] row_open_info;
  always @(posedge clk) begin
    if (!rst_n) begin
      row_open <= 1'b0;
    end else if (s_row_valid && s_row_ready) begin
      // A killed window may end without its last row, and the next work unit's rows then follow it
      if (row_open && s_row_info != row_open_info && !ctx_kill[row_open_info[`BW_WUI_CTX]]) begin
        failures++;
        $error("bw_gather: row transfer of another work unit inside a window");
      end
      row_open      <= !s_row_win_last;
      row_open_info <= s_row_info;
    end else if (row_open && ctx_kill[row_open_info[`BW_WUI_CTX]]) begin
      // Forget a killed window at its kill, which a reopen can drop before the next transfer
      row_open <= 1'b0;
    end
  end

  edge_count: assert property (@(posedge clk) disable iff (!rst_n)
    s_edge_valid |-> (s_edge_marker ? s_edge_count == 3'd0 && !s_edge_win_last :
                                      s_edge_count >= 3'd1 && s_edge_count <= `BW_EDGE_LANES))
  else begin
    failures++;
    $error("bw_gather: edge transfer with count %0d, marker %0d", s_edge_count, s_edge_marker);
  end

  marker_empty: assert property (@(posedge clk) disable iff (!rst_n)
    m_feat_valid && m_feat_marker |-> m_feat_data == '0 && m_feat_chunk_last && m_feat_terms == 3'd0)
  else begin
    failures++;
    $error("bw_gather: marker with data");
  end

  // Shadow of every slot and buffer beat, kept from allocations and writes
  bit                  shadow_valid  [SLOTS];
  logic [`BW_CTX_W-1:0] shadow_ctx   [SLOTS];
  logic                shadow_half   [SLOTS];
  logic [23:0]         shadow_row    [SLOTS];
  int unsigned         shadow_serial [SLOTS];
  int unsigned         shadow_epoch  [SLOTS];
  int unsigned         beat_serial   [2*SLOTS];
  int unsigned         fill_serial   [`BW_GATHER_FILLS];
  int unsigned         epoch [2];
  int unsigned         serial;

  // Isolation: a chunk reads only beats that its own context wrote for this row in the current interval
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch[0] = epoch[0] + 1;
      epoch[1] = epoch[1] + 1;
    end else begin
      for (int lane = 0; lane < 12; lane++) begin
        if (read_issue[lane]) begin
          automatic int unsigned s        = read_slot[lane*SLOT_W +: SLOT_W];
          automatic logic        half     = read_half[lane];
          automatic logic [`BW_CTX_W-1:0] ctx = read_ctx[lane*`BW_CTX_W +: `BW_CTX_W];
          automatic int          bytes    = read_bytes[lane*12 +: 12];
          automatic int          first    = CHUNK * read_chunk;
          automatic int          last     = (first + CHUNK < bytes) ? first + CHUNK - 1 : bytes - 1;
          automatic int          shift    = read_shift[lane*6 +: 6];
          automatic int          base     = read_base[lane*BUF_W +: BUF_W];
          automatic logic [23:0] row      = read_row[lane*`BW_VTX_W +: 24];
          if (!(shadow_valid[s] && shadow_ctx[s] == ctx && shadow_half[s] == half &&
                shadow_row[s] == row && shadow_epoch[s] == epoch[half])) begin
            failures++;
            $error("bw_gather: context %0d reads row %0d from slot %0d it does not own in this interval",
                   ctx, row, s);
          end else begin
            for (int b = (shift + first) / 64; b <= (shift + last) / 64; b++) begin
              if (beat_serial[(base + b) % (2*SLOTS)] != shadow_serial[s]) begin
                failures++;
                $error("bw_gather: row %0d reads buffer beat %0d written by another fill",
                       row, (base + b) % (2*SLOTS));
              end
            end
          end
        end
      end
      if (clear_all) begin
        epoch[0] = epoch[0] + 1;
        epoch[1] = epoch[1] + 1;
      end
      for (int h = 0; h < 2; h++) begin
        if (clear_half[h]) begin
          epoch[h] = epoch[h] + 1;
        end
      end
      for (int bank = 0; bank < `BW_GATHER_TAG_BANKS; bank++) begin
        if (alloc[bank]) begin
          automatic int unsigned s = alloc_slot[bank*SLOT_W +: SLOT_W];
          serial = serial + 1;
          shadow_valid[s]  = 1'b1;
          shadow_ctx[s]    = alloc_ctx;
          shadow_half[s]   = alloc_half;
          shadow_row[s]    = alloc_row[bank*24 +: 24];
          shadow_serial[s] = serial;
          shadow_epoch[s]  = epoch[alloc_half];
          fill_serial[alloc_fill[bank*FILL_W +: FILL_W]] = serial;
        end
      end
      if (write0) begin
        beat_serial[write0_addr] = fill_serial[write0_fill];
      end
      if (write1) begin
        beat_serial[write1_addr] = fill_serial[write1_fill];
      end
    end
  end

  // Order: every edge leaves as its chunks, in arrival order, and markers pass through
  typedef struct {
    logic                  marker;
    logic [`BW_VTX_W-1:0]  src;
    logic [`BW_VOFF_W-1:0] dst;
    logic [15:0]           coef;
    logic [`BW_WUI_W-1:0]  info;
    bit                    droppable;
  } item_t;

  item_t       pending [$];
  int unsigned next_chunk;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      next_chunk = 0;
    end else begin
      // Items of a context killed while they were inside may be dropped, whole or after some chunks
      foreach (pending[i]) begin
        if (ctx_kill[pending[i].info[`BW_WUI_CTX]]) begin
          pending[i].droppable = 1'b1;
        end
      end
      if (m_feat_valid && m_feat_ready) begin
        // Terms of the first run, then those of a pair's second run from term 2
        for (int term = 0; term < `BW_BEAT_TERMS; term++) begin
          automatic logic [`BW_VTX_W-1:0] src  = m_feat_src[term*`BW_VTX_W +: `BW_VTX_W];
          automatic logic [15:0]          coef = m_feat_coef[term*16 +: 16];
          automatic bit second = !m_feat_marker && m_feat_pair && term >= 2;
          automatic logic [`BW_VOFF_W-1:0] dst = second ? m_feat_pair_dst : m_feat_dst;
          if (m_feat_marker ? term != 0 : (second ? term >= 2 + m_feat_pair_terms : term >= m_feat_terms)) begin
            continue;
          end
          while (pending.size() > 0 && pending[0].droppable &&
                 (pending[0].marker != m_feat_marker || pending[0].src != src ||
                  pending[0].info != m_feat_info || (!m_feat_marker && m_feat_chunk != next_chunk))) begin
            void'(pending.pop_front());
            next_chunk = 0;
          end
          if (pending.size() == 0) begin
            failures++;
            $error("bw_gather: output beat with no edge taken");
          end else if (pending[0].marker != m_feat_marker || pending[0].src != src ||
                       pending[0].dst != dst || pending[0].coef != coef ||
                       pending[0].info != m_feat_info || (!m_feat_marker && m_feat_chunk != next_chunk)) begin
            failures++;
            $error("bw_gather: output beat out of order (row %0d chunk %0d)", src, m_feat_chunk);
          end else if (m_feat_marker || m_feat_chunk_last) begin
            void'(pending.pop_front());
            next_chunk = 0;
          end else begin
            next_chunk = next_chunk + 1;
          end
        end
      end
      if (s_edge_valid && s_edge_ready && s_edge_marker) begin
        pending.push_back('{1'b1, '0, '0, '0, s_edge_info, ctx_kill[s_edge_info[`BW_WUI_CTX]] || s_edge_drop});
      end else if (s_edge_valid && s_edge_ready) begin
        for (int lane = 0; lane < s_edge_count; lane++) begin
          pending.push_back('{1'b0, s_edge_src[lane*`BW_VTX_W +: `BW_VTX_W], s_edge_dst[lane*`BW_VOFF_W +: `BW_VOFF_W],
                              s_edge_coef[lane*16 +: 16], s_edge_info, ctx_kill[s_edge_info[`BW_WUI_CTX]]});
        end
      end
    end
  end

endmodule

bind bw_gather bw_gather_checker u_gather_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .ctx_kill          (ctx_kill),
  .s_edge_valid      (s_edge_valid),
  .s_edge_ready      (s_edge_ready),
  .s_edge_marker     (s_edge_marker),
  .s_edge_drop       (s_edge_drop),
  .s_edge_count      (s_edge_count),
  .s_edge_src        (s_edge_src),
  .s_edge_dst        (s_edge_dst),
  .s_edge_coef       (s_edge_coef),
  .s_edge_win_last   (s_edge_win_last),
  .s_edge_info       (s_edge_info),
  .m_rd_valid        (m_rd_valid),
  .m_rd_ready        (m_rd_ready),
  .m_rd_win          (m_rd_win),
  .m_rd_offset       (m_rd_offset),
  .m_rd_two          (m_rd_two),
  .m_rd_tag          (m_rd_tag),
  .m_feat_valid      (m_feat_valid),
  .m_feat_ready      (m_feat_ready),
  .m_feat_marker     (m_feat_marker),
  .m_feat_data       (m_feat_data),
  .m_feat_terms      (m_feat_terms),
  .m_feat_chunk      (m_feat_chunk),
  .m_feat_chunk_last (m_feat_chunk_last),
  .m_feat_src        (m_feat_src),
  .m_feat_dst        (m_feat_dst),
  .m_feat_coef       (m_feat_coef),
  .m_feat_info       (m_feat_info),
  .s_row_valid       (s_row_valid),
  .s_row_ready       (s_row_ready),
  .s_row_count       (s_row_count),
  .s_row_win_last    (s_row_win_last),
  .s_row_info        (s_row_info),
  .s_row_index       (s_row_index),
  .m_feat_pair       (m_feat_pair),
  .m_feat_pair_dst   (m_feat_pair_dst),
  .m_feat_pair_terms (m_feat_pair_terms),
  .alloc             (r2_alloc),
  .alloc_slot        (check_alloc_slot),
  .alloc_ctx         (r2_ctx_reg),
  .alloc_half        (r2_half_reg),
  .alloc_row         (check_alloc_row),
  .alloc_fill        (check_alloc_fill),
  .write0            (write0),
  .write0_addr       (head_addr[0]),
  .write0_fill       (head_fill[0]),
  .write1            (write1),
  .write1_addr       (head_addr[1]),
  .write1_fill       (head_fill[1]),
  .clear_all         (geometry_change),
  .clear_half        (clear_half),
  .read_issue        (u_read.u_stage.read_now),
  .read_slot         (u_read.check_slot),
  .read_base         (u_read.check_base),
  .read_chunk        (u_read.check_chunk),
  .read_shift        (u_read.check_shift),
  .read_bytes        (u_read.check_bytes),
  .read_row          (u_read.check_row),
  .read_ctx          (u_read.check_ctx),
  .read_half         (u_read.check_half),
  .rsp0_push         (rsp_push[0]),
  .rsp0_room         (g_rsp[0].u_rsp_fifo.s_ready),
  .rsp1_push         (rsp_push[1]),
  .rsp1_room         (g_rsp[1].u_rsp_fifo.s_ready),
  .credits           (credit_reg),
  .read_need         (request_need),
  .idle              (idle),
  .windows_open      (row_windows_reg - retired_windows_reg),
  .retire_count      (read_retire_count),
  .queued_total      (13'(queued_reg[0]) + 13'(queued_reg[1]) + 13'(queued_reg[2]) + 13'(queued_reg[3]) +
                      13'(queued_reg[4]) + 13'(queued_reg[5]) + 13'(queued_reg[6]) + 13'(queued_reg[7])),
  .queue_level0      (g_rsp[0].u_rsp_fifo.level),
  .queue_level1      (g_rsp[1].u_rsp_fifo.level)
);
