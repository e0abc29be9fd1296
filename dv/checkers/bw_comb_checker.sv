// Combination engine checker
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_checker (
  input logic                      clk,
  input logic                      rst_n,
  input logic [7:0]                ctx_kill,

  input logic                      s_iv_valid,
  input logic                      s_iv_ready,
  input logic                      s_iv_half,
  input logic [2:0]                s_iv_ctx,
  input logic [`BW_WUI_W-1:0]      s_iv_info,

  input logic [1:0]                m_cr_valid,
  input logic [1:0]                m_cr_ready,
  input logic [1:0]                m_cr_half,
  input logic [19:0]               m_cr_vertex,
  input logic [2*`BW_COMB_GROUP_W-1:0] m_cr_group,
  input logic [1:0]                s_cr_valid,
  input logic [5:0]                cr_ctx,

  input logic                      m_release_valid,
  input logic                      m_release_half,

  input logic                      m_rd_valid,
  input logic                      m_rd_ready,
  input logic [2:0]                m_rd_ctx,
  input logic [1:0]                m_rd_win,
  input logic [`BW_OFF_W-1:0]       m_rd_offset,
  input logic                      m_rd_two,
  input logic [15:0]               m_rd_tag,

  input logic [1:0]                m_tile_valid,
  input logic [1:0]                m_tile_ready,
  input logic [47:0]               m_tile_vertex,
  input logic [21:0]               m_tile_col,
  input logic [1:0]                m_tile_iv_last,
  input logic [2*`BW_WUI_W-1:0]    m_tile_info,
  input logic [1:0]                m_tile_pass,

  // Weight-buffer ownership
  input logic [1:0]                tag_valid,
  input logic [2:0]                tag_ctx0,
  input logic [2:0]                tag_ctx1,
  input logic [3:0]                half_users0,
  input logic [3:0]                half_users1,
  input logic [1:0]                wbuf_we,
  input logic [1:0]                wbuf_half,
  input logic [1:0]                wread,
  input logic [1:0]                wread_half,
  input logic [2:0]                wread_ctx0,
  input logic [2:0]                wread_ctx1,
  input logic [1:0]                fetch_busy,
  input logic [1:0]                fetch_half,
  input logic [1:0]                group_open,
  input logic [1:0]                side_uses0,
  input logic [1:0]                side_uses1,

  // Array mode
  input logic                      split,
  input logic [1:0]                in_tile,
  input logic                      quiet,
  input logic [1:0]                issue,
  input logic [1:0]                issue_bf16,
  input logic [1:0]                issue_split,
  input logic [1:0]                pair_bf16,
  input logic [1:0]                pair_quiet,
  input logic [1:0]                pair_busy,

  // Interval table entries of both sides
  input logic [1:0]                iv_fill,
  input logic [1:0]                fill_entry,
  input logic [1:0]                cur_entry,
  input logic [1:0]                ent_open0,
  input logic [1:0]                ent_open1,
  input logic [5:0]                ent_ctx0,
  input logic [5:0]                ent_ctx1,

  // Activation slot reads of the sequencer and row writes of the input stage
  input logic [1:0]                act_re,
  input logic [1:0]                act_slot,
  input logic [19:0]               act_k,
  input logic [1:0]                act_we,
  input logic [1:0]                act_we_slot,
  input logic [2*`BW_COMB_GROUP_W-1:0] act_we_block,
  input logic [1:0]                act_we_pair,
  input logic [1:0]                park_overflow,
  input logic [3:0]                slots_held
);

  int failures = 0;

  // Kill levels and the offered context of the previous cycle
  logic [7:0] kill_seen;
  logic [2:0] iv_ctx_seen;

  always_ff @(posedge clk) begin
    kill_seen   <= ctx_kill;
    iv_ctx_seen <= s_iv_ctx;
  end

  // Handshakes hold until taken
  iv_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_iv_valid && !s_iv_ready |=> s_iv_valid || ctx_kill[iv_ctx_seen])
  else begin
    failures++;
    $error("bw_comb: interval offer withdrawn");
  end

  rd_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_rd_valid && !m_rd_ready && !ctx_kill[m_rd_ctx] |=>
      m_rd_valid && $stable({m_rd_ctx, m_rd_win, m_rd_offset, m_rd_two, m_rd_tag}))
  else begin
    failures++;
    $error("bw_comb: weight read changed before it was taken");
  end

  no_handshake_in_reset: assert property (@(posedge clk)
    !rst_n |-> !s_iv_ready && m_cr_valid == 2'b00 && !m_release_valid && !m_rd_valid && m_tile_valid == 2'b00)
  else begin
    failures++;
    $error("bw_comb: handshake active in reset");
  end

  // Reads name the weights window and respect the 128-byte rule
  rd_shape: assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid |-> m_rd_win == 2'd2 && m_rd_offset[5:0] == 6'd0 && (!m_rd_two || m_rd_offset[6] == 1'b0))
  else begin
    failures++;
    $error("bw_comb: weight read at %h (two %0d) breaks the read rules", m_rd_offset, m_rd_two);
  end

  // A half is read and released only while this unit holds it, and released once
  logic [1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 2'b00;
    end else begin
      if (s_iv_valid && s_iv_ready) begin
        held[s_iv_half] <= 1'b1;
      end
      if (m_release_valid) begin
        held[m_release_half] <= 1'b0;
      end
    end
  end

  take_free_half: assert property (@(posedge clk) disable iff (!rst_n)
    s_iv_valid && s_iv_ready |-> !held[s_iv_half])
  else begin
    failures++;
    $error("bw_comb: took half %0d while still holding it", s_iv_half);
  end

  release_held_half: assert property (@(posedge clk) disable iff (!rst_n)
    m_release_valid |-> held[m_release_half])
  else begin
    failures++;
    $error("bw_comb: release of half %0d that is not held", m_release_half);
  end

  // The array reads a weight half only while it holds valid weights of its own context
  logic [2:0] tag_ctx [0:1];
  logic [3:0] users [0:1];

  assign tag_ctx[0] = tag_ctx0;
  assign tag_ctx[1] = tag_ctx1;
  assign users[0]   = half_users0;
  assign users[1]   = half_users1;

  logic [2:0] wread_ctx [0:1];

  assign wread_ctx[0] = wread_ctx0;
  assign wread_ctx[1] = wread_ctx1;

  two_loaders_apart: assert property (@(posedge clk) disable iff (!rst_n)
    fetch_busy == 2'b11 |-> fetch_half[0] != fetch_half[1])
  else begin
    failures++;
    $error("bw_comb: both loaders load weight half %0d", fetch_half[0]);
  end

  one_reader_per_half: assert property (@(posedge clk) disable iff (!rst_n)
    wread[0] && wread[1] |-> wread_half[0] != wread_half[1])
  else begin
    failures++;
    $error("bw_comb: both sides read weight half %0d in one cycle", wread_half[0]);
  end

  // The mode changes only while no tile is half issued and the array has drained
  mode_change_quiet: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && $past(rst_n) && split != $past(split) |-> $past(in_tile == 2'b00 && quiet))
  else begin
    failures++;
    $error("bw_comb: array mode changed while a tile was in the array");
  end

  // Split tiles are issued only in split mode, joined tiles only in joined mode
  split_issue_mode: assert property (@(posedge clk) disable iff (!rst_n)
    (issue[0] && issue_split[0]) || (issue[1] && issue_split[1]) |-> split)
  else begin
    failures++;
    $error("bw_comb: split tile issued in joined mode");
  end

  joined_issue_mode: assert property (@(posedge clk) disable iff (!rst_n)
    (issue[0] && !issue_split[0]) || (issue[1] && !issue_split[1]) |-> !split && !(issue[0] && issue[1]))
  else begin
    failures++;
    $error("bw_comb: joined tile issued beside another issue or in split mode");
  end

  // An issue reaches only pairs set to its format
  generate
    for (genvar side = 0; side < 2; side++) begin : g_format
      issue_format: assert property (@(posedge clk) disable iff (!rst_n)
        issue[side] |-> pair_bf16[side] == issue_bf16[side] && (split || pair_bf16[1-side] == issue_bf16[side]))
      else begin
        failures++;
        $error("bw_comb: side %0d issued on a pair of the other format", side);
      end

      // A pair changes format only after it has been quiet with no tile in it
      format_change_quiet: assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && $past(rst_n) && pair_bf16[side] != $past(pair_bf16[side]) |->
          $past(pair_quiet[side] && !pair_busy[side]))
      else begin
        failures++;
        $error("bw_comb: pair %0d changed format while in use", side);
      end
    end
  endgenerate

  // A context never has beats offered on both streams at once
  logic [1:0][2:0] tile_ctx;

  assign tile_ctx[0] = m_tile_info[514:512];
  assign tile_ctx[1] = m_tile_info[`BW_WUI_W + 514:`BW_WUI_W + 512];

  one_stream_per_context: assert property (@(posedge clk) disable iff (!rst_n)
    m_tile_valid == 2'b11 |-> tile_ctx[0] != tile_ctx[1])
  else begin
    failures++;
    $error("bw_comb: context %0d offered on both tile streams", tile_ctx[0]);
  end

  generate
    for (genvar side = 0; side < 2; side++) begin : g_side
      // Handshakes hold until taken
      // A read of a killed context may be withdrawn in the cycle after its kill rises
      cr_held: assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && m_cr_valid[side] && !m_cr_ready[side] && !ctx_kill[cr_ctx[3*side +: 3]] |=>
          m_cr_valid[side] && $stable({m_cr_half[side], m_cr_vertex[10*side +: 10], m_cr_group[`BW_COMB_GROUP_W*side +: `BW_COMB_GROUP_W]}))
      else begin
        failures++;
        $error("bw_comb: row read of side %0d changed before it was taken", side);
      end

      tile_held: assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && m_tile_valid[side] && !m_tile_ready[side] |=>
          m_tile_valid[side] && $stable({m_tile_vertex[24*side +: 24], m_tile_col[11*side +: 11],
                                         m_tile_iv_last[side], tile_ctx[side]}))
      else begin
        failures++;
        $error("bw_comb: tile beat of stream %0d changed before it was taken", side);
      end

      // Every answer from bw_pipe matches an accepted request of its lane
      int rows_waiting;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          rows_waiting <= 0;
        end else begin
          rows_waiting <= rows_waiting + (m_cr_valid[side] && m_cr_ready[side]) - s_cr_valid[side];
        end
      end

      answer_expected: assert property (@(posedge clk) disable iff (!rst_n)
        s_cr_valid[side] |-> rows_waiting > 0)
      else begin
        failures++;
        $error("bw_comb: row answer on lane %0d without a request", side);
      end

      // Each side reads only its own half, and only while the unit holds it
      read_own_half: assert property (@(posedge clk) disable iff (!rst_n)
        m_cr_valid[side] |-> m_cr_half[side] == side && held[side])
      else begin
        failures++;
        $error("bw_comb: side %0d read half %0d", side, m_cr_half[side]);
      end

      // A side reads a weight half only while it holds valid weights of its own context
      read_own_weights: assert property (@(posedge clk) disable iff (!rst_n)
        wread[side] |-> tag_valid[wread_half[side]] && tag_ctx[wread_half[side]] == wread_ctx[side] &&
                        users[wread_half[side]] != 0)
      else begin
        failures++;
        $error("bw_comb: side %0d read weight half %0d not owned by context %0d", side, wread_half[side],
               wread_ctx[side]);
      end

      no_shared_port: assert property (@(posedge clk) disable iff (!rst_n)
        wread[side] && wbuf_we[0] |-> wread_half[side] != wbuf_half[0])
      else begin
        failures++;
        $error("bw_comb: load and side %0d use weight half %0d in the same cycle", side, wbuf_half[0]);
      end

      no_shared_port_1: assert property (@(posedge clk) disable iff (!rst_n)
        wread[side] && wbuf_we[1] |-> wread_half[side] != wbuf_half[1])
      else begin
        failures++;
        $error("bw_comb: load and side %0d use weight half %0d in the same cycle", side, wbuf_half[1]);
      end

      // Each loader fills only a half that no job uses
      load_unused_half: assert property (@(posedge clk) disable iff (!rst_n)
        fetch_busy[side] |-> users[fetch_half[side]] == 0 && !tag_valid[fetch_half[side]])
      else begin
        failures++;
        $error("bw_comb: loader %0d fills weight half %0d while it is in use", side, fetch_half[side]);
      end

      // Beats stay inside their interval and tiles start on a multiple of BW_TILE_OUT columns
      logic [`BW_WUI_W-1:0] info;
      logic [511:0] desc2;
      logic [10:0] flen_out;
      logic [23:0] vertex;
      logic [10:0] column;

      assign info     = m_tile_info[`BW_WUI_W*side +: `BW_WUI_W];
      assign desc2    = info[`BW_WUI_DESC2];
      assign flen_out = m_tile_pass[side] ? desc2[`BW_D_FLEN_OUT] : info[`BW_D_FLEN_OUT];
      assign vertex   = m_tile_vertex[24*side +: 24];
      assign column   = m_tile_col[11*side +: 11];

      tile_in_interval: assert property (@(posedge clk) disable iff (!rst_n)
        m_tile_valid[side] |-> vertex >= info[`BW_WUI_IV_BASE] && vertex < info[`BW_WUI_END_VERTEX] &&
                               column % `BW_TILE_OUT == 0 && column < flen_out)
      else begin
        failures++;
        $error("bw_comb: tile beat of vertex %0d, column %0d outside its interval", vertex, column);
      end

      // A row written into the slot that the sequencer reads for its current group never lands on a block
      // that the group still reads, so an early refill overwrites only columns already taken
      localparam BLOCKS = 1 << `BW_COMB_GROUP_W;

      logic              slot_seen;
      logic              slot_read;
      logic [BLOCKS-1:0] overwritten;
      logic [`BW_COMB_GROUP_W-1:0] read_block;
      logic [`BW_COMB_GROUP_W-1:0] write_block;
      logic              write_here;
      logic [`BW_COMB_GROUP_W-1:0] write_next;

      assign read_block  = act_k[10*side + `BW_COMB_ROW_W +: `BW_COMB_GROUP_W];
      assign write_block = act_we_block[`BW_COMB_GROUP_W*side +: `BW_COMB_GROUP_W];
      assign write_next  = write_block + 1'b1;
      assign write_here  = act_we[side] && act_we_slot[side] == act_slot[side] && slot_seen == act_slot[side] &&
                           slot_read;

      always_ff @(posedge clk) begin
        slot_seen <= act_slot[side];
        if (!rst_n || slot_seen != act_slot[side]) begin
          slot_read   <= 1'b0;
          overwritten <= '0;
        end else begin
          if (act_re[side]) begin
            slot_read <= 1'b1;
          end
          if (write_here) begin
            overwritten[write_block] <= 1'b1;
          end
          if (write_here && act_we_pair[side]) begin
            overwritten[write_next] <= 1'b1;
          end
        end
      end

      // The input stage completes a group only in a slot that the sequencer has left
      two_slots: assert property (@(posedge clk) disable iff (!rst_n)
        slots_held[2*side +: 2] != 2'd3)
      else begin
        failures++;
        $error("bw_comb: side %0d holds more than two activation slots", side);
      end

      slot_read_before_refill: assert property (@(posedge clk) disable iff (!rst_n)
        act_re[side] && slot_seen == act_slot[side] |->
          !overwritten[read_block] && !(write_here && write_block == read_block) &&
          !(write_here && act_we_pair[side] && write_next == read_block))
      else begin
        failures++;
        $error("bw_comb: side %0d read block %0d of slot %0d after a refill wrote it", side, read_block,
               act_slot[side]);
      end

      // A row of an early refill always finds room in the park queue
      park_room: assert property (@(posedge clk) disable iff (!rst_n)
        !park_overflow[side])
      else begin
        failures++;
        $error("bw_comb: side %0d pushed a row into a full park queue", side);
      end

      // Nothing leaves for a killed context once the kill is seen
      no_killed_tile: assert property (@(posedge clk) disable iff (!rst_n)
        m_tile_valid[side] && ctx_kill[tile_ctx[side]] |-> $past(m_tile_valid[side] && !m_tile_ready[side]))
      else begin
        failures++;
        $error("bw_comb: new tile beat of killed context %0d", tile_ctx[side]);
      end
    end
  endgenerate

  // Intervals of one context run one at a time and in arrival order. Entries are numbered here
  // without wrap, side 0 first when both sides take one in the same cycle.
  logic [31:0] arrivals;
  logic [31:0] arrival [0:1][0:1];
  logic [1:0]  ent_open [0:1];
  logic [2:0]  ent_ctx [0:1][0:1];

  assign ent_open[0]   = ent_open0;
  assign ent_open[1]   = ent_open1;
  assign ent_ctx[0][0] = ent_ctx0[2:0];
  assign ent_ctx[0][1] = ent_ctx0[5:3];
  assign ent_ctx[1][0] = ent_ctx1[2:0];
  assign ent_ctx[1][1] = ent_ctx1[5:3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrivals <= 0;
    end else begin
      if (iv_fill[0]) begin
        arrival[0][fill_entry[0]] <= arrivals;
      end
      if (iv_fill[1]) begin
        arrival[1][fill_entry[1]] <= arrivals + iv_fill[0];
      end
      arrivals <= arrivals + iv_fill[0] + iv_fill[1];
    end
  end

  generate
    for (genvar side = 0; side < 2; side++) begin : g_order
      logic [1:0] earlier_open;

      for (genvar entry = 0; entry < 2; entry++) begin : g_entry
        assign earlier_open[entry] = ent_open[1-side][entry] && ent_ctx[1-side][entry] == wread_ctx[side] &&
                                     arrival[1-side][entry] < arrival[side][cur_entry[side]];
      end

      context_in_order: assert property (@(posedge clk) disable iff (!rst_n)
        issue[side] |-> earlier_open == 2'b00)
      else begin
        failures++;
        $error("bw_comb: side %0d issued for context %0d before an earlier interval of it on side %0d",
               side, wread_ctx[side], 1 - side);
      end
    end
  endgenerate

  // A side never uses both weight halves while the other side has a streamed group queued or under way
  logic [1:0] side_uses [0:1];

  assign side_uses[0] = side_uses0;
  assign side_uses[1] = side_uses1;

  generate
    for (genvar side = 0; side < 2; side++) begin : g_half_rule
      one_half_beside_group: assert property (@(posedge clk) disable iff (!rst_n)
        group_open[1-side] |-> side_uses[side] != 2'b11)
      else begin
        failures++;
        $error("bw_comb: side %0d uses both weight halves while side %0d has a streamed group open",
               side, 1 - side);
      end
    end
  endgenerate

  // The context of a tile in the array is that of its last issue. A BF16 tile stays in the array for
  // three cycles after its last k, while the side may already show the context of its next job.
  logic [2:0] issued_ctx [0:1];

  always_ff @(posedge clk) begin
    for (int side = 0; side < 2; side++) begin
      if (issue[side]) begin
        issued_ctx[side] <= wread_ctx[side];
      end
    end
  end

  context_alone: assert property (@(posedge clk) disable iff (!rst_n)
    in_tile == 2'b11 |-> issued_ctx[0] != issued_ctx[1])
  else begin
    failures++;
    $error("bw_comb: both sides in a tile of context %0d", issued_ctx[0]);
  end

  // Beats of a context leave in interval order over both streams, and the beats of one interval are never
  // mixed with those of another. Intervals are queued per context and pass when they are taken and named by
  // layer and base vertex. A killed context's queues are cleared, and a beat that stays offered over a kill
  // is not checked, because its interval is gone.
  logic [31:0] iv_order [0:15][$];
  logic [1:0]  kept;

  always @(posedge clk) begin
    if (!rst_n) begin
      kept <= 2'b00;
      for (int index = 0; index < 16; index++) begin
        iv_order[index].delete();
      end
    end else begin
      for (int side = 0; side < 2; side++) begin
        logic [`BW_WUI_W-1:0] beat_info;
        logic [31:0] beat_id;
        int          index;

        beat_info = m_tile_info[`BW_WUI_W*side +: `BW_WUI_W];
        beat_id   = {beat_info[`BW_WUI_LAYER_SEQ], beat_info[`BW_WUI_IV_BASE]};
        index     = 2 * tile_ctx[side] + m_tile_pass[side];
        if (m_tile_valid[side] && m_tile_ready[side] && !kept[side] && !ctx_kill[tile_ctx[side]]) begin
          if (iv_order[index].size() == 0 || iv_order[index][0] != beat_id) begin
            failures++;
            $error("bw_comb: beat of context %0d, pass %0d, base vertex %0d left out of interval order",
                   tile_ctx[side], m_tile_pass[side], beat_info[`BW_WUI_IV_BASE]);
          end else if (m_tile_iv_last[side]) begin
            void'(iv_order[index].pop_front());
          end
        end
        if (m_tile_valid[side] && m_tile_ready[side]) begin
          kept[side] <= 1'b0;
        end else if (m_tile_valid[side] && ctx_kill[tile_ctx[side]]) begin
          kept[side] <= 1'b1;
        end
      end

      // An interval of hub pieces before the last has no rows and leaves no beats
      if (s_iv_valid && s_iv_ready && !ctx_kill[s_iv_ctx] &&
          s_iv_info[`BW_WUI_END_VERTEX] != s_iv_info[`BW_WUI_IV_BASE]) begin
        iv_order[2 * s_iv_ctx].push_back({s_iv_info[`BW_WUI_LAYER_SEQ], s_iv_info[`BW_WUI_IV_BASE]});
        if (s_iv_info[`BW_D_MLP_NEXT]) begin
          iv_order[2 * s_iv_ctx + 1].push_back({s_iv_info[`BW_WUI_LAYER_SEQ], s_iv_info[`BW_WUI_IV_BASE]});
        end
      end

      for (int context_index = 0; context_index < 8; context_index++) begin
        if (ctx_kill[context_index]) begin
          iv_order[2 * context_index].delete();
          iv_order[2 * context_index + 1].delete();
        end
      end
    end
  end

  no_killed_read: assert property (@(posedge clk) disable iff (!rst_n)
    m_rd_valid && m_rd_ready |-> !(ctx_kill[m_rd_ctx] && kill_seen[m_rd_ctx]))
  else begin
    failures++;
    $error("bw_comb: weight read of killed context %0d", m_rd_ctx);
  end

endmodule

bind bw_comb bw_comb_checker u_comb_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .ctx_kill        (ctx_kill),
  .s_iv_valid      (s_iv_valid),
  .s_iv_ready      (s_iv_ready),
  .s_iv_half       (s_iv_half),
  .s_iv_ctx        (s_iv_info[514:512]),
  .s_iv_info       (s_iv_info),
  .m_cr_valid      (m_cr_valid),
  .m_cr_ready      (m_cr_ready),
  .m_cr_half       (m_cr_half),
  .m_cr_vertex     (m_cr_vertex),
  .m_cr_group      (m_cr_group),
  .s_cr_valid      (s_cr_valid),
  .cr_ctx          ({g_side[1].u_side.iv_ctx[g_side[1].u_side.u_input.read_entry],
                     g_side[0].u_side.iv_ctx[g_side[0].u_side.u_input.read_entry]}),
  .m_release_valid (m_release_valid),
  .m_release_half  (m_release_half),
  .m_rd_valid      (m_rd_valid),
  .m_rd_ready      (m_rd_ready),
  .m_rd_ctx        (m_rd_ctx),
  .m_rd_win        (m_rd_win),
  .m_rd_offset     (m_rd_offset),
  .m_rd_two        (m_rd_two),
  .m_rd_tag        (m_rd_tag),
  .m_tile_valid    (m_tile_valid),
  .m_tile_ready    (m_tile_ready),
  .m_tile_vertex   (m_tile_vertex),
  .m_tile_col      (m_tile_col),
  .m_tile_iv_last  (m_tile_iv_last),
  .m_tile_info     (m_tile_info),
  .m_tile_pass     (m_tile_pass),
  .tag_valid       (tag_valid),
  .tag_ctx0        (tag_ctx[2:0]),
  .tag_ctx1        (tag_ctx[5:3]),
  .half_users0     (u_wbuf.half_users_reg[0]),
  .half_users1     (u_wbuf.half_users_reg[1]),
  .wbuf_we         (u_wbuf.wbuf_we),
  .wbuf_half       (u_wbuf.wbuf_half),
  .wread           (wread),
  .wread_half      (wread_half),
  .wread_ctx0      (cur_ctx[0]),
  .wread_ctx1      (cur_ctx[1]),
  .fetch_busy      (fetch_busy),
  .fetch_half      (u_wbuf.fetch_half_reg),
  .group_open      (group_open),
  .side_uses0      (u_wbuf.side_uses[0]),
  .side_uses1      (u_wbuf.side_uses[1]),
  .split           (split_reg),
  .in_tile         (in_tile),
  .quiet           (quiet),
  .issue           (side_issue),
  .issue_bf16      (tile_bf16),
  .issue_split     (cur_split),
  .pair_bf16       (pair_bf16_reg),
  .pair_quiet      ({pair_quiet_reg[1] >= 8'd128, pair_quiet_reg[0] >= 8'd128}),
  .pair_busy       (pair_busy),
  .iv_fill         (side_fill),
  .fill_entry      (fill_entry),
  .cur_entry       (cur_entry),
  .ent_open0       (ent_open[0]),
  .ent_open1       (ent_open[1]),
  .ent_ctx0        (ent_ctx[0]),
  .ent_ctx1        (ent_ctx[1]),
  .act_re          ({g_side[1].u_side.act_re, g_side[0].u_side.act_re}),
  .act_slot        ({g_side[1].u_side.slot_use_ptr[0], g_side[0].u_side.slot_use_ptr[0]}),
  .act_k           ({g_side[1].u_side.act_k, g_side[0].u_side.act_k}),
  .act_we          ({g_side[1].u_side.u_input.bank_we_reg, g_side[0].u_side.u_input.bank_we_reg}),
  .act_we_slot     ({g_side[1].u_side.u_input.write_slot_reg, g_side[0].u_side.u_input.write_slot_reg}),
  .act_we_block    ({g_side[1].u_side.u_input.bank_waddr_reg[0][9:`BW_COMB_ROW_W],
                     g_side[0].u_side.u_input.bank_waddr_reg[0][9:`BW_COMB_ROW_W]}),
  .park_overflow   ({g_side[1].u_side.u_input.park_push && !g_side[1].u_side.u_input.u_park.s_ready,
                     g_side[0].u_side.u_input.park_push && !g_side[0].u_side.u_input.u_park.s_ready}),
  .act_we_pair     ({&g_side[1].u_side.u_input.bank_set_we_reg, &g_side[0].u_side.u_input.bank_set_we_reg}),
  .slots_held      ({g_side[1].u_side.u_input.slots_held, g_side[0].u_side.u_input.slots_held})
);
