// Fault raise and hold of one context
`include "bw_defs.vh"

module bw_host_held (
    input wire clk,
    input wire rst_n,

    input wire live,

    // Fault reports of this cycle with the layer of each
    input wire [              7:0] s_valid,
    input wire [8*`BW_FAULT_W-1:0] s_code,
    input wire [ 8*`BW_ADDR_W-1:0] s_addr,
    input wire [8*`BW_LAYER_W-1:0] s_layer,

    // Layer being completed (DONE_COUNT modulo the layer tag)
    input wire [`BW_LAYER_W-1:0] done_layer,

    output wire                   m_valid,
    output wire [`BW_FAULT_W-1:0] m_code,
    output wire [ `BW_ADDR_W-1:0] m_addr,

    output wire held,
    output wire held_state,
    output wire held_due
);

  localparam CODE_W = `BW_FAULT_W;
  localparam ADDR_W = `BW_ADDR_W;
  localparam LW = `BW_LAYER_W;

  reg              held_valid_reg;
  reg [CODE_W-1:0] held_code_reg;
  reg [ADDR_W-1:0] held_addr_reg;
  reg [    LW-1:0] held_layer_reg;

  // Sort reports into the layer being completed and later layers
  wire [       7:0] now_valid;
  wire [       7:0] later_valid;
  wire [8*LW+8*CODE_W-1:0] later_key;

  genvar i;
  generate
    for (i = 0; i < 8; i = i + 1) begin : g_report
      wire [LW-1:0] distance = s_layer[i*LW+:LW] - done_layer;

      assign now_valid[i] = s_valid[i] && (distance == {LW{1'b0}});
      assign later_valid[i] = s_valid[i] && (distance != {LW{1'b0}});
      assign later_key[i*(LW+CODE_W)+:LW+CODE_W] = {distance, s_code[i*CODE_W+:CODE_W]};
    end
  endgenerate

  // Raise the held fault once its layer is the one being completed. A kill drops it in its
  // own cycle, before the register clears.
  wire [LW-1:0] held_distance = held_layer_reg - done_layer;
  wire          held_live     = held_valid_reg && live;

  assign held_due = held_live && (held_distance == {LW{1'b0}});

  // Pick the lowest code among faults raised now, the held one included
  bw_host_fault #(
      .N     (9),
      .CODE_W(CODE_W)
  ) u_now (
      .s_valid({held_due, now_valid}),
      .s_code ({held_code_reg, s_code}),
      .s_addr ({held_addr_reg, s_addr}),
      .m_valid(m_valid),
      .m_code (m_code),
      .m_addr (m_addr)
  );

  // Pick the earliest later layer, then its lowest code
  wire                 later_any;
  wire [LW+CODE_W-1:0] later_pick;
  wire [     ADDR_W-1:0] later_addr;

  bw_host_fault #(
      .N     (8),
      .CODE_W(LW + CODE_W)
  ) u_later (
      .s_valid(later_valid),
      .s_code (later_key),
      .s_addr (s_addr),
      .m_valid(later_any),
      .m_code (later_pick),
      .m_addr (later_addr)
  );

  wire [LW-1:0] later_distance = later_pick[CODE_W+:LW];
  wire          later_first = later_any && (!held_live || (later_distance < held_distance));

  // Keep the fault of the earliest later layer until a raise or a kill drops it
  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else if (!live || m_valid) begin
      held_valid_reg <= 1'b0;
    end else if (later_first) begin
      held_valid_reg <= 1'b1;
    end
    if (later_first) begin
      held_code_reg  <= later_pick[CODE_W-1:0];
      held_addr_reg  <= later_addr;
      held_layer_reg <= done_layer + later_distance;
    end
  end

  assign held       = held_live;
  assign held_state = held_valid_reg;

endmodule
