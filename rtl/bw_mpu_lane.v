// Window check stage of one requester lane
`include "bw_defs.vh"

module bw_mpu_lane #(
    parameter PAYLOAD_W = 17
) (
    input wire clk,
    input wire rst_n,

    input wire [                    `BW_NCTX-1:0] ctx_kill,
    input wire [          `BW_NCTX*`BW_QOS_W-1:0] cfg_qos,
    input wire [         `BW_NCTX*`BW_USER_W-1:0] cfg_stream,
    input wire [`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base,
    input wire [`BW_NCTX*`BW_NWIN*`BW_WLEN_W-1:0] cfg_win_len,

    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [`BW_CTX_W-1:0] s_ctx,
    input  wire [          1:0] s_win,
    input  wire [`BW_OFF_W-1:0] s_offset,
    input  wire [          4:0] s_beats,
    input  wire [PAYLOAD_W-1:0] s_payload,

    input wire hold,

    output wire                  m_valid,
    input  wire                  m_ready,
    output wire [ `BW_CTX_W-1:0] m_ctx,
    output wire [`BW_ADDR_W-1:0] m_addr,
    output wire [ PAYLOAD_W-1:0] m_payload,
    output wire [ `BW_QOS_W-1:0] m_qos,
    output wire [`BW_USER_W-1:0] m_stream,

    output wire fault_request,
    input  wire fault_grant,

    output wire                leave,
    output wire                leave_pass,
    output wire [`BW_NCTX-1:0] held
);

  localparam NCTX = `BW_NCTX;
  localparam CTX_W = `BW_CTX_W;
  localparam ADDR_W = `BW_ADDR_W;
  localparam GRAN_W = `BW_GRAN_W;
  localparam WLEN_W = `BW_WLEN_W;
  localparam OFF_W = `BW_OFF_W;
  localparam QOS_W = `BW_QOS_W;
  localparam USER_W = `BW_USER_W;
  localparam ENTRY_W = 1 + QOS_W + USER_W + CTX_W + ADDR_W + PAYLOAD_W;

  localparam IN_W = CTX_W + 2 + OFF_W + 5 + PAYLOAD_W;

  // Register the request before the window check
  // Requesters drive their requests from logic, so the check starts from a register. The
  // fields load whenever the slot can take a request, so the late valid of a requester
  // reaches only the valid flop and not the enable of every field.
  reg                  in_valid_reg;
  reg  [     IN_W-1:0] in_reg;
  wire                 skid_free;
  reg                  sel_valid_reg;

  wire [    CTX_W-1:0] in_ctx = in_reg[2+OFF_W+5+PAYLOAD_W+:CTX_W];
  wire [          1:0] in_win = in_reg[OFF_W+5+PAYLOAD_W+:2];
  wire [    OFF_W-1:0] in_offset = in_reg[5+PAYLOAD_W+:OFF_W];
  wire [          4:0] in_beats = in_reg[PAYLOAD_W+:5];
  wire [PAYLOAD_W-1:0] in_payload = in_reg[0+:PAYLOAD_W];

  wire                 sel_room = !sel_valid_reg || skid_free;
  wire                 in_room = !in_valid_reg || sel_room;

  assign s_ready = rst_n && in_room;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else if (s_ready) begin
      in_valid_reg <= s_valid;
    end
    if (in_room) begin
      in_reg <= {s_ctx, s_win, s_offset, s_beats, s_payload};
    end
  end

  // Select the window and context fields with a flat mux
  wire    [ CTX_W+1:0] win_index = {in_ctx, in_win};
  reg     [GRAN_W-1:0] win_base;
  reg     [WLEN_W-1:0] win_len;
  reg     [ QOS_W-1:0] qos;
  reg     [USER_W-1:0] stream;
  integer              index;

  always @* begin
    win_base = {GRAN_W{1'b0}};
    win_len  = {WLEN_W{1'b0}};
    qos      = {QOS_W{1'b0}};
    stream   = {USER_W{1'b0}};
    for (index = 0; index < NCTX * `BW_NWIN; index = index + 1) begin
      if (win_index == index[CTX_W+1:0]) begin
        win_base = cfg_win_base[index*GRAN_W+:GRAN_W];
        win_len  = cfg_win_len[index*WLEN_W+:WLEN_W];
      end
    end
    for (index = 0; index < NCTX; index = index + 1) begin
      if (in_ctx == index[CTX_W-1:0]) begin
        qos    = cfg_qos[index*QOS_W +: QOS_W];
        stream = cfg_stream[index*USER_W +: USER_W];
      end
    end
  end

  // Register the selected window and the request's extent
  // The window select and the address add did not fit one cycle together, so the check
  // takes a stage of its own. The stage advances whenever the skid entry is free.
  reg  [   GRAN_W-1:0] sel_base_reg;
  reg  [   WLEN_W-1:0] sel_len_reg;
  reg  [    QOS_W-1:0] sel_qos_reg;
  reg  [   USER_W-1:0] sel_stream_reg;
  reg  [    CTX_W-1:0] sel_ctx_reg;
  reg  [    OFF_W-1:0] sel_offset_reg;
  reg  [     WLEN_W:0] sel_need_reg;
  reg  [PAYLOAD_W-1:0] sel_payload_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_reg <= 1'b0;
    end else if (sel_room) begin
      sel_valid_reg <= in_valid_reg;
    end
    if (sel_room) begin
      sel_base_reg    <= win_base;
      sel_len_reg     <= win_len;
      sel_qos_reg     <= qos;
      sel_stream_reg  <= stream;
      sel_ctx_reg     <= in_ctx;
      sel_offset_reg  <= in_offset;
      sel_need_reg    <= {{(WLEN_W + 7 - OFF_W) {1'b0}}, in_offset[OFF_W-1:6]} + {{(WLEN_W - 4) {1'b0}}, in_beats};
      sel_payload_reg <= in_payload;
    end
  end

  // Check the request against its window
  wire [ ADDR_W-1:0] bus_addr = {sel_base_reg, 6'b000000} + {{(ADDR_W - OFF_W) {1'b0}}, sel_offset_reg};
  wire               pass = (sel_need_reg <= {1'b0, sel_len_reg});

  wire [ENTRY_W-1:0] entry_in = {pass, sel_qos_reg, sel_stream_reg, sel_ctx_reg, bus_addr, sel_payload_reg};

  // Output entry and skid entry
  reg                main_valid_reg;
  reg  [ENTRY_W-1:0] main_reg;
  reg                skid_valid_reg;
  reg  [ENTRY_W-1:0] skid_reg;
  reg                presented_reg;

  wire               main_pass = main_reg[ENTRY_W-1];
  wire [  CTX_W-1:0] main_ctx = main_reg[ADDR_W+PAYLOAD_W+:CTX_W];
  wire [  CTX_W-1:0] skid_ctx = skid_reg[ADDR_W+PAYLOAD_W+:CTX_W];
  wire               killed = ctx_kill[main_ctx];

  // A request already shown downstream stays there until taken, even once killed
  wire               present = main_valid_reg && main_pass && (presented_reg || (!killed && !hold));
  wire               refuse = main_valid_reg && !main_pass && !killed && !hold;
  wire               drop = main_valid_reg && !presented_reg && killed && !hold;

  wire               take = present && m_ready;
  wire               accept = sel_valid_reg && skid_free;

  assign leave         = take || (refuse && fault_grant) || drop;
  assign leave_pass    = take;
  assign fault_request = refuse;

  assign skid_free     = !skid_valid_reg;
  assign m_valid       = rst_n && present;
  assign m_payload     = main_reg[0+:PAYLOAD_W];
  assign m_addr        = main_reg[PAYLOAD_W+:ADDR_W];
  assign m_ctx         = main_ctx;
  assign m_stream      = main_reg[ADDR_W+PAYLOAD_W+CTX_W+:USER_W];
  assign m_qos         = main_reg[ADDR_W+PAYLOAD_W+CTX_W+USER_W+:QOS_W];

  // Advance the entries
  always @(posedge clk) begin
    if (!rst_n) begin
      main_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      presented_reg  <= 1'b0;
    end else begin
      presented_reg <= present && !m_ready;
      if (skid_valid_reg) begin
        if (leave) begin
          main_valid_reg <= 1'b1;
          skid_valid_reg <= 1'b0;
        end
      end else if (!main_valid_reg || leave) begin
        main_valid_reg <= accept;
      end else if (accept) begin
        skid_valid_reg <= 1'b1;
      end
    end

    if (skid_valid_reg) begin
      if (leave) begin
        main_reg <= skid_reg;
      end
    end else if (!main_valid_reg || leave) begin
      if (accept) begin
        main_reg <= entry_in;
      end
    end else if (accept) begin
      skid_reg <= entry_in;
    end
  end

  // Contexts with a request in this lane
  genvar c;
  generate
    for (c = 0; c < NCTX; c = c + 1) begin : g_held
      assign held[c] = (main_valid_reg && (main_ctx == c)) || (skid_valid_reg && (skid_ctx == c)) ||
                       (sel_valid_reg && (sel_ctx_reg == c)) || (in_valid_reg && (in_ctx == c));
    end
  endgenerate

endmodule
