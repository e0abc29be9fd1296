// Aggregation buffer half
`include "bw_defs.vh"

module bw_pipe_half #(
    parameter BANKS        = 16,
    parameter GRANULE_BITS = 16 * `BW_ACC_W,
    parameter GRANULE_W    = 13,
    parameter BANK_W       = $clog2(BANKS)
) (
    input wire clk,
    input wire rst_n,

    // Clear the touched rows at interval open
    input wire clear,

    // Granule-aligned write of up to one granule per bank
    input wire                          we,
    input wire                          whidden,
    input wire [         GRANULE_W-1:0] wgranule,
    input wire [             BANKS-1:0] wmask,
    input wire [BANKS*GRANULE_BITS-1:0] wdata,
    input wire [        `BW_VOFF_W-1:0] wvertex,
    input wire                          wfinal,
    input wire [         `BW_VTX_W-1:0] wcount,

    // Second row of a pair write, the upper half of the data from wpair_granule + BANKS / 2
    input wire                          wpair,
    input wire [         GRANULE_W-1:0] wpair_granule,
    input wire [        `BW_VOFF_W-1:0] wpair_vertex,
    input wire                          wpair_final,
    input wire [         `BW_VTX_W-1:0] wpair_count,

    // Read of one granule per bank, data one cycle later
    input  wire                          re,
    input  wire                          rhidden,
    input  wire [         GRANULE_W-1:0] rgranule,
    input  wire [        `BW_VOFF_W-1:0] rvertex,

    // Second row of a pair read, returned in the upper half
    input  wire                          rpair,
    input  wire [         GRANULE_W-1:0] rpair_granule,
    input  wire [        `BW_VOFF_W-1:0] rpair_vertex,
    input  wire [          BANK_W-1:0] rpair_span,

    output wire [BANKS*GRANULE_BITS-1:0] rdata,
    output wire [         `BW_VTX_W-1:0] rcount
);

  localparam ROW_W = GRANULE_W - BANK_W;
  localparam integer PAIR_LANE = BANKS / 2;
  localparam BANK_DEPTH = 1 << ROW_W;

  reg     [          `BW_VMAX-1:0] touched_reg;
  reg     [          `BW_VMAX-1:0] hidden_touched_reg;
  reg                              read_touched_reg;
  reg                              read_hidden_reg;
  reg     [              BANK_W-1:0] read_rotate_reg;
  reg                              read_pair_reg;
  reg                              read_pair_touched_reg;
  reg     [              BANK_W-1:0] read_pair_rotate_reg;
  reg                              read_parity_reg;

  reg     [BANKS*GRANULE_BITS-1:0] bank_wdata;
  reg     [             BANKS-1:0] bank_we;
  reg     [       BANKS*ROW_W-1:0] bank_waddr;
  reg     [       BANKS*ROW_W-1:0] bank_raddr;
  reg     [BANKS*GRANULE_BITS-1:0] rotated;

  wire    [BANKS*GRANULE_BITS-1:0] bank_rdata;
  wire    [         `BW_VTX_W-1:0] count_rdata[0:1];

  integer                          bank;
  integer                          lane;
  integer                          pair_lane;
  integer                          out_lane;
  integer                          out_bank;
  reg                              pair_write;
  reg                              pair_read;

  // Route granule g of an access to bank (start + g) mod BANKS. The two rows of a pair use
  // disjoint banks, so each bank takes its granule from one of them.
  always @* begin
    for (bank = 0; bank < BANKS; bank = bank + 1) begin
      lane = (bank - {{(32 - BANK_W) {1'b0}}, wgranule[BANK_W-1:0]}) & (BANKS - 1);
      pair_lane = (bank - {{(32 - BANK_W) {1'b0}}, wpair_granule[BANK_W-1:0]}) & (BANKS - 1);
      pair_write = wpair && (pair_lane >= PAIR_LANE) && wmask[pair_lane];
      bank_wdata[bank*GRANULE_BITS+:GRANULE_BITS] = pair_write ?
          wdata[pair_lane*GRANULE_BITS+:GRANULE_BITS] : wdata[lane*GRANULE_BITS+:GRANULE_BITS];
      bank_we[bank] = we && (pair_write || (wmask[lane] && (!wpair || lane < PAIR_LANE)));
      bank_waddr[bank*ROW_W+:ROW_W] = pair_write ?
          wpair_granule[GRANULE_W-1:BANK_W] + {{(ROW_W - 1) {1'b0}}, (bank < wpair_granule[BANK_W-1:0])} :
          wgranule[GRANULE_W-1:BANK_W] + {{(ROW_W - 1) {1'b0}}, (bank < wgranule[BANK_W-1:0])};

      pair_lane = (bank - {{(32 - BANK_W) {1'b0}}, rpair_granule[BANK_W-1:0]}) & (BANKS - 1);
      pair_read = rpair && (pair_lane >= PAIR_LANE) && (pair_lane < PAIR_LANE + {{(32 - BANK_W) {1'b0}}, rpair_span});
      bank_raddr[bank*ROW_W+:ROW_W] = pair_read ?
          rpair_granule[GRANULE_W-1:BANK_W] + {{(ROW_W - 1) {1'b0}}, (bank < rpair_granule[BANK_W-1:0])} :
          rgranule[GRANULE_W-1:BANK_W] + {{(ROW_W - 1) {1'b0}}, (bank < rgranule[BANK_W-1:0])};
    end
  end

  genvar index;
  generate
    for (index = 0; index < BANKS; index = index + 1) begin : g_bank
      bw_ram_1r1w #(
          .WIDTH(GRANULE_BITS),
          .DEPTH(BANK_DEPTH)
      ) u_bank (
          .clk  (clk),
          .re   (re),
          .raddr(bank_raddr[index*ROW_W+:ROW_W]),
          .rdata(bank_rdata[index*GRANULE_BITS+:GRANULE_BITS]),
          .we   (bank_we[index]),
          .waddr(bank_waddr[index*ROW_W+:ROW_W]),
          .wdata(bank_wdata[index*GRANULE_BITS+:GRANULE_BITS])
      );
    end
  endgenerate

  // Term counts, written with the final row write, banked by vertex parity for pair writes
  genvar parity;
  generate
    for (parity = 0; parity < 2; parity = parity + 1) begin : g_count
      wire first_we = we && !whidden && wfinal && (wvertex[0] == parity);
      wire pair_we = we && wpair && wpair_final && (wpair_vertex[0] == parity);

      bw_ram_1r1w #(
          .WIDTH(`BW_VTX_W),
          .DEPTH(`BW_VMAX / 2)
      ) u_count (
          .clk  (clk),
          .re   (re),
          .raddr(rvertex[`BW_VOFF_W-1:1]),
          .rdata(count_rdata[parity]),
          .we   (first_we || pair_we),
          .waddr(first_we ? wvertex[`BW_VOFF_W-1:1] : wpair_vertex[`BW_VOFF_W-1:1]),
          .wdata(first_we ? wcount : wpair_count)
      );
    end
  endgenerate

  // Rotate read granules back to access order, zero an untouched row
  always @* begin
    for (out_lane = 0; out_lane < BANKS; out_lane = out_lane + 1) begin
      if (read_pair_reg && out_lane >= PAIR_LANE) begin
        out_bank = (out_lane + {{(32 - BANK_W) {1'b0}}, read_pair_rotate_reg}) & (BANKS - 1);
        rotated[out_lane*GRANULE_BITS+:GRANULE_BITS] = read_pair_touched_reg ?
            bank_rdata[out_bank*GRANULE_BITS+:GRANULE_BITS] : {GRANULE_BITS{1'b0}};
      end else begin
        out_bank = (out_lane + {{(32 - BANK_W) {1'b0}}, read_rotate_reg}) & (BANKS - 1);
        rotated[out_lane*GRANULE_BITS+:GRANULE_BITS] = read_touched_reg ?
            bank_rdata[out_bank*GRANULE_BITS+:GRANULE_BITS] : {GRANULE_BITS{1'b0}};
      end
    end
  end

  assign rdata  = rotated;
  assign rcount = (read_touched_reg && !read_hidden_reg) ? count_rdata[read_parity_reg] : {`BW_VTX_W{1'b0}};

  // Track rows written since the interval opened
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      touched_reg        <= {`BW_VMAX{1'b0}};
      hidden_touched_reg <= {`BW_VMAX{1'b0}};
    end else if (we && whidden) begin
      hidden_touched_reg[wvertex] <= 1'b1;
    end else if (we) begin
      touched_reg[wvertex] <= 1'b1;
      if (wpair) begin
        touched_reg[wpair_vertex] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (re) begin
      read_touched_reg <= rhidden ? hidden_touched_reg[rvertex] : touched_reg[rvertex];
      read_hidden_reg  <= rhidden;
      read_rotate_reg  <= rgranule[BANK_W-1:0];
      read_parity_reg  <= rvertex[0];
      read_pair_reg    <= rpair;
      read_pair_touched_reg <= touched_reg[rpair_vertex];
      read_pair_rotate_reg  <= rpair_granule[BANK_W-1:0];
    end
  end

endmodule
