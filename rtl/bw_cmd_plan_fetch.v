// Colptr block fetch of the planner
`include "bw_defs.vh"

module bw_cmd_plan_fetch #(
    parameter SLOTS  = 4,
    parameter BYTE_W = 33
) (
    input wire clk,
    input wire rst_n,

    input wire [`BW_NCTX-1:0] ctx_clear,
    input wire [`BW_NCTX-1:0] ctx_stop,
    input wire [`BW_NCTX-1:0] plan_on,
    input wire [`BW_NCTX-1:0] fetch_on,

    // Layer start, end of the layer's planning and consumed slots
    input wire                 start_valid,
    input wire [`BW_CTX_W-1:0] start_ctx,
    input wire [   BYTE_W-1:0] start_byte,
    input wire [         31:0] start_colptr,
    input wire [         23:0] start_nv,
    input wire                 drop_valid,
    input wire                 free_valid,
    input wire [`BW_CTX_W-1:0] free_ctx,
    input wire [          1:0] free_slot,

    output wire [`BW_NCTX*SLOTS-1:0] slot_busy,
    output wire [`BW_NCTX*SLOTS-1:0] slot_ready,
    output wire [`BW_NCTX*SLOTS-1:0] slot_port,

    // Colptr reads
    output wire                    m_rd_valid,
    input  wire                    m_rd_ready,
    output wire [   `BW_CTX_W-1:0] m_rd_ctx,
    output wire [   `BW_OFF_W-1:0] m_rd_offset,
    output wire                    m_rd_two,
    output wire [   `BW_TAG_W-1:0] m_rd_tag,
    input  wire [             1:0] s_rsp_valid,
    input  wire [ 2*`BW_CTX_W-1:0] s_rsp_ctx,
    input  wire [             5:0] s_rsp_tag,
    input  wire [             1:0] s_rsp_beat,
    input  wire [             1:0] s_rsp_err,
    input  wire [2*`BW_DATA_W-1:0] s_rsp_data,

    // Beat reads of the planner
    input  wire                    ram_re,
    input  wire [             5:0] ram_raddr,
    output wire [2*`BW_DATA_W-1:0] ram_rdata
);

  localparam NCTX = `BW_NCTX;
  localparam CW = `BW_CTX_W;

  integer c;
  integer k;
  integer lane;
  genvar g;
  genvar s;

  reg [SLOTS-1:0] slot_busy_reg[0:NCTX-1];
  reg [SLOTS-1:0] slot_two_reg[0:NCTX-1];
  reg [SLOTS-1:0] slot_port_reg[0:NCTX-1];
  reg [2*SLOTS-1:0] slot_arrived_reg[0:NCTX-1];
  reg [1:0] tail_slot_reg[0:NCTX-1];
  reg [BYTE_W-1:0] fetch_byte_reg[0:NCTX-1];
  reg [BYTE_W-1:0] fetch_end_reg[0:NCTX-1];

  // Slot state seen by the planner
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_slots
      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        assign slot_ready[g*SLOTS+s] = slot_busy_reg[g][s] &&
                                       (slot_arrived_reg[g][2*s+:2] ==
                                        (slot_two_reg[g][s] ? 2'd2 : 2'd1));
      end
      assign slot_busy[g*SLOTS+:SLOTS] = slot_busy_reg[g];
      assign slot_port[g*SLOTS+:SLOTS] = slot_port_reg[g];
    end
  endgenerate

  // The end of the colptr array is summed one cycle after the layer starts, so the descriptor
  // multiplexer and the adder sit in different cycles. The layer is not in planning before
  // its set-up ends, so no fetch reads the end in between.
  reg                   end_pending_reg;
  reg  [        CW-1:0] end_ctx_reg;
  reg  [          31:0] end_start_reg;
  reg  [          23:0] end_nv_reg;
  wire [    BYTE_W-1:0] end_sum = {1'b0, end_start_reg} + {7'd0, end_nv_reg, 2'b00} + 33'd4;

  // Colptr buffer, one RAM per response port
  reg [1:0] ram_we;
  reg [5:0] ram_waddr[0:1];

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ram
      wire [   2:0] tag = s_rsp_tag[g*3+:3];
      wire [CW-1:0] ctx = s_rsp_ctx[g*CW+:CW];
      always @* begin
        ram_we[g]    = s_rsp_valid[g] && !s_rsp_err[g] && !ctx_clear[ctx] && plan_on[ctx];
        ram_waddr[g] = {ctx, tag[1:0], tag[2] | s_rsp_beat[g]};
      end
      bw_ram_1r1w #(
          .WIDTH(`BW_DATA_W),
          .DEPTH(64)
      ) u_ram (
          .clk  (clk),
          .re   (ram_re),
          .raddr(ram_raddr),
          .rdata(ram_rdata[g*`BW_DATA_W+:`BW_DATA_W]),
          .we   (ram_we[g]),
          .waddr(ram_waddr[g]),
          .wdata(s_rsp_data[g*`BW_DATA_W+:`BW_DATA_W])
      );
    end
  endgenerate

  // Pick a context with a colptr block to fetch, rotating
  reg [  NCTX-1:0] fetch_want;
  reg [  NCTX-1:0] fetch_two;
  reg [2*NCTX-1:0] fetch_twice;
  reg              fetch_any;
  reg [    CW-1:0] fetch_ctx;
  reg [    CW-1:0] fetch_pointer_reg;
  reg [BYTE_W-1:0] fetch_after;
  always @* begin
    for (c = 0; c < NCTX; c = c + 1) begin
      fetch_want[c] = !ctx_clear[c] && !ctx_stop[c] && fetch_on[c] &&
                      (fetch_byte_reg[c] < fetch_end_reg[c]) &&
                      !slot_busy_reg[c][tail_slot_reg[c]];
      fetch_after = fetch_byte_reg[c] + 33'd64;
      fetch_two[c] = !fetch_byte_reg[c][6] && (fetch_after < fetch_end_reg[c]);
    end
    fetch_twice = {fetch_want, fetch_want};
    fetch_any   = |fetch_want;
    fetch_ctx   = fetch_pointer_reg;
    for (k = NCTX - 1; k >= 0; k = k - 1) begin
      if (fetch_twice[{1'b0, fetch_pointer_reg}+k[CW:0]]) begin
        fetch_ctx = fetch_pointer_reg + k[CW-1:0];
      end
    end
  end

  reg           rd_valid_reg;
  reg  [CW-1:0] rd_ctx_reg;
  reg  [`BW_OFF_W-1:0] rd_off_reg;
  reg           rd_two_reg;
  reg  [   2:0] rd_tag_reg;
  wire          rd_load = fetch_any && (!rd_valid_reg || m_rd_ready);

  assign m_rd_valid  = rd_valid_reg;
  assign m_rd_ctx    = rd_ctx_reg;
  assign m_rd_offset = rd_off_reg;
  assign m_rd_two    = rd_two_reg;
  assign m_rd_tag    = {{(`BW_TAG_W - 3) {1'b0}}, rd_tag_reg};

  // A later assignment to a slot wins: a clear or stop over the planner's starts, drops and
  // frees, and those over arrivals and new reads
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_pointer_reg <= {CW{1'b0}};
      rd_valid_reg      <= 1'b0;
      end_pending_reg   <= 1'b0;
      for (c = 0; c < NCTX; c = c + 1) begin
        slot_busy_reg[c]    <= {SLOTS{1'b0}};
        slot_arrived_reg[c] <= {2 * SLOTS{1'b0}};
        tail_slot_reg[c]    <= 2'd0;
      end
    end else begin
      end_pending_reg <= 1'b0;

      // Set the colptr end of a layer just started
      if (end_pending_reg) begin
        fetch_end_reg[end_ctx_reg] <= end_sum;
      end

      // Issue colptr reads
      if (rd_valid_reg && m_rd_ready) begin
        rd_valid_reg <= 1'b0;
      end
      if (rd_load) begin
        rd_valid_reg <= 1'b1;
        rd_ctx_reg <= fetch_ctx;
        rd_off_reg <= {{(`BW_OFF_W - BYTE_W) {1'b0}}, fetch_byte_reg[fetch_ctx]};
        rd_two_reg <= fetch_two[fetch_ctx];
        rd_tag_reg <= {fetch_byte_reg[fetch_ctx][6], tail_slot_reg[fetch_ctx]};
        fetch_pointer_reg <= fetch_ctx + 1'b1;
        slot_busy_reg[fetch_ctx][tail_slot_reg[fetch_ctx]] <= 1'b1;
        slot_two_reg[fetch_ctx][tail_slot_reg[fetch_ctx]] <= fetch_two[fetch_ctx];
        slot_arrived_reg[fetch_ctx][2*tail_slot_reg[fetch_ctx]+:2] <= 2'd0;
        tail_slot_reg[fetch_ctx] <= tail_slot_reg[fetch_ctx] + 2'd1;
        fetch_byte_reg[fetch_ctx] <= fetch_byte_reg[fetch_ctx] +
                                     (fetch_two[fetch_ctx] ? 33'd128 : 33'd64);
      end

      // Count arriving beats
      for (lane = 0; lane < 2; lane = lane + 1) begin
        if (ram_we[lane]) begin
          slot_arrived_reg[ram_waddr[lane][5:3]][2*ram_waddr[lane][2:1]+:2] <=
              slot_arrived_reg[ram_waddr[lane][5:3]][2*ram_waddr[lane][2:1]+:2] + 2'd1;
          slot_port_reg[ram_waddr[lane][5:3]][ram_waddr[lane][2:1]] <= lane[0];
        end
      end

      // Start a layer's fetch
      if (start_valid) begin
        fetch_byte_reg[start_ctx] <= start_byte;
        end_pending_reg <= 1'b1;
        end_ctx_reg <= start_ctx;
        end_start_reg <= start_colptr;
        end_nv_reg <= start_nv;
        slot_busy_reg[start_ctx] <= {SLOTS{1'b0}};
        slot_arrived_reg[start_ctx] <= {2 * SLOTS{1'b0}};
        tail_slot_reg[start_ctx] <= 2'd0;
      end

      // Free the slots of a finished layer, then a consumed slot
      if (drop_valid) begin
        slot_busy_reg[free_ctx] <= {SLOTS{1'b0}};
      end
      if (free_valid) begin
        slot_busy_reg[free_ctx][free_slot] <= 1'b0;
      end

      // Clear contexts
      for (c = 0; c < NCTX; c = c + 1) begin
        if (ctx_clear[c] || ctx_stop[c]) begin
          slot_busy_reg[c]    <= {SLOTS{1'b0}};
          slot_arrived_reg[c] <= {2 * SLOTS{1'b0}};
          tail_slot_reg[c]    <= 2'd0;
        end
      end
    end
  end

endmodule
