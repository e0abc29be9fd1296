// Edge window row deduplication
`include "bw_defs.vh"

module bw_edge_dedup (
    input  wire                              clk,
    input  wire                              rst_n,

    // Rows of the edges taken in one cycle, lane 0 first
    input  wire                              s_valid,
    input  wire [2:0]                        s_count,
    input  wire [`BW_EDGE_LANES*24-1:0]      s_rows,
    input  wire [10:0]                       s_base,
    input  wire                              s_close,
    input  wire                              s_marker,
    input  wire [`BW_CTX_W-1:0]              s_ctx,

    // Distinct rows to the row queues, which the scan keeps room for
    output reg                               m_push,
    output reg  [2:0]                        m_count,
    output reg  [`BW_EDGE_LANES*26-1:0]      m_items,
    output reg  [`BW_CTX_W-1:0]              m_ctx,

    output reg  [`BW_NCTX-1:0]               busy
);

  localparam LANES = `BW_EDGE_LANES;

  integer j;

  // Register the rows first, so the RAM read data never reaches the bitmap lookup
  reg                     valid_reg;
  reg [2:0]               count_reg;
  reg [LANES*24-1:0]      rows_reg;
  reg [10:0]              base_reg;
  reg                     close_reg;
  reg                     marker_reg;
  reg [`BW_CTX_W-1:0]     ctx_reg;

  // Rows seen in the open window, and its newest row, which waits for the window flag
  reg [2047:0]            seen_reg;
  reg                     held_valid_reg;
  reg [23:0]              held_row_reg;

  reg  [23:0] lane_row [0:LANES-1];
  reg  [10:0] lane_bit [0:LANES-1];
  reg  [LANES-1:0] lane_new;
  reg  [LANES*26-1:0] out_items;
  reg  [2:0]  out_count;
  reg         any_new;
  reg  [23:0] last_row;
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      lane_row[j] = rows_reg[j * 24 +: 24];
      lane_bit[j] = lane_row[j][10:0] - base_reg;
      lane_new[j] = (j[2:0] < count_reg) && !seen_reg[lane_bit[j]] &&
                    ((j == 0) || (lane_row[j] != lane_row[j-1]));
    end

    // Queue every new row but the newest, which is held
    out_items = {LANES*26{1'b0}};
    out_count = 3'd0;
    any_new   = 1'b0;
    last_row  = held_row_reg;
    for (j = 0; j < LANES; j = j + 1) begin
      if (lane_new[j]) begin
        if (any_new || held_valid_reg) begin
          out_items[out_count[1:0] * 26 +: 26] = {1'b0, last_row, 1'b0};
          out_count = out_count + 3'd1;
        end
        any_new  = 1'b1;
        last_row = lane_row[j];
      end
    end

    // Flag the newest row when the window closes
    if (close_reg) begin
      out_items[out_count[1:0] * 26 +: 26] = {1'b0, last_row, 1'b1};
      out_count = out_count + 3'd1;
    end
  end

  always @* begin
    busy = {`BW_NCTX{1'b0}};
    if (valid_reg) begin
      busy[ctx_reg] = 1'b1;
    end
    if (m_push) begin
      busy[m_ctx] = 1'b1;
    end
  end

  // Register the queue writes, so the queue pointers start from flops
  always @(posedge clk) begin
    if (!rst_n) begin
      m_push <= 1'b0;
    end else begin
      m_push <= valid_reg && (marker_reg || (out_count != 3'd0));
    end
  end

  always @(posedge clk) begin
    m_count <= marker_reg ? 3'd1 : out_count;
    m_items <= marker_reg ? {{((LANES-1)*26){1'b0}}, 1'b1, 25'd0} : out_items;
    m_ctx   <= ctx_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      held_valid_reg <= 1'b0;
      seen_reg       <= 2048'd0;
    end else begin
      valid_reg <= s_valid;

      if (valid_reg) begin
        if (close_reg || marker_reg) begin
          seen_reg       <= 2048'd0;
          held_valid_reg <= 1'b0;
        end else begin
          for (j = 0; j < LANES; j = j + 1) begin
            if (lane_new[j]) begin
              seen_reg[lane_bit[j]] <= 1'b1;
            end
          end
          if (any_new) begin
            held_valid_reg <= 1'b1;
            held_row_reg   <= last_row;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      count_reg  <= s_count;
      rows_reg   <= s_rows;
      base_reg   <= s_base;
      close_reg  <= s_close;
      marker_reg <= s_marker;
      ctx_reg    <= s_ctx;
    end
  end

endmodule
