// Gather row lookup, one slot bank
`include "bw_defs.vh"

module bw_gather_bank #(
    parameter BANK        = 0,
    parameter BANK_W      = 3,
    parameter SLOT_W      = 12,
    parameter BANK_SLOT_W = 9,
    parameter BANK_FILL_W = 5,
    parameter FILL_W      = 8,
    parameter JOBS        = 4,
    parameter JOB_PTR_W   = 2,
    parameter WINDOW_W    = 16,
    parameter LANES       = 8,
    parameter JOB_W       = FILL_W + (`BW_OFF_W - 6) + 6 + `BW_CTX_W
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [`BW_NCTX-1:0]          ctx_kill,

    // Rows held in the transfer registers
    input  wire [LANES*24-1:0]          rows,
    input  wire [LANES-1:0]             pending,
    input  wire [LANES*SLOT_W-1:0]      slots,
    input  wire [LANES*6-1:0]           beats,
    output reg  [LANES-1:0]             pick,

    // Selection queue control and shared fields
    input  wire                         select_push,
    input  wire                         select_pop,
    input  wire                         select_write,
    input  wire                         select_read,
    input  wire [11:0]                  select_bytes,
    input  wire                         select_half,
    input  wire [`BW_CTX_W-1:0]         select_ctx,

    // Slot state and window counts
    input  wire [(1<<BANK_SLOT_W)-1:0]  slot_valid,
    input  wire [(1<<BANK_SLOT_W)-1:0]  slot_half,
    input  wire                         geometry_change,
    input  wire [5:0]                   geometry_stride,
    input  wire [1:0]                   clear_half,
    input  wire [1:0]                   half_keep,
    input  wire [WINDOW_W-1:0]          row_windows,
    input  wire [WINDOW_W-1:0]          retired_windows,
    input  wire                         windows_wrap,

    // Decision register, shared fields
    input  wire [`BW_CTX_W-1:0]         r2_ctx,
    input  wire                         r2_half,
    input  wire [31:0]                  r2_base,
    input  wire                         r2_killed,
    output wire                         r2_valid,
    output wire                         r2_alloc,
    output wire                         r2_done,

    // Allocation
    input  wire [(1<<BANK_FILL_W)-1:0]  fill_valid,
    output wire [SLOT_W-1:0]            alloc_slot,
    output wire [FILL_W-1:0]            alloc_fill,
    output wire [SLOT_W:0]              alloc_base,
    output wire [5:0]                   alloc_beats,
    output wire [23:0]                  alloc_row,

    // Fetch job queue
    input  wire                         queue_pop,
    output wire                         queue_have,
    output wire                         queue_live,
    output wire [JOB_W-1:0]             queue_head,
    output reg  [`BW_NCTX-1:0]          queue_busy
);

  localparam TAG_RAM_W  = 24 + `BW_CTX_W + WINDOW_W;
  localparam BANK_FILLS = 1 << BANK_FILL_W;
  localparam [BANK_W-1:0] BANK_BITS = BANK;

  integer k;


  // Take the first pending row of this bank, head transfer first
  reg seen;
  always @* begin
    seen = 1'b0;
    for (k = 0; k < LANES; k = k + 1) begin
      pick[k] = pending[k] && (rows[k*24 +: BANK_W] == BANK_BITS) && !seen;
      seen    = seen || (pending[k] && (rows[k*24 +: BANK_W] == BANK_BITS));
    end
  end

  reg [23:0] row;
  reg [SLOT_W-1:0] slot;
  reg [5:0]  count;
  always @* begin
    row   = 24'd0;
    slot  = {SLOT_W{1'b0}};
    count = 6'd0;
    for (k = 0; k < LANES; k = k + 1) begin
      if (pick[k]) begin
        row   = row | rows[k*24 +: 24];
        slot  = slot | slots[k*SLOT_W +: SLOT_W];
        count = count | beats[k*6 +: 6];
      end
    end
  end
  wire used = (pick != {LANES{1'b0}});

  // Selection queue of the bank
  reg [1:0]  select_valid_reg;
  reg [23:0] select_row_reg     [0:1];
  reg [SLOT_W-1:0] select_slot_reg [0:1];
  reg [5:0]  select_beats_reg   [0:1];
  wire        head_valid   = select_valid_reg[select_read];
  wire [23:0] head_row     = select_row_reg[select_read];
  wire [SLOT_W-1:0] head_slot = select_slot_reg[select_read];
  wire [5:0]  head_beats   = select_beats_reg[select_read];

  // Form the row times the row length as four partial products of 12 x 6 bits, which the
  // decision register adds to the base, because a whole product misses the clock. A row is at
  // most 2,048 bytes, so the high product fits 17 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [17:0] high_high = head_row[23:12] * select_bytes[11:6];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [17:0] high_low  = head_row[23:12] * select_bytes[5:0];
  wire [17:0] low_high  = head_row[11:0] * select_bytes[11:6];
  wire [17:0] low_low   = head_row[11:0] * select_bytes[5:0];
  wire [70:0] head_product = {high_high[16:0], high_low, low_high, low_low};

  wire [BANK_SLOT_W-1:0] index = head_slot[SLOT_W-1:BANK_W];

  // Slot state as it will be after this cycle
  wire read_on   = slot_valid[index];
  wire read_half = slot_half[index];

  // Decision register of the bank
  reg                 r2_valid_reg;
  reg [23:0]          r2_row_reg;
  reg [SLOT_W-1:0]    r2_slot_reg;
  reg [70:0]          r2_product_reg;
  reg [5:0]           r2_beats_reg;
  reg                 r2_on_reg;
  reg                 r2_slot_half_reg;
  reg                 r2_half_match_reg;
  reg                 r2_forward_reg;
  reg                 r2_forward_match_reg;
  reg [WINDOW_W-1:0]  r2_forward_window_reg;

  wire forward_alloc = r2_alloc && (r2_slot_reg == head_slot);
  wire read_on_next  = forward_alloc || (read_on && !geometry_change && !clear_half[read_half]);

  // Tag RAM bank: row, context and last window of each slot
  wire [TAG_RAM_W-1:0] tag_rdata;
  wire                 tag_we;
  wire [TAG_RAM_W-1:0] tag_wdata = {row_windows, r2_ctx, r2_row_reg};

  bw_ram_1r1w #(
    .WIDTH (TAG_RAM_W),
    .DEPTH (1 << BANK_SLOT_W)
  ) u_tag_ram (
    .clk   (clk),
    .re    (select_pop && head_valid),
    .raddr (index),
    .rdata (tag_rdata),
    .we    (tag_we),
    .waddr (r2_slot_reg[SLOT_W-1:BANK_W]),
    .wdata (tag_wdata)
  );

  // Hit and pin. A forwarded tag was compared a cycle early, so only one bit is selected
  // after the RAM, and the window is checked against both counts without a subtraction.
  wire [23:0]          tag_row        = tag_rdata[23:0];
  wire [`BW_CTX_W-1:0] tag_ctx        = tag_rdata[24 +: `BW_CTX_W];
  wire [WINDOW_W-1:0]  tag_win        = tag_rdata[TAG_RAM_W-1 -: WINDOW_W];
  wire                 ram_match      = (tag_row == r2_row_reg) && (tag_ctx == r2_ctx);
  wire                 ram_after      = tag_win >= retired_windows;
  wire                 ram_before     = tag_win < row_windows;
  wire                 forward_after  = r2_forward_window_reg >= retired_windows;
  wire                 forward_before = r2_forward_window_reg < row_windows;
  wire                 ram_open       = windows_wrap ? (ram_after || ram_before) : (ram_after && ram_before);
  wire                 forward_open   = windows_wrap ? (forward_after || forward_before) :
                                                     (forward_after && forward_before);
  wire hit    = r2_on_reg && r2_half_match_reg && (r2_forward_reg ? r2_forward_match_reg : ram_match);
  // A kept half's valid slots stand for the pins of rows that bw_edge did not send again, so a
  // miss of the other half waits for that interval to retire
  wire kept   = r2_on_reg && (r2_slot_half_reg != r2_half) && half_keep[r2_slot_half_reg];
  wire pinned = (r2_on_reg && (r2_forward_reg ? forward_open : ram_open)) || kept;

  // Free fill entry of the bank, chosen a cycle ahead
  reg [BANK_FILL_W-1:0] fill_pick_reg;
  reg                   fill_pick_ok_reg;
  reg [BANK_FILL_W-1:0] fill_next;
  reg                   fill_next_ok;
  always @* begin
    fill_next    = {BANK_FILL_W{1'b0}};
    fill_next_ok = 1'b0;
    for (k = BANK_FILLS - 1; k >= 0; k = k - 1) begin
      if (!fill_valid[k] && !(fill_pick_ok_reg && (fill_pick_reg == k[BANK_FILL_W-1:0]))) begin
        fill_next    = k[BANK_FILL_W-1:0];
        fill_next_ok = 1'b1;
      end
    end
  end

  // Fetch job queue of the bank
  reg [JOB_W-1:0]     queue_data_reg [0:JOBS-1];
  reg [JOBS-1:0]      queue_live_reg;
  reg [JOB_PTR_W-1:0] queue_write_reg;
  reg [JOB_PTR_W-1:0] queue_read_reg;
  reg [JOB_PTR_W:0]   queue_count_reg;
  wire                queue_room = (queue_count_reg != JOBS[JOB_PTR_W:0]);

  assign r2_alloc = r2_valid_reg && !r2_killed && !hit && !pinned && fill_pick_ok_reg && queue_room;
  assign r2_done  = r2_valid_reg && (r2_killed || hit || r2_alloc);
  assign tag_we      = r2_valid_reg && !r2_killed && (hit || r2_alloc);
  assign r2_valid = r2_valid_reg;

  // Fetch job: first beat in memory and place in the buffer
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_OFF_W-1:0] start = {{(`BW_OFF_W - `BW_PTR_W) {1'b0}}, r2_base} +
                               {{(`BW_OFF_W - 35) {1'b0}}, r2_product_reg[70:54], 18'd0} +
                               {{(`BW_OFF_W - 30) {1'b0}}, r2_product_reg[53:36], 12'd0} +
                               {{(`BW_OFF_W - 24) {1'b0}}, r2_product_reg[35:18], 6'd0} +
                               {{(`BW_OFF_W - 18) {1'b0}}, r2_product_reg[17:0]};
  wire [SLOT_W+5:0] base_full = r2_slot_reg * geometry_stride;
  /* verilator lint_on UNUSEDSIGNAL */

  assign alloc_slot  = {r2_slot_reg[SLOT_W-1:BANK_W], BANK_BITS};
  assign alloc_fill  = {BANK_BITS, fill_pick_reg};
  assign alloc_base  = base_full[SLOT_W:0];
  assign alloc_beats = r2_beats_reg;
  assign alloc_row   = r2_row_reg;

  assign queue_have = (queue_count_reg != {(JOB_PTR_W+1){1'b0}});
  assign queue_head = queue_data_reg[queue_read_reg];
  assign queue_live = queue_live_reg[queue_read_reg] &&
                      !ctx_kill[queue_data_reg[queue_read_reg][JOB_W-1 -: `BW_CTX_W]];

  always @* begin
    queue_busy = {`BW_NCTX{1'b0}};
    for (k = 0; k < JOBS; k = k + 1) begin
      if (queue_live_reg[k]) begin
        queue_busy[queue_data_reg[k][JOB_W-1 -: `BW_CTX_W]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      select_valid_reg <= 2'b00;
      r2_valid_reg     <= 1'b0;
      fill_pick_ok_reg <= 1'b0;
      queue_live_reg   <= {JOBS{1'b0}};
      queue_write_reg  <= {JOB_PTR_W{1'b0}};
      queue_read_reg   <= {JOB_PTR_W{1'b0}};
      queue_count_reg  <= {(JOB_PTR_W+1){1'b0}};
    end else begin
      // Queue the bank's row from the transfers
      if (select_push) begin
        select_valid_reg[select_write] <= used;
        select_row_reg[select_write]   <= row;
        select_slot_reg[select_write]  <= slot;
        select_beats_reg[select_write] <= count;
      end

      // Load from the selection queue or hold until decided
      if (select_pop) begin
        r2_valid_reg        <= head_valid;
        r2_row_reg          <= head_row;
        r2_slot_reg         <= head_slot;
        r2_product_reg      <= head_product;
        r2_beats_reg        <= head_beats;
        r2_on_reg           <= read_on_next;
        r2_slot_half_reg    <= forward_alloc ? r2_half : read_half;
        r2_half_match_reg   <= (forward_alloc ? r2_half : read_half) == select_half;
        r2_forward_reg        <= tag_we && (r2_slot_reg == head_slot);
        r2_forward_match_reg  <= (r2_row_reg == head_row) && (r2_ctx == select_ctx);
        r2_forward_window_reg <= row_windows;
      end else begin
        if (r2_done) begin
          r2_valid_reg <= 1'b0;
        end
        if (geometry_change || clear_half[r2_slot_half_reg]) begin
          r2_on_reg <= 1'b0;
        end
      end

      // Keep a free entry ready for the next allocation
      if (!fill_pick_ok_reg || r2_alloc) begin
        fill_pick_reg    <= fill_next;
        fill_pick_ok_reg <= fill_next_ok;
      end

      // Drop queued jobs of a killed context
      for (k = 0; k < JOBS; k = k + 1) begin
        if (ctx_kill[queue_data_reg[k][JOB_W-1 -: `BW_CTX_W]]) begin
          queue_live_reg[k] <= 1'b0;
        end
      end
      if (queue_pop) begin
        queue_live_reg[queue_read_reg] <= 1'b0;
        queue_read_reg <= queue_read_reg + 1'b1;
      end
      if (r2_alloc) begin
        queue_data_reg[queue_write_reg] <= {r2_ctx, r2_beats_reg, start[`BW_OFF_W-1:6], BANK_BITS, fill_pick_reg};
        queue_live_reg[queue_write_reg] <= 1'b1;
        queue_write_reg <= queue_write_reg + 1'b1;
      end
      queue_count_reg <= queue_count_reg + {{JOB_PTR_W{1'b0}}, r2_alloc} - {{JOB_PTR_W{1'b0}}, queue_pop};
    end
  end

endmodule
