// Aggregation input queue with visible entries

module bw_agg_queue #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,

    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,

    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    // Every slot, for checks against the items still queued
    output wire [      DEPTH-1:0] held,
    output wire [DEPTH*WIDTH-1:0] entries
);

  localparam PTR_W = $clog2(DEPTH);
  localparam LEVEL_W = $clog2(DEPTH + 1);

  localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];

  reg [DEPTH-1:0] held_reg;
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = level_reg != FULL;
  assign m_valid = level_reg != {LEVEL_W{1'b0}};
  assign m_data  = entries[read_ptr_reg*WIDTH+:WIDTH];
  assign held    = held_reg;

  // Keep each slot in its own register, which every check can read at once
  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_slot
      reg [WIDTH-1:0] slot_reg;

      assign entries[index*WIDTH+:WIDTH] = slot_reg;

      always @(posedge clk) begin
        if (push && write_ptr_reg == index) begin
          slot_reg <= s_data;
        end
      end
    end
  endgenerate

  // Advance pointers and slot flags
  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg      <= {DEPTH{1'b0}};
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg  <= {PTR_W{1'b0}};
      level_reg     <= {LEVEL_W{1'b0}};
    end else begin
      if (push) begin
        held_reg[write_ptr_reg] <= 1'b1;
        write_ptr_reg           <= write_ptr_reg + 1'b1;
      end
      if (pop) begin
        held_reg[read_ptr_reg] <= 1'b0;
        read_ptr_reg           <= read_ptr_reg + 1'b1;
      end
      level_reg <= level_reg + {{(LEVEL_W - 1) {1'b0}}, push} - {{(LEVEL_W - 1) {1'b0}}, pop};
    end
  end

endmodule
