// Post-processing unit checker
`include "bw_defs.vh"
`include "bw_post_tile.vh"

module bw_post_checker (
  input logic        clk,
  input logic        rst_n,
  input logic [7:0]  ctx_kill,

  input logic [1:0]  s_tile_valid,
  input logic [1:0]  s_tile_ready,
  input logic [2:0]  s_tile_ctx0,
  input logic [2:0]  s_tile_ctx1,
  input logic [1:0]  front_in,
  input logic [1:0]  front_out,
  input logic [2:0]  front_ctx0,
  input logic [2:0]  front_ctx1,

  input logic        m_wr_valid,
  input logic        m_wr_ready,
  input logic [2:0]  m_wr_ctx,
  input logic [`BW_OFF_W-1:0] m_wr_offset,
  input logic [3:0]  m_wr_len,
  input logic        m_wd_valid,
  input logic        m_wd_ready,
  input logic [63:0] m_wd_strb,
  input logic        m_wd_last,

  input logic        m_hw_valid,
  input logic        m_hw_ready,
  input logic [2:0]  m_hw_ctx,
  input logic [9:0]  m_hw_vertex,
  input logic [9:0]  m_hw_first,
  input logic [`BW_POST_MASK_W-1:0] m_hw_mask,
  input logic        m_hdone_valid,

  input logic        m_done_valid,
  input logic [2:0]  m_done_ctx,
  input logic [5:0]  writes_of_done,

  // Output-buffer ownership
  input logic [10:0] region0_used,
  input logic [10:0] region1_used,
  input logic        big,
  input logic        start_head,
  input logic        head_complete,
  input logic        head_live,

  // Burst queue against the region heads
  input logic        group_end,
  input logic [3:0]  end_slot,
  input logic [3:0]  end_head,
  input logic        drop,
  input logic [3:0]  drop_issue,
  input logic [3:0]  drop_head
);

  int failures = 0;

  // Handshakes hold until taken
  wr_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_wr_valid && !m_wr_ready && !ctx_kill[m_wr_ctx] |=>
      m_wr_valid && $stable({m_wr_ctx, m_wr_offset, m_wr_len}))
  else begin
    failures++;
    $error("bw_post: write request changed before it was taken");
  end

  wd_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_wd_valid && !m_wd_ready |=> m_wd_valid && $stable({m_wd_strb, m_wd_last}))
  else begin
    failures++;
    $error("bw_post: write data changed before it was taken");
  end

  hw_held: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_hw_valid && !m_hw_ready && !ctx_kill[m_hw_ctx] |=>
      m_hw_valid && $stable({m_hw_ctx, m_hw_vertex, m_hw_first, m_hw_mask}))
  else begin
    failures++;
    $error("bw_post: hidden row write changed before it was taken");
  end

  hw_not_empty: assert property (@(posedge clk) disable iff (!rst_n)
    m_hw_valid |-> m_hw_mask != '0 && m_hw_first % `BW_TILE_OUT == 0)
  else begin
    failures++;
    $error("bw_post: hidden row write without lanes or not on a tile boundary");
  end

  no_ready_in_reset: assert property (@(posedge clk)
    !rst_n |-> s_tile_ready == 2'b00 && !m_wr_valid && !m_wd_valid && !m_done_valid && !m_hw_valid && !m_hdone_valid)
  else begin
    failures++;
    $error("bw_post: handshake active in reset");
  end

  // Bursts are whole beats within 1 KB of the offset
  burst_shape: assert property (@(posedge clk) disable iff (!rst_n)
    m_wr_valid |-> m_wr_offset[5:0] == 6'd0 && ({1'b0, m_wr_offset[9:6]} + {1'b0, m_wr_len}) <= 5'd15)
  else begin
    failures++;
    $error("bw_post: burst at %h of %0d beats crosses 1 KB", m_wr_offset, m_wr_len + 1);
  end

  // Data beats follow their request, with last on the final beat
  int owed;
  int beat;
  int lengths [$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= 0;
      beat <= 0;
      lengths.delete();
    end else begin
      if (m_wr_valid && m_wr_ready) begin
        lengths.push_back(m_wr_len + 1);
      end
      if (m_wd_valid && m_wd_ready) begin
        if (lengths.size() == 0) begin
          failures++;
          $error("bw_post: write data before its request");
        end else if (m_wd_last != (beat + 1 == lengths[0])) begin
          failures++;
          $error("bw_post: wlast %0d on beat %0d of %0d", m_wd_last, beat, lengths[0]);
        end
        if (m_wd_last) begin
          beat <= 0;
          if (lengths.size() != 0) begin
            void'(lengths.pop_front());
          end
        end else begin
          beat <= beat + 1;
        end
      end
    end
  end

  no_empty_beat: assert property (@(posedge clk) disable iff (!rst_n)
    m_wd_valid |-> m_wd_strb != 64'd0)
  else begin
    failures++;
    $error("bw_post: write beat without strobes");
  end

  // Completion only once the layer's writes are acknowledged. The completion is registered from a
  // pick of the cycle before, so the kill of that cycle is judged. bw_host drops a completion that
  // meets a newer kill.
  logic [7:0] kill_at_pick;

  always_ff @(posedge clk) begin
    kill_at_pick <= ctx_kill;
  end

  done_after_writes: assert property (@(posedge clk) disable iff (!rst_n)
    m_done_valid |-> $past(writes_of_done) == 6'd0 && !kill_at_pick[m_done_ctx])
  else begin
    failures++;
    $error("bw_post: completion of context %0d with writes outstanding or after its kill", $sampled(m_done_ctx));
  end

  // The buffer never holds more than its size, and a group leaves only when whole
  ring_bounded: assert property (@(posedge clk) disable iff (!rst_n)
    big ? (region0_used <= 11'd1024 && region1_used == 11'd0) :
          (region0_used <= 11'd512 && region1_used <= 11'd512))
  else begin
    failures++;
    $error("bw_post: %0d and %0d beats of the regions in use", region0_used, region1_used);
  end

  flush_whole_group: assert property (@(posedge clk) disable iff (!rst_n)
    start_head |-> head_complete && head_live)
  else begin
    failures++;
    $error("bw_post: group flushed before its last beat was stored");
  end

  // The last beat of a group is read from the head of its region, and a dropped head is the group
  // under its region's issue cursor, so no burst of it was requested
  end_at_head: assert property (@(posedge clk) disable iff (!rst_n)
    group_end |-> end_slot == end_head)
  else begin
    failures++;
    $error("bw_post: group in slot %0d ended while slot %0d heads its region", end_slot, end_head);
  end

  drop_at_issue: assert property (@(posedge clk) disable iff (!rst_n)
    drop |-> drop_issue == drop_head)
  else begin
    failures++;
    $error("bw_post: head %0d dropped with the issue cursor at %0d", drop_head, drop_issue);
  end

  // Live beats of one context leave the two fronts in the order they were queued from the two
  // streams. A beat queued before or during a kill of its context is dead and may leave in any
  // order. Each entry is its stream, plus 2 once dead.
  int unsigned arrivals [8][$];
  logic [2:0] in_ctx [2];
  logic [2:0] out_ctx [2];

  assign in_ctx[0]  = s_tile_ctx0;
  assign in_ctx[1]  = s_tile_ctx1;
  assign out_ctx[0] = front_ctx0;
  assign out_ctx[1] = front_ctx1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ctx_index = 0; ctx_index < 8; ctx_index++) begin
        arrivals[ctx_index].delete();
      end
    end else begin
      for (int ctx_index = 0; ctx_index < 8; ctx_index++) begin
        if (ctx_kill[ctx_index]) begin
          foreach (arrivals[ctx_index][entry]) begin
            arrivals[ctx_index][entry] = arrivals[ctx_index][entry] | 2;
          end
        end
      end
      for (int stream = 0; stream < 2; stream++) begin
        if (front_out[stream]) begin
          automatic int found = -1;
          automatic bit older_live = 0;
          foreach (arrivals[out_ctx[stream]][entry]) begin
            if (found < 0) begin
              if (arrivals[out_ctx[stream]][entry] % 2 == stream) begin
                found = entry;
              end else if (arrivals[out_ctx[stream]][entry] < 2) begin
                older_live = 1;
              end
            end
          end
          if (found < 0) begin
            failures++;
            $error("bw_post: beat of context %0d left front %0d without arriving", out_ctx[stream], stream);
          end else begin
            if (arrivals[out_ctx[stream]][found] < 2 && older_live) begin
              failures++;
              $error("bw_post: beat of context %0d left front %0d ahead of an older beat", out_ctx[stream], stream);
            end
            arrivals[out_ctx[stream]].delete(found);
          end
        end
      end
      for (int stream = 0; stream < 2; stream++) begin
        if (front_in[stream]) begin
          arrivals[in_ctx[stream]].push_back(stream + (ctx_kill[in_ctx[stream]] ? 2 : 0));
        end
      end
    end
  end

endmodule

bind bw_post bw_post_checker u_post_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .ctx_kill       (ctx_kill),
  .s_tile_valid   (s_tile_valid),
  .s_tile_ready   (s_tile_ready),
  .s_tile_ctx0    (s_tile_info[514:512]),
  .s_tile_ctx1    (s_tile_info[`BW_WUI_W + 514:`BW_WUI_W + 512]),
  .front_in       (u_intake.front_in),
  .front_out      (u_intake.front_out),
  .front_ctx0     (u_intake.front_ctx[0]),
  .front_ctx1     (u_intake.front_ctx[1]),
  .m_wr_valid     (m_wr_valid),
  .m_wr_ready     (m_wr_ready),
  .m_wr_ctx       (m_wr_ctx),
  .m_wr_offset    (m_wr_offset),
  .m_wr_len       (m_wr_len),
  .m_wd_valid     (m_wd_valid),
  .m_wd_ready     (m_wd_ready),
  .m_wd_strb      (m_wd_strb),
  .m_wd_last      (m_wd_last),
  .m_hw_valid     (m_hw_valid),
  .m_hw_ready     (m_hw_ready),
  .m_hw_ctx       (m_hw_ctx),
  .m_hw_vertex    (m_hw_vertex),
  .m_hw_first     (m_hw_first),
  .m_hw_mask      (m_hw_mask),
  .m_hdone_valid  (m_hdone_valid),
  .m_done_valid   (m_done_valid),
  .m_done_ctx     (m_done_ctx),
  .writes_of_done (u_buffer.u_done.writes_reg[u_buffer.u_done.done_pick]),
  .region0_used   (u_buffer.used_reg[0]),
  .region1_used   (u_buffer.used_reg[1]),
  .big            (u_buffer.big_reg),
  .start_head     (u_buffer.start_any),
  .head_complete  (u_buffer.group_complete_reg[u_buffer.issue_slot[u_buffer.start_region]]),
  .head_live      (u_buffer.group_live_reg[u_buffer.issue_slot[u_buffer.start_region]]),
  .group_end      (u_buffer.group_end),
  .end_slot       (u_buffer.queue_slot),
  .end_head       (u_buffer.head_slot[u_buffer.read_region]),
  .drop           (u_buffer.drop_any),
  .drop_issue     (u_buffer.issue_ptr_reg[u_buffer.drop_region]),
  .drop_head      (u_buffer.head_reg[u_buffer.drop_region])
);
