// Edge unit checker
`include "bw_defs.vh"

module bw_edge_checker (
  input logic                       clk,
  input logic                       rst_n,
  input logic [`BW_NCTX-1:0]        ctx_kill,
  input logic                       s_wu_valid,
  input logic                       s_wu_ready,
  input logic [`BW_WUI_W-1:0]       s_wu_info,
  input logic                       m_rd_valid,
  input logic                       m_rd_ready,
  input logic [`BW_CTX_W-1:0]       m_rd_ctx,
  input logic [1:0]                 m_rd_win,
  input logic [`BW_OFF_W-1:0]       m_rd_offset,
  input logic                       m_rd_two,
  input logic [`BW_TAG_W-1:0]       m_rd_tag,
  input logic                       m_row_valid,
  input logic                       m_row_ready,
  input logic [2:0]                 m_row_count,
  input logic [`BW_ROW_LANES*`BW_VTX_W-1:0] m_row_index,
  input logic                       m_row_win_last,
  input logic [`BW_WUI_W-1:0]       m_row_info,
  input logic                       m_edge_valid,
  input logic                       m_edge_ready,
  input logic                       m_edge_marker,
  input logic                       m_edge_drop,
  input logic [12:0]                m_edge_windows,
  input logic [2:0]                 m_edge_count,
  input logic [`BW_EDGE_LANES*`BW_VTX_W-1:0]  m_edge_src,
  input logic [`BW_EDGE_LANES*`BW_VOFF_W-1:0] m_edge_dst,
  input logic [`BW_EDGE_LANES*16-1:0]         m_edge_coef,
  input logic [`BW_EDGE_LANES-1:0]  m_edge_self,
  input logic [`BW_EDGE_LANES-1:0]  m_edge_run_first,
  input logic [`BW_EDGE_LANES-1:0]  m_edge_run_last,
  input logic [`BW_EDGE_LANES-1:0]  m_edge_dst_first,
  input logic [`BW_EDGE_LANES-1:0]  m_edge_dst_last,
  input logic                       m_edge_win_last,
  input logic [`BW_WUI_W-1:0]       m_edge_info,
  input logic                       fault_valid,
  input logic [`BW_FAULT_W-1:0]     fault_code,
  input logic                       rsp0_push,
  input logic                       rsp0_room,
  input logic                       rsp1_push,
  input logic                       rsp1_room,
  input logic [`BW_EDGE_LANES-1:0]  row_lane_push,
  input logic [`BW_EDGE_LANES-1:0]  row_lane_room,
  input logic                       region_push,
  input logic [12:0]                region_end,
  input logic                       release_pop,
  input logic                       release_have,
  input logic                       release_taken,
  input logic                       release_held,
  input logic                       m_rows_valid,
  input logic [`BW_WUI_W-1:0]       m_rows_info,
  input logic [1:0]                 beats_shift,
  input logic [1:0]                 beats_ready,
  input logic                       pass_row_push,
  input logic                       scan_row_push,
  input logic                       pass_release_push,
  input logic                       scan_release_push,
  input logic                       pass_start_push,
  input logic                       scan_start_push,
  input logic                       pass_read,
  input logic                       pass_beat_ready
);

  int failures = 0;

  logic row_take;
  logic edge_take;
  logic [`BW_EDGE_LANES-1:0] self_away;

  assign row_take  = m_row_valid && m_row_ready;
  assign edge_take = m_edge_valid && m_edge_ready;

  // Self edges away from their own row
  always_comb begin
    for (int lane = 0; lane < `BW_EDGE_LANES; lane++) begin
      self_away[lane] = (lane < m_edge_count) && m_edge_self[lane] &&
                        (m_edge_src[lane*`BW_VTX_W +: `BW_VTX_W] !=
                         `BW_VTX_W'(m_edge_info[`BW_WUI_IV_BASE] + m_edge_dst[lane*`BW_VOFF_W +: `BW_VOFF_W]));
    end
  end

  // Handshakes
  row_hold: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_row_valid && !m_row_ready |=> m_row_valid &&
      $stable({m_row_count, m_row_index, m_row_win_last, m_row_info}))
  else begin
    failures++;
    $error("bw_edge: row changed before it was taken");
  end

  edge_hold: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_edge_valid && !m_edge_ready |=> m_edge_valid &&
      $stable({m_edge_marker, m_edge_count, m_edge_src, m_edge_dst, m_edge_coef, m_edge_self, m_edge_run_first,
               m_edge_run_last, m_edge_dst_first, m_edge_dst_last, m_edge_win_last, m_edge_info}))
  else begin
    failures++;
    $error("bw_edge: edge changed before it was taken");
  end

  // A read of a killed context may be withdrawn from the first cycle of the kill
  logic [`BW_CTX_W-1:0] rd_ctx_seen;

  always_ff @(posedge clk) begin
    rd_ctx_seen <= m_rd_ctx;
  end

  read_hold: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_rd_valid && !m_rd_ready |=> ctx_kill[rd_ctx_seen] ||
      (m_rd_valid && $stable({m_rd_ctx, m_rd_offset, m_rd_two, m_rd_tag})))
  else begin
    failures++;
    $error("bw_edge: read request changed before it was taken");
  end

  // Reads of the graph window, never across 128 bytes
  read_shape: assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid |-> m_rd_win == `BW_WIN_GRAPH && m_rd_offset[5:0] == 6'd0 &&
      (!m_rd_two || m_rd_offset[6] == 1'b0))
  else begin
    failures++;
    $error("bw_edge: read at offset %h two %0d", m_rd_offset, m_rd_two);
  end

  // Work units fit the column state, which a reduced build makes smaller than V_MAX
  wu_columns: assert property (@(posedge clk) disable iff (!rst_n)
    s_wu_valid && s_wu_ready && !s_wu_info[`BW_WUI_HUB] |->
      s_wu_info[`BW_WUI_NUM_VERTEX] <= `BW_EDGE_COLUMNS)
  else begin
    failures++;
    $error("bw_edge: work unit of %0d vertices, past the %0d columns", s_wu_info[`BW_WUI_NUM_VERTEX],
           `BW_EDGE_COLUMNS);
  end

  // Response queues never overflow
  queue_room0: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rsp0_push |-> rsp0_room)
  else begin
    failures++;
    $error("bw_edge: response beat arrived at a full queue of port 0");
  end

  queue_room1: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && rsp1_push |-> rsp1_room)
  else begin
    failures++;
    $error("bw_edge: response beat arrived at a full queue of port 1");
  end

  // The colptr and selfcoef windows of the single-window pass move only over beats they hold
  beats_move: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> (beats_shift & ~beats_ready) == 2'b00)
  else begin
    failures++;
    $error("bw_edge: single-window pass moved a beat window it had not filled, windows %b", beats_shift);
  end

  // The scan keeps room for every row still in the deduplication stage
  row_queue_room: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> (row_lane_push & ~row_lane_room) == '0)
  else begin
    failures++;
    $error("bw_edge: row pushed into a full row queue lane, lanes %b", row_lane_push);
  end

  // The row pass and the scan take turns in the row queue, so they never write it in one cycle
  row_writers: assert property (@(posedge clk) disable iff (!rst_n)
    !(pass_row_push && scan_row_push) && !(pass_release_push && scan_release_push) &&
    !(pass_start_push && scan_start_push))
  else begin
    failures++;
    $error("bw_edge: row pass and scan wrote the row queue in one cycle (rows %b, release %b, start %b)",
           {pass_row_push, scan_row_push}, {pass_release_push, scan_release_push},
           {pass_start_push, scan_start_push});
  end

  // The row pass reads only rowidx beats that have been written
  row_pass_reads: assert property (@(posedge clk) disable iff (!rst_n)
    pass_read |-> pass_beat_ready)
  else begin
    failures++;
    $error("bw_edge: row pass read a rowidx beat that was not written");
  end

  // A region holds every term of a work unit
  region_room: assert property (@(posedge clk) disable iff (!rst_n)
    region_push |-> region_end <= `BW_WU_CAP_MAX)
  else begin
    failures++;
    $error("bw_edge: edge queue region written past its end, to item %0d", region_end);
  end

  // Every window end on the row stream meets its release entry
  release_order: assert property (@(posedge clk) disable iff (!rst_n)
    (release_pop |-> release_have) and (release_taken |-> release_held))
  else begin
    failures++;
    $error("bw_edge: window end on the row stream without its release entry");
  end

  // Only a dropped marker retires windows without edges
  drop_shape: assert property (@(posedge clk) disable iff (!rst_n)
    m_edge_valid && !(m_edge_marker && m_edge_drop) |-> m_edge_windows == 13'd0 && !m_edge_drop)
  else begin
    failures++;
    $error("bw_edge: window count %0d on a transfer that is not a dropped marker", m_edge_windows);
  end

  fault_codes: assert property (@(posedge clk) disable iff (!rst_n)
    fault_valid |-> fault_code inside {`BW_FAULT_SLICE, `BW_FAULT_ROW_RANGE, `BW_FAULT_ROW_ORDER})
  else begin
    failures++;
    $error("bw_edge: fault code %h", fault_code);
  end

  // The self edge sits at its own row
  self_row: assert property (@(posedge clk) disable iff (!rst_n)
    edge_take && !m_edge_marker |-> self_away == '0)
  else begin
    failures++;
    $error("bw_edge: self edge away from its row, lanes %b", self_away);
  end

  // A marker carries no edge, any other transfer one to four
  edge_count_range: assert property (@(posedge clk) disable iff (!rst_n)
    m_edge_valid |-> (m_edge_marker ? m_edge_count == 3'd0 :
                      (m_edge_count != 3'd0 && m_edge_count <= `BW_EDGE_LANES)))
  else begin
    failures++;
    $error("bw_edge: transfer of %0d edges, marker %0d", m_edge_count, m_edge_marker);
  end

  // Window bookkeeping: rows first, each distinct, edges only from rows of their window
  int unsigned row_windows;
  int unsigned edge_windows;
  int unsigned units_in;
  int unsigned markers_out;
  bit          window_rows [int unsigned][int unsigned];
  bit          in_run;
  logic [`BW_VTX_W-1:0] run_src;
  logic [`BW_VOFF_W-1:0] run_dst;
  logic [`BW_CTX_W-1:0] run_ctx;
  logic [`BW_WUI_W-1:0] row_info_last;
  bit          row_open;
  // Rows sent in each interval with the first window that sent them, so that an edge of a later
  // window may read a row an earlier unit of its interval sent
  int unsigned interval_count;
  int unsigned half_interval [2];
  int unsigned window_interval [int unsigned];
  int unsigned interval_rows [int unsigned][int unsigned];
  bit          window_pass [int unsigned];

  // Window height of the input buffer for a row length
  function automatic int unsigned buffer_height(bit bf16, int unsigned flen_in);
    int unsigned row_bytes;
    int unsigned slot_beats;
    int unsigned height;
    row_bytes  = bf16 ? 2 * flen_in : flen_in;
    slot_beats = row_bytes / 64 + ((row_bytes % 64 != 0) ? 2 : 0);
    height     = `BW_GATHER_SLOTS / 2;
    while (slot_beats > 2 && height > (`BW_GATHER_SLOTS / 64)) begin
      slot_beats = (slot_beats + 1) / 2;
      height     = height / 2;
    end
    return height;
  endfunction

  // Only a unit of the row pass leaves out rows that an earlier unit of its interval sent
  function automatic bit row_pass_unit(logic [`BW_WUI_W-1:0] info);
    return !info[`BW_D_SAMPLED] && !info[`BW_WUI_HUB] &&
           (int'(info[`BW_D_NV]) <= buffer_height(info[`BW_D_FMT], int'(info[`BW_D_FLEN_IN])));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      row_windows  <= 0;
      edge_windows <= 0;
      units_in     <= 0;
      markers_out  <= 0;
      in_run       <= 1'b0;
      row_open     <= 1'b0;
      window_rows.delete();
      interval_count = 0;
      half_interval[0] = 0;
      half_interval[1] = 0;
      window_interval.delete();
      interval_rows.delete();
      window_pass.delete();
    end else begin
      if (s_wu_valid && s_wu_ready) begin
        units_in <= units_in + 1;
      end
      if (row_take) begin
        logic [`BW_VTX_W-1:0] lane_row;
        // Rows of a window cut short by a kill are counted with the next window
        if (row_open && m_row_info != row_info_last && window_rows.exists(row_windows)) begin
          window_rows.delete(row_windows);
        end
        // A unit that opens an interval starts the claims of its half
        if (m_row_info != row_info_last && m_row_info[`BW_WUI_IV_FIRST]) begin
          interval_count++;
          half_interval[m_row_info[`BW_WUI_HALF]] = interval_count;
        end
        window_interval[row_windows] = half_interval[m_row_info[`BW_WUI_HALF]];
        window_pass[row_windows]     = row_pass_unit(m_row_info);
        row_info_last <= m_row_info;
        row_open      <= !m_row_win_last;
        if (m_row_count == 3'd0 || m_row_count > 3'(`BW_ROW_LANES)) begin
          failures++;
          $error("bw_edge: row transfer of %0d rows", m_row_count);
        end
        for (int lane = 0; lane < `BW_ROW_LANES; lane++) begin
          if (lane < m_row_count) begin
            lane_row = m_row_index[lane*`BW_VTX_W +: `BW_VTX_W];
            if (lane > 0 && lane_row <= m_row_index[(lane-1)*`BW_VTX_W +: `BW_VTX_W]) begin
              failures++;
              $error("bw_edge: rows of a transfer not ascending at lane %0d", lane);
            end
            if (window_rows.exists(row_windows) && window_rows[row_windows].exists(lane_row)) begin
              failures++;
              $error("bw_edge: row %0d sent twice in window %0d", lane_row, row_windows);
            end
            window_rows[row_windows][lane_row] = 1'b1;
            if (!(interval_rows.exists(window_interval[row_windows]) &&
                  interval_rows[window_interval[row_windows]].exists(lane_row))) begin
              interval_rows[window_interval[row_windows]][lane_row] = row_windows;
            end
          end
        end
        if (m_row_win_last) begin
          row_windows <= row_windows + 1;
        end
      end
      if (edge_take && m_edge_marker && m_edge_drop) begin
        if (edge_windows + m_edge_windows > row_windows) begin
          failures++;
          $error("bw_edge: dropped marker retires %0d windows, %0d taken on rows and %0d on edges",
                 m_edge_windows, row_windows, edge_windows);
        end
        for (int unsigned window = edge_windows; window < edge_windows + m_edge_windows; window++) begin
          window_rows.delete(window);
        end
        edge_windows <= edge_windows + m_edge_windows;
      end
      if (edge_take && m_edge_marker) begin
        markers_out <= markers_out + 1;
        if (markers_out >= units_in) begin
          failures++;
          $error("bw_edge: marker without a work unit");
        end
        // A kill cuts the run of a transfer already shown, and the dropped marker takes its place
        if (in_run && !(m_edge_drop && m_edge_info[`BW_WUI_CTX] == run_ctx)) begin
          failures++;
          $error("bw_edge: marker inside a run");
        end
        in_run <= 1'b0;
      end
      if (edge_take && !m_edge_marker) begin
        // Walk the lanes in order, with the run state carried from lane to lane
        bit          lane_in_run;
        logic [`BW_VTX_W-1:0]  lane_src;
        logic [`BW_VOFF_W-1:0] lane_dst;
        lane_in_run = in_run;
        for (int lane = 0; lane < `BW_EDGE_LANES; lane++) begin
          if (lane < m_edge_count) begin
            lane_src = m_edge_src[lane*`BW_VTX_W +: `BW_VTX_W];
            lane_dst = m_edge_dst[lane*`BW_VOFF_W +: `BW_VOFF_W];
            if (row_windows <= edge_windows) begin
              failures++;
              $error("bw_edge: edge of window %0d before its rows", edge_windows);
            end else if (!window_rows[edge_windows].exists(lane_src) &&
                         !(window_pass.exists(edge_windows) && window_pass[edge_windows] &&
                           window_interval.exists(edge_windows) &&
                           interval_rows.exists(window_interval[edge_windows]) &&
                           interval_rows[window_interval[edge_windows]].exists(lane_src) &&
                           interval_rows[window_interval[edge_windows]][lane_src] < edge_windows)) begin
              failures++;
              $error("bw_edge: edge from row %0d not sent in window %0d or earlier in its interval",
                     lane_src, edge_windows);
            end
            if (m_edge_run_first[lane] == lane_in_run) begin
              failures++;
              $error("bw_edge: run_first %0d where a run is %0s", m_edge_run_first[lane],
                     lane_in_run ? "open" : "closed");
            end
            if (lane_in_run && (lane_dst != run_dst || lane_src < run_src)) begin
              failures++;
              $error("bw_edge: run of destination %0d goes from row %0d to %0d", run_dst, run_src, lane_src);
            end
            lane_in_run = !m_edge_run_last[lane];
            run_src     = lane_src;
            run_dst     = lane_dst;
          end
        end
        if (m_edge_win_last && lane_in_run) begin
          failures++;
          $error("bw_edge: window ends inside a run");
        end
        in_run  <= lane_in_run;
        run_ctx <= m_edge_info[`BW_WUI_CTX];
        if (m_edge_win_last) begin
          window_rows.delete(edge_windows);
          edge_windows <= edge_windows + 1;
        end
      end
    end
  end

  // Every marker that is not dropped follows one row-stream report of its own work unit, in dispatch
  // order. A dropped unit may or may not have been reported before its kill, so reports ahead of the
  // matching one are passed over.
  logic [`BW_WUI_W-1:0] rows_reported[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      rows_reported.delete();
    end else begin
      if (edge_take && m_edge_marker && !m_edge_drop) begin
        int found;
        found = -1;
        foreach (rows_reported[i]) begin
          if ((found < 0) && (rows_reported[i] == m_edge_info)) begin
            found = i;
          end
        end
        if (found < 0) begin
          failures++;
          $error("bw_edge: marker of a work unit whose row stream was never reported, %0d reports waiting",
                 rows_reported.size());
        end else begin
          for (int i = 0; i <= found; i++) begin
            void'(rows_reported.pop_front());
          end
        end
      end
      if (m_rows_valid) begin
        rows_reported.push_back(m_rows_info);
      end
    end
  end

endmodule

bind bw_edge bw_edge_checker u_edge_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .ctx_kill         (ctx_kill),
  .s_wu_valid       (s_wu_valid),
  .s_wu_ready       (s_wu_ready),
  .s_wu_info        (s_wu_info),
  .m_rd_valid       (m_rd_valid),
  .m_rd_ready       (m_rd_ready),
  .m_rd_ctx         (m_rd_ctx),
  .m_rd_win         (m_rd_win),
  .m_rd_offset      (m_rd_offset),
  .m_rd_two         (m_rd_two),
  .m_rd_tag         (m_rd_tag),
  .m_row_valid      (m_row_valid),
  .m_row_ready      (m_row_ready),
  .m_row_count      (m_row_count),
  .m_row_index      (m_row_index),
  .m_row_win_last   (m_row_win_last),
  .m_row_info       (m_row_info),
  .m_edge_valid     (m_edge_valid),
  .m_edge_ready     (m_edge_ready),
  .m_edge_marker    (m_edge_marker),
  .m_edge_drop      (m_edge_drop),
  .m_edge_windows   (m_edge_windows),
  .m_edge_count     (m_edge_count),
  .m_edge_src       (m_edge_src),
  .m_edge_dst       (m_edge_dst),
  .m_edge_coef      (m_edge_coef),
  .m_edge_self      (m_edge_self),
  .m_edge_run_first (m_edge_run_first),
  .m_edge_run_last  (m_edge_run_last),
  .m_edge_dst_first (m_edge_dst_first),
  .m_edge_dst_last  (m_edge_dst_last),
  .m_edge_win_last  (m_edge_win_last),
  .m_edge_info      (m_edge_info),
  .fault_valid      (fault_valid),
  .fault_code       (fault_code),
  .rsp0_push        (rsp_push[0]),
  .rsp0_room        (g_rsp[0].u_rsp_fifo.s_ready),
  .rsp1_push        (rsp_push[1]),
  .rsp1_room        (g_rsp[1].u_rsp_fifo.s_ready),
  .row_lane_push    (u_out.row_lane_push),
  .row_lane_room    (u_out.row_lane_ready),
  .region_push      (u_queue.edge_push),
  .region_end       (u_queue.push_end),
  .release_pop      (u_queue.row_win_load || u_queue.row_win_drop),
  .release_have     (u_queue.release_valid),
  .release_taken    (u_queue.row_win_taken),
  .release_held     (u_queue.pend_valid_reg),
  .m_rows_valid     (m_rows_valid),
  .m_rows_info      (m_rows_info),
  .beats_shift      ({u_scan.u_start.u_flat.self_shift, u_scan.u_start.u_flat.colptr_shift}),
  .beats_ready      ({u_scan.u_start.u_flat.self_ready, u_scan.u_start.u_flat.colptr_ready}),
  .pass_row_push    (rows_row_push),
  .scan_row_push    (scan_row_push),
  .pass_release_push (rows_release_push),
  .scan_release_push (scan_release_push),
  .pass_start_push  (rows_start_push),
  .scan_start_push  (scan_start_push),
  .pass_read        (rows_re),
  .pass_beat_ready  (rows_beat_ready)
);
