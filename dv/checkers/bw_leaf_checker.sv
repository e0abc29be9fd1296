// FIFO and skid buffer checkers

module bw_fifo_checker #(
  parameter WIDTH = 8,
  parameter DEPTH = 4
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       s_valid,
  input logic                       s_ready,
  input logic                       m_valid,
  input logic                       m_ready,
  input logic [WIDTH-1:0]           m_data,
  input logic [$clog2(DEPTH+1)-1:0] level
);

  int failures = 0;

  logic push;
  logic pop;

  assign push = s_valid && s_ready;
  assign pop  = m_valid && m_ready;

  // Handshakes
  no_push_when_full: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && push |-> level < DEPTH)
  else begin
    failures++;
    $error("bw_fifo: push accepted at level %0d", level);
  end

  no_pop_when_empty: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_valid |-> level != 0)
  else begin
    failures++;
    $error("bw_fifo: m_valid with level 0");
  end

  // Start every attempt only while rst_n is sampled high, because disable iff
  // sees the release of the synchronous reset in the cycle before it takes effect
  hold_until_taken: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_valid && !m_ready |=> m_valid && $stable(m_data))
  else begin
    failures++;
    $error("bw_fifo: output word changed before it was taken");
  end

  // Occupancy
  level_in_range: assert property (@(posedge clk) disable iff (!rst_n)
    level <= DEPTH)
  else begin
    failures++;
    $error("bw_fifo: level %0d above depth", level);
  end

  level_counts: assert property (@(posedge clk) disable iff (!rst_n)
    ##1 rst_n && $past(rst_n) |-> level == $past(level) + $past(push) - $past(pop))
  else begin
    failures++;
    $error("bw_fifo: level %0d does not follow pushes and pops", level);
  end

  ready_when_not_full: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |-> s_ready == (level != DEPTH))
  else begin
    failures++;
    $error("bw_fifo: s_ready disagrees with level %0d", level);
  end

endmodule

module bw_skid_checker #(
  parameter WIDTH = 8
) (
  input logic             clk,
  input logic             rst_n,
  input logic             s_valid,
  input logic             s_ready,
  input logic             m_valid,
  input logic             m_ready,
  input logic [WIDTH-1:0] m_data
);

  int failures = 0;

  // Handshakes
  // Start every attempt only while rst_n is sampled high, because disable iff
  // sees the release of the synchronous reset in the cycle before it takes effect
  hold_until_taken: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && m_valid && !m_ready |=> m_valid && $stable(m_data))
  else begin
    failures++;
    $error("bw_skid: output word changed before it was taken");
  end

  // A full skid entry implies a full output entry
  skid_behind_output: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && !s_ready |-> m_valid)
  else begin
    failures++;
    $error("bw_skid: s_ready low with no output word");
  end

  skid_fills_on_stall: assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && s_valid && s_ready && m_valid && !m_ready |=> !s_ready)
  else begin
    failures++;
    $error("bw_skid: stalled push not held in the skid entry");
  end

endmodule

bind bw_fifo bw_fifo_checker #(
  .WIDTH (WIDTH),
  .DEPTH (DEPTH)
) u_fifo_checker (
  .clk     (clk),
  .rst_n   (rst_n),
  .s_valid (s_valid),
  .s_ready (s_ready),
  .m_valid (m_valid),
  .m_ready (m_ready),
  .m_data  (m_data),
  .level   (level)
);

bind bw_skid bw_skid_checker #(
  .WIDTH (WIDTH)
) u_skid_checker (
  .clk     (clk),
  .rst_n   (rst_n),
  .s_valid (s_valid),
  .s_ready (s_ready),
  .m_valid (m_valid),
  .m_ready (m_ready),
  .m_data  (m_data)
);
