// Aggregation term counts
`include "bw_defs.vh"

module bw_agg_count #(
    parameter COUNT_W = 13,
    parameter SLOT_W  = 3
) (
    input wire clk,
    input wire rst_n,

    input wire flush,

    // Reads with the partial-row request of the input item
    input wire                  read_send,
    input wire [`BW_AGG_CHUNK_W-1:0] read_chunk,
    input wire [`BW_VOFF_W-1:0] read_dst,
    // The pair's destination lies in the other bank, so its lowest bit is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`BW_VOFF_W-1:0] read_pair_dst,
    /* verilator lint_on UNUSEDSIGNAL */

    // Writes of the accepted item
    input wire                  write,
    input wire                  pair_write,
    input wire [`BW_VOFF_W-1:0] write_dst,
    input wire [`BW_VOFF_W-1:0] write_pair_dst,
    input wire [   COUNT_W-1:0] write_count,
    input wire [   COUNT_W-1:0] write_pair_count,

    // Count bases of the partial run at the head
    input  wire               base_take,
    output wire [COUNT_W-1:0] base,
    output wire [COUNT_W-1:0] pair_base
);

  localparam SLOTS = 1 << SLOT_W;

  // Count bases of partial runs, in the order of their reads, the pair's in the upper half
  reg base_load_reg;
  reg base_parity_reg;
  reg [2*COUNT_W-1:0] base_reg[0:SLOTS-1];
  reg [SLOT_W-1:0] base_wptr_reg;
  reg [SLOT_W-1:0] base_rptr_reg;

  // Per-destination term counts of the work unit, banked by parity because the two
  // destinations of a pair differ in their lowest bit
  wire [COUNT_W-1:0] count_bank_rdata[0:1];
  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_count
      wire first_re = read_dst[0] == parity;
      wire first_we = write && (write_dst[0] == parity);

      bw_ram_1r1w #(
          .WIDTH(COUNT_W),
          .DEPTH(`BW_VMAX / 2)
      ) u_count (
          .clk  (clk),
          .re   (read_send && (read_chunk == {`BW_AGG_CHUNK_W{1'b0}})),
          .raddr(first_re ? read_dst[`BW_VOFF_W-1:1] : read_pair_dst[`BW_VOFF_W-1:1]),
          .rdata(count_bank_rdata[parity]),
          .we   (first_we || (pair_write && write_pair_dst[0] == parity)),
          .waddr(first_we ? write_dst[`BW_VOFF_W-1:1] : write_pair_dst[`BW_VOFF_W-1:1]),
          .wdata(first_we ? write_count : write_pair_count)
      );
    end
  endgenerate
  wire [COUNT_W-1:0] count_rdata = count_bank_rdata[base_parity_reg];
  wire [COUNT_W-1:0] count_pair_rdata = count_bank_rdata[!base_parity_reg];

  // Keep the count base of each partial run until its first item is accepted
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      base_load_reg <= 1'b0;
      base_wptr_reg <= {SLOT_W{1'b0}};
      base_rptr_reg <= {SLOT_W{1'b0}};
    end else begin
      base_load_reg <= read_send && (read_chunk == {`BW_AGG_CHUNK_W{1'b0}});
      base_wptr_reg <= base_wptr_reg + {{(SLOT_W - 1) {1'b0}}, base_load_reg};
      base_rptr_reg <= base_rptr_reg + {{(SLOT_W - 1) {1'b0}}, base_take};
    end
    if (read_send) begin
      base_parity_reg <= read_dst[0];
    end
    if (base_load_reg) begin
      base_reg[base_wptr_reg] <= {count_pair_rdata, count_rdata};
    end
  end

  assign base      = base_reg[base_rptr_reg][COUNT_W-1:0];
  assign pair_base = base_reg[base_rptr_reg][2*COUNT_W-1:COUNT_W];

endmodule
