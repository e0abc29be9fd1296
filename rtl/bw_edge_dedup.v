// Edge window row deduplication
`include "bw_defs.vh"

module bw_edge_dedup (
    input  wire                              clk,
    input  wire                              rst_n,

    // Rows of the edges taken in one cycle, lane 0 first
    input  wire                              s_valid,
    input  wire [2:0]                        s_count,
    input  wire [`BW_EDGE_LANES*24-1:0]      s_rows,
    // Row bits above the largest window stay out of the bitmap
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [10:0]                       s_base,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                              s_close,
    input  wire                              s_marker,
    input  wire [`BW_CTX_W-1:0]              s_ctx,
    output wire                              close_ready,

    // Groups of distinct rows to the row queues, which the scan keeps room for
    output reg                               m_push,
    output reg  [2:0]                        m_count,
    output reg  [`BW_EDGE_LANES*27-1:0]      m_items,
    output reg  [`BW_CTX_W-1:0]              m_ctx,

    output reg  [`BW_NCTX-1:0]               busy
);

  localparam LANES  = `BW_EDGE_LANES;
  localparam HEIGHT = `BW_GATHER_SLOTS / 2;
  localparam BIT_W  = $clog2(HEIGHT);

  integer i;
  integer j;
  integer k;

  // Register the rows first, so the RAM read data never reaches the bitmap lookup
  reg                     valid_reg;
  reg [2:0]               count_reg;
  reg [LANES*24-1:0]      rows_reg;
  reg [BIT_W-1:0]         base_reg;
  reg                     close_reg;
  reg                     marker_reg;
  reg [`BW_CTX_W-1:0]     ctx_reg;

  // Rows seen in the open window
  reg [HEIGHT-1:0]        seen_reg;

  // New rows not yet in a group. At least one stays behind until the window closes, so the
  // close always has a row to flag.
  reg [23:0]              pend_reg [0:LANES-1];
  reg [2:0]               pend_count_reg;
  reg                     flush_reg;

  // The cycle after a close may still owe the window's last group
  assign close_ready = !flush_reg && !(valid_reg && (close_reg || marker_reg));

  // Find the new rows of this cycle
  reg  [23:0]      lane_row [0:LANES-1];
  reg  [BIT_W-1:0] lane_bit [0:LANES-1];
  reg  [LANES-1:0] lane_new;
  reg  [23:0]      new_row [0:LANES-1];
  reg  [2:0]       new_count;
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      lane_row[j] = rows_reg[j * 24 +: 24];
      lane_bit[j] = lane_row[j][BIT_W-1:0] - base_reg;
      lane_new[j] = valid_reg && !marker_reg && (j[2:0] < count_reg) && !seen_reg[lane_bit[j]];
    end

    // Drop a row repeated in an earlier lane, which the single-window pass can bring from another column
    for (j = 1; j < LANES; j = j + 1) begin
      for (k = 0; k < j; k = k + 1) begin
        if (lane_row[j] == lane_row[k]) begin
          lane_new[j] = 1'b0;
        end
      end
    end

    // Pack them to the front
    new_count = 3'd0;
    for (j = 0; j < LANES; j = j + 1) begin
      new_row[j] = 24'd0;
    end
    for (j = 0; j < LANES; j = j + 1) begin
      if (lane_new[j]) begin
        new_row[new_count[1:0]] = lane_row[j];
        new_count = new_count + 3'd1;
      end
    end
  end

  // Append them to the waiting rows
  reg [23:0] all_row [0:2*LANES-1];
  reg [3:0]  all_count;
  always @* begin
    for (k = 0; k < 2 * LANES; k = k + 1) begin
      all_row[k] = 24'd0;
      if (k < LANES) begin
        if (k[2:0] < pend_count_reg) begin
          all_row[k] = pend_reg[k];
        end
      end
      for (i = 0; i < LANES; i = i + 1) begin
        if ((i[2:0] < new_count) && (k == {29'd0, pend_count_reg} + i)) begin
          all_row[k] = new_row[i];
        end
      end
    end
    all_count = {1'b0, pend_count_reg} + {1'b0, new_count};
  end

  // Form a group of four, or the window's last group when it closes
  wire rows_in   = valid_reg && !marker_reg;
  wire closing   = rows_in && close_reg;
  wire group_out = flush_reg || (closing && (all_count != 4'd0)) || (rows_in && (all_count > 4'd4));
  wire group_end = flush_reg || (closing && (all_count <= 4'd4));

  reg [2:0]  group_count;
  reg [23:0] group_row [0:LANES-1];
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      group_row[j] = flush_reg ? pend_reg[j] : all_row[j];
    end
    if (flush_reg) begin
      group_count = pend_count_reg;
    end else if (all_count > 4'd4) begin
      group_count = 3'd4;
    end else begin
      group_count = all_count[2:0];
    end
  end

  // Group stage
  reg                 group_valid_reg;
  reg                 group_marker_reg;
  reg                 group_last_reg;
  reg [2:0]           group_count_reg;
  reg [24:0]          group_key_reg [0:LANES-1];
  reg [`BW_CTX_W-1:0] group_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      group_valid_reg <= 1'b0;
    end else begin
      group_valid_reg <= group_out || (valid_reg && marker_reg);
    end
  end

  // Unused lanes sort last
  always @(posedge clk) begin
    group_marker_reg <= !group_out;
    group_last_reg   <= group_end;
    group_count_reg  <= group_count;
    group_ctx_reg    <= ctx_reg;
    for (j = 0; j < LANES; j = j + 1) begin
      group_key_reg[j] <= {(j[2:0] >= group_count), group_row[j]};
    end
  end

  // Sort the group in three compare-exchange layers, each followed by a register
  reg [24:0] key_a [0:LANES-1];
  always @* begin
    key_a[0] = (group_key_reg[0] < group_key_reg[1]) ? group_key_reg[0] : group_key_reg[1];
    key_a[1] = (group_key_reg[0] < group_key_reg[1]) ? group_key_reg[1] : group_key_reg[0];
    key_a[2] = (group_key_reg[2] < group_key_reg[3]) ? group_key_reg[2] : group_key_reg[3];
    key_a[3] = (group_key_reg[2] < group_key_reg[3]) ? group_key_reg[3] : group_key_reg[2];
  end

  reg                 pair_valid_reg;
  reg                 pair_marker_reg;
  reg                 pair_last_reg;
  reg [2:0]           pair_count_reg;
  reg [24:0]          pair_key_reg [0:LANES-1];
  reg [`BW_CTX_W-1:0] pair_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= group_valid_reg;
    end
  end

  always @(posedge clk) begin
    pair_marker_reg <= group_marker_reg;
    pair_last_reg   <= group_last_reg;
    pair_count_reg  <= group_count_reg;
    pair_ctx_reg    <= group_ctx_reg;
    for (j = 0; j < LANES; j = j + 1) begin
      pair_key_reg[j] <= key_a[j];
    end
  end

  reg [24:0] key_b [0:LANES-1];
  always @* begin
    key_b[0] = (pair_key_reg[0] < pair_key_reg[2]) ? pair_key_reg[0] : pair_key_reg[2];
    key_b[2] = (pair_key_reg[0] < pair_key_reg[2]) ? pair_key_reg[2] : pair_key_reg[0];
    key_b[1] = (pair_key_reg[1] < pair_key_reg[3]) ? pair_key_reg[1] : pair_key_reg[3];
    key_b[3] = (pair_key_reg[1] < pair_key_reg[3]) ? pair_key_reg[3] : pair_key_reg[1];
  end

  reg                 sort_valid_reg;
  reg                 sort_marker_reg;
  reg                 sort_last_reg;
  reg [2:0]           sort_count_reg;
  reg [24:0]          sort_key_reg [0:LANES-1];
  reg [`BW_CTX_W-1:0] sort_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sort_valid_reg <= 1'b0;
    end else begin
      sort_valid_reg <= pair_valid_reg;
    end
  end

  always @(posedge clk) begin
    sort_marker_reg <= pair_marker_reg;
    sort_last_reg   <= pair_last_reg;
    sort_count_reg  <= pair_count_reg;
    sort_ctx_reg    <= pair_ctx_reg;
    for (j = 0; j < LANES; j = j + 1) begin
      sort_key_reg[j] <= key_b[j];
    end
  end

  reg [24:0] key_c [0:LANES-1];
  always @* begin
    key_c[0] = sort_key_reg[0];
    key_c[1] = (sort_key_reg[1] < sort_key_reg[2]) ? sort_key_reg[1] : sort_key_reg[2];
    key_c[2] = (sort_key_reg[1] < sort_key_reg[2]) ? sort_key_reg[2] : sort_key_reg[1];
    key_c[3] = sort_key_reg[3];
  end

  // Flag the first row of every group, and the largest row of the window's last group
  reg [LANES*27-1:0] out_items;
  always @* begin
    for (j = 0; j < LANES; j = j + 1) begin
      out_items[j * 27 +: 27] = {(j == 0), 1'b0, key_c[j][23:0],
                                 sort_last_reg && (j[2:0] == sort_count_reg - 3'd1)};
    end
  end

  always @* begin
    busy = {`BW_NCTX{1'b0}};
    if (valid_reg || (pend_count_reg != 3'd0) || flush_reg) begin
      busy[ctx_reg] = 1'b1;
    end
    if (group_valid_reg) begin
      busy[group_ctx_reg] = 1'b1;
    end
    if (pair_valid_reg) begin
      busy[pair_ctx_reg] = 1'b1;
    end
    if (sort_valid_reg) begin
      busy[sort_ctx_reg] = 1'b1;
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
      m_push <= sort_valid_reg;
    end
  end

  always @(posedge clk) begin
    m_count <= sort_marker_reg ? 3'd1 : sort_count_reg;
    m_items <= sort_marker_reg ? {{((LANES-1)*27){1'b0}}, 2'b11, 25'd0} : out_items;
    m_ctx   <= sort_ctx_reg;
  end

  // Keep the rows left over, and clear the bitmap when the window closes
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      pend_count_reg <= 3'd0;
      flush_reg      <= 1'b0;
      seen_reg       <= {HEIGHT{1'b0}};
    end else begin
      valid_reg <= s_valid;
      flush_reg <= 1'b0;

      if (flush_reg) begin
        pend_count_reg <= 3'd0;
      end else if (rows_in) begin
        if (all_count > 4'd4) begin
          pend_count_reg <= all_count[2:0] - 3'd4;
          for (j = 0; j < LANES; j = j + 1) begin
            pend_reg[j] <= all_row[j + LANES];
          end
          flush_reg <= close_reg;
        end else if (close_reg) begin
          pend_count_reg <= 3'd0;
        end else begin
          pend_count_reg <= all_count[2:0];
          for (j = 0; j < LANES; j = j + 1) begin
            pend_reg[j] <= all_row[j];
          end
        end
      end

      if (valid_reg) begin
        if (close_reg || marker_reg) begin
          seen_reg <= {HEIGHT{1'b0}};
        end else begin
          for (j = 0; j < LANES; j = j + 1) begin
            if (lane_new[j]) begin
              seen_reg[lane_bit[j]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      count_reg  <= s_count;
      rows_reg   <= s_rows;
      base_reg   <= s_base[BIT_W-1:0];
      close_reg  <= s_close;
      marker_reg <= s_marker;
      ctx_reg    <= s_ctx;
    end
  end

endmodule
