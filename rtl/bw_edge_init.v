// Edge column pass
`include "bw_defs.vh"

module bw_edge_init (
    input  wire                  clk,
    input  wire                  rst_n,

    // Work unit
    input  wire                  start,
    input  wire                  enable,
    input  wire [`BW_EDGE_SLOT_W-1:0] slot,
    input  wire                  hub,
    input  wire [`BW_OFF_W-1:0]  colptr_off,
    input  wire [`BW_OFF_W-1:0]  rowidx_off,
    input  wire [5:0]            self_low,
    input  wire [5:0]            coef_low,
    input  wire [31:0]           first_e,
    input  wire [31:0]           end_e,
    input  wire [10:0]           num_v,
    input  wire [23:0]           first_v,
    input  wire [23:0]           nv,
    input  wire                  with_self,

    // Slot regions
    output wire                  colptr_re,
    output wire [11:0]           colptr_raddr,
    input  wire [`BW_DATA_W-1:0] colptr_rdata,
    output wire                  rowidx_re,
    output wire [11:0]           rowidx_raddr,
    input  wire [`BW_DATA_W-1:0] rowidx_rdata,
    output wire                  self_re,
    output wire [11:0]           self_raddr,
    input  wire [`BW_DATA_W-1:0] self_rdata,
    output wire                  coef_re,
    output wire [11:0]           coef_raddr,
    input  wire [`BW_DATA_W-1:0] coef_rdata,

    // Column state and head of each column
    output wire                  col_we,
    output wire [9:0]            col_waddr,
    output wire [83:0]           col_wdata,
    output wire                  head_we,
    output wire [9:0]            head_waddr,
    output wire [24:0]           head_wdata,

    output reg                   fault,
    output reg  [`BW_FAULT_W-1:0] fault_code,
    output reg  [`BW_OFF_W-1:0]  fault_offset,
    output wire                  done
);

  localparam COLPTR_BEATS = `BW_EDGE_COLPTR_BEATS;
  localparam ROWIDX_BEATS = `BW_EDGE_ROWIDX_BEATS;
  localparam SELF_BEATS   = `BW_EDGE_SELF_BEATS;
  localparam COEF_BEATS   = `BW_EDGE_COEF_BEATS;
  localparam [24:0] NONE = 25'h1FF_FFFF;

  // Entry counter and two pipeline registers
  reg [10:0] entry_reg;
  reg        stage1_valid_reg;
  reg [10:0] stage1_entry_reg;
  reg [31:0] previous_reg;
  reg        stage2_valid_reg;
  reg [9:0]  stage2_column_reg;
  reg [12:0] stage2_start_reg;
  reg [12:0] stage2_end_reg;
  reg [3:0]  colptr_lane_reg;
  reg [3:0]  rowidx_lane_reg;
  reg [4:0]  self_lane_reg;
  reg [4:0]  coef_lane_reg;

  wire [31:0] pointer  = colptr_rdata[colptr_lane_reg * 32 +: 32];
  wire [31:0] head_row = rowidx_rdata[rowidx_lane_reg * 32 +: 32];
  wire [15:0] selfcoef = self_rdata[self_lane_reg * 16 +: 16];
  wire [15:0] head_coef = coef_rdata[coef_lane_reg * 16 +: 16];

  // Clamp the column's edge range to the work unit
  wire [31:0] low_edge  = (previous_reg > first_e) ? ((previous_reg < end_e) ? previous_reg : end_e) : first_e;
  wire [31:0] high_edge = (pointer < end_e) ? ((pointer > low_edge) ? pointer : low_edge) : end_e;

  // Relative edge numbers fit 13 bits, and beat numbers drop the byte bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] low_relative  = low_edge - first_e;
  wire [31:0] high_relative = high_edge - first_e;
  wire [13:0] colptr_pos    = {8'd0, colptr_off[5:0]} + {1'b0, entry_reg, 2'b00};
  wire [15:0] rowidx_pos    = {10'd0, rowidx_off[5:0]} + {1'b0, low_relative[12:0], 2'b00};
  wire [14:0] self_pos      = {9'd0, self_low} + {3'd0, stage1_entry_reg[9:0] - 10'd1, 1'b0};
  wire [14:0] coef_pos      = {9'd0, coef_low} + {1'b0, low_relative[12:0], 1'b0};
  /* verilator lint_on UNUSEDSIGNAL */

  wire slice_first = hub ? (pointer > first_e) : (pointer != first_e);
  wire slice_last  = hub ? (pointer < end_e) : (pointer != end_e);
  wire has_edges   = (stage2_start_reg != stage2_end_reg);
  wire head_bad    = has_edges && (head_row >= {8'd0, nv});

  wire [23:0] vertex    = first_v + {14'd0, stage2_column_reg};
  wire [24:0] real_head = has_edges ? {1'b0, head_row[23:0]} : NONE;
  wire        stage1_column = stage1_valid_reg && (stage1_entry_reg != 11'd0);

  assign colptr_re    = enable && !fault && (entry_reg <= num_v);
  assign colptr_raddr = slot * COLPTR_BEATS + {4'd0, colptr_pos[13:6]};
  assign rowidx_re    = enable && stage1_column;
  assign rowidx_raddr = slot * ROWIDX_BEATS + {2'd0, rowidx_pos[15:6]};
  assign self_re      = rowidx_re;
  assign self_raddr   = slot * SELF_BEATS + {3'd0, self_pos[14:6]};
  assign coef_re      = rowidx_re;
  assign coef_raddr   = slot * COEF_BEATS + {3'd0, coef_pos[14:6]};

  assign col_we     = enable && stage2_valid_reg;
  assign col_waddr  = stage2_column_reg;
  assign col_wdata  = {head_coef, selfcoef, 1'b0, with_self, head_row[23:0], stage2_end_reg, stage2_start_reg};
  assign head_we    = col_we;
  assign head_waddr = stage2_column_reg;
  assign head_wdata = (with_self && ({1'b0, vertex} < real_head)) ? {1'b0, vertex} : real_head;
  assign done       = col_we && !head_bad && !fault && (stage2_column_reg == num_v[9:0] - 10'd1);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      entry_reg        <= 11'd0;
      stage1_valid_reg <= 1'b0;
      stage2_valid_reg <= 1'b0;
      fault            <= 1'b0;
    end else if (enable && !fault) begin
      stage1_valid_reg <= colptr_re;
      stage2_valid_reg <= stage1_column;

      // Read colptr entries in order
      if (colptr_re) begin
        entry_reg        <= entry_reg + 11'd1;
        stage1_entry_reg <= entry_reg;
        colptr_lane_reg  <= colptr_off[5:2] + entry_reg[3:0];
      end

      // Bound the column and read its first row and self coefficient
      if (stage1_valid_reg) begin
        previous_reg <= pointer;
        if (stage1_column) begin
          stage2_column_reg <= stage1_entry_reg[9:0] - 10'd1;
          stage2_start_reg  <= low_relative[12:0];
          stage2_end_reg    <= high_relative[12:0];
          rowidx_lane_reg   <= rowidx_off[5:2] + low_relative[3:0];
          self_lane_reg     <= self_pos[5:1];
          coef_lane_reg     <= coef_pos[5:1];
        end
        if (((stage1_entry_reg == 11'd0) && slice_first) || ((stage1_entry_reg == num_v) && slice_last)) begin
          fault        <= 1'b1;
          fault_code   <= `BW_FAULT_SLICE;
          fault_offset <= colptr_off + {{(`BW_OFF_W - 13) {1'b0}}, stage1_entry_reg, 2'b00};
        end
      end

      // Check the column's first row
      if (stage2_valid_reg && head_bad) begin
        fault        <= 1'b1;
        fault_code   <= `BW_FAULT_ROW_RANGE;
        fault_offset <= rowidx_off + {{(`BW_OFF_W - 15) {1'b0}}, stage2_start_reg, 2'b00};
      end
    end
  end

endmodule
