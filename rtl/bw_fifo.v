// First-word-fall-through FIFO

module bw_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam PTR_W = $clog2(DEPTH);
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [31:0] LAST_WORD = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_PTR = LAST_WORD[PTR_W-1:0];
  localparam [LEVEL_W-1:0] FULL = DEPTH_WORD[LEVEL_W-1:0];

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  reg [LEVEL_W-1:0] level_reg;
  reg [LEVEL_W-1:0] level_next;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_next;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_next;

  // Full stalls the source whatever the sink does, so s_ready has no path from m_ready.
  // Both handshakes stay low in reset, so no word is taken or shown while the state clears.
  assign s_ready = rst_n && (level_reg != FULL);
  assign level   = level_reg;

  // Count entries
  always @* begin
    level_next = level_reg;
    if (push && !pop) begin
      level_next = level_reg + 1'b1;
    end else if (pop && !push) begin
      level_next = level_reg - 1'b1;
    end
  end

  generate
    if (WIDTH * DEPTH <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      assign m_valid = rst_n && (level_reg != {LEVEL_W{1'b0}});
      assign m_data  = mem[rd_ptr_reg];

      // Advance pointers
      always @* begin
        wr_ptr_next = wr_ptr_reg;
        rd_ptr_next = rd_ptr_reg;
        if (push) begin
          wr_ptr_next = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
        end
        if (pop) begin
          rd_ptr_next = (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
        end
      end

      // Store pushed word
      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr_reg] <= s_data;
        end
      end
    end else begin : g_ram
      // Words wait in the RAM, then in a two-entry output queue that hides the read latency
      reg [LEVEL_W-1:0] stored_reg;
      reg [LEVEL_W-1:0] stored_next;
      reg inflight_reg;
      reg [1:0] out_count_reg;
      reg [1:0] out_count_next;
      reg [WIDTH-1:0] out_head_reg;
      reg [WIDTH-1:0] out_head_next;
      reg [WIDTH-1:0] out_tail_reg;
      reg [WIDTH-1:0] out_tail_next;

      wire [WIDTH-1:0] ram_rdata;

      // Bypass the RAM while it holds nothing, so an empty FIFO shows a word one cycle after its push
      wire bypass = push && (stored_reg == {LEVEL_W{1'b0}}) && !inflight_reg &&
                    ((out_count_reg != 2'd2) || pop);
      wire ram_we = push && !bypass;

      // Read only when the word will find room in the output queue
      wire [2:0] out_after_pop = {1'b0, out_count_reg} + {2'b00, inflight_reg} - {2'b00, pop};
      wire ram_re = (stored_reg != {LEVEL_W{1'b0}}) && (out_after_pop <= 3'd1);

      wire queue_in = inflight_reg || bypass;
      wire [WIDTH-1:0] queue_in_data = inflight_reg ? ram_rdata : s_data;

      assign m_valid = rst_n && (out_count_reg != 2'd0);
      assign m_data  = out_head_reg;

      bw_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .re   (ram_re),
          .raddr(rd_ptr_reg),
          .rdata(ram_rdata),
          .we   (ram_we),
          .waddr(wr_ptr_reg),
          .wdata(s_data)
      );

      // Advance RAM pointers
      always @* begin
        wr_ptr_next = wr_ptr_reg;
        rd_ptr_next = rd_ptr_reg;
        stored_next = stored_reg;
        if (ram_we) begin
          wr_ptr_next = (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
        end
        if (ram_re) begin
          rd_ptr_next = (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
        end
        if (ram_we && !ram_re) begin
          stored_next = stored_reg + 1'b1;
        end else if (ram_re && !ram_we) begin
          stored_next = stored_reg - 1'b1;
        end
      end

      // Update output queue
      always @* begin
        out_count_next = out_count_reg;
        out_head_next  = out_head_reg;
        out_tail_next  = out_tail_reg;
        case ({
          queue_in, pop
        })
          2'b10: begin
            out_count_next = out_count_reg + 1'b1;
            if (out_count_reg == 2'd0) begin
              out_head_next = queue_in_data;
            end else begin
              out_tail_next = queue_in_data;
            end
          end
          2'b01: begin
            out_count_next = out_count_reg - 1'b1;
            out_head_next  = out_tail_reg;
          end
          2'b11: begin
            if (out_count_reg == 2'd1) begin
              out_head_next = queue_in_data;
            end else begin
              out_head_next = out_tail_reg;
              out_tail_next = queue_in_data;
            end
          end
          default: begin
          end
        endcase
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          stored_reg    <= {LEVEL_W{1'b0}};
          inflight_reg  <= 1'b0;
          out_count_reg <= 2'd0;
        end else begin
          stored_reg    <= stored_next;
          inflight_reg  <= ram_re;
          out_count_reg <= out_count_next;
        end
        out_head_reg <= out_head_next;
        out_tail_reg <= out_tail_next;
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg  <= {LEVEL_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      level_reg  <= level_next;
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
    end
  end

endmodule
