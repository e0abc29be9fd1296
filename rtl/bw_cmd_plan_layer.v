// Planner layer constants
`include "bw_defs.vh"
`include "bw_cmd_wu.vh"

module bw_cmd_plan_layer #(
    parameter LOOKAHEAD = 4096
) (
    input wire clk,
    input wire rst_n,

    input wire div_start,

    // Only some fields of the descriptor set the plan
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  `BW_DESC_W-1:0] desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [`BW_WU_CAP_W-1:0] cfg_wu_cap,
    input wire [            15:0] depth,

    // Constants of the layer in set-up
    input wire [`BW_WU_CAP_W-1:0] set_cap,
    input wire                    set_limited,
    input wire                    set_sampled,
    input wire [             7:0] set_samples,
    input wire [             5:0] set_row_beats,
    input wire [            24:0] need_product,
    input wire [            16:0] agg_product,

    output wire [                 3:0] d_agg_k,
    output wire [                16:0] d_comb_k,
    output wire [    `BW_WU_CAP_W-1:0] d_cap,
    output wire [                 5:0] d_row_beats,
    output wire                        div_done,
    output wire [                10:0] div_vmax,
    output wire                        rdiv_done,
    output wire [    `BW_WU_CAP_W-1:0] final_cap,
    output wire [                11:0] set_unit,
    output wire [`BW_CMDQ_BEATS_W-1:0] keep_max,
    output wire [                17:0] comb_limit
);

  localparam CAPW = `BW_WU_CAP_W;
  localparam BW = `BW_CMDQ_BEATS_W;

  // Take the row, tile and cap factors from the descriptor
  wire        d_fmt = desc[`BW_D_FMT];
  wire        d_mlp = desc[`BW_D_MLP_NEXT];
  wire [10:0] d_flen_in = desc[`BW_D_FLEN_IN];
  wire [10:0] d_flen_out = desc[`BW_D_FLEN_OUT];
  wire [10:0] d_hidden = d_mlp ? desc[`BW_D_HIDDEN] : 11'd0;
  wire [11:0] d_bytes = d_fmt ? {d_flen_in, 1'b0} : {1'b0, d_flen_in};
  // One cycle per term and 256 bytes of row in either format, because the engine reaches
  // four INT8 terms per cycle only on resident rows and a unit of misses runs at port rate
  assign d_agg_k = d_bytes[11:8] + {3'd0, |d_bytes[7:0]};
  wire [ 4:0] d_tiles = d_flen_out[10:6] + {4'd0, |d_flen_out[5:0]};
  wire [15:0] d_tile_k = d_tiles * d_flen_in;
  assign d_comb_k = d_fmt ? {d_tile_k[14:0], 2'b00} : {1'b0, d_tile_k};

  // Cap the terms so that a work unit's aggregation estimate stays within LOOKAHEAD, and within
  // half of it for rows over 256 bytes. A held turn adds a third unit to close its interval, so
  // three units of wide rows stay within a newcomer's margin. Rows of up to 256 bytes keep
  // whole units for the rate of the read ports.
  wire [CAPW-1:0] agg_cap = agg_cap_of(d_agg_k);
  wire [CAPW-1:0] cfg_cap = (cfg_wu_cap < 13'd2) ? 13'd2 : cfg_wu_cap;
  assign d_cap = (cfg_cap > agg_cap) ? agg_cap : cfg_cap;

  // Beats a row can touch, and the bound's bytes per term. A row starts at a multiple of the
  // lowest set bit of its length within a beat, because x_in is 128-byte aligned, so it
  // crosses one more beat only when its length modulo 64 is not a power of two
  wire [5:0] d_rest = d_bytes[5:0];
  wire [5:0] d_whole_beats = d_bytes[11:6] + {5'd0, |d_rest};
  wire d_crossing = |(d_rest & (d_rest - 6'd1));
  assign d_row_beats = d_whole_beats + {5'd0, d_crossing};
  wire [11:0] d_unit = {d_row_beats, 6'd0} + 12'd6;

  // Terms that fit the read bucket, from 64 * depth - 1349 bytes of bound; a negative
  // dividend leaves no terms, so the cap falls back to two below
  wire [22:0] d_rd_bytes = {1'b0, depth, 6'd0} - 23'd1349;
  wire [21:0] d_rd_num = d_rd_bytes[22] ? 22'd0 : d_rd_bytes[21:0];

  bw_cmd_vmax u_vmax (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (div_start),
      .flen_in(d_flen_in),
      .hidden (d_hidden),
      .done   (div_done),
      .vmax   (div_vmax)
  );

  wire [21:0] rdiv_terms;

  bw_cmd_div #(
      .NUM_W(22),
      .DEN_W(12)
  ) u_rdiv (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (d_rd_num),
      .denominator(d_unit),
      .done       (rdiv_done),
      .quotient   (rdiv_terms)
  );

  // Effective cap: the read bucket limits a read-limited layer down to two terms, and a
  // sampled vertex always fits whole
  wire [CAPW-1:0] rd_terms = (rdiv_terms > {9'd0, set_cap}) ? set_cap : rdiv_terms[CAPW-1:0];
  wire [CAPW-1:0] rd_cap = (rd_terms < 13'd2) ? 13'd2 : rd_terms;
  wire [CAPW-1:0] limited_cap = set_limited ? rd_cap : set_cap;
  wire [8:0] sample_terms = {1'b0, set_samples} + 9'd1;
  wire [CAPW-1:0] sampled_cap = ({4'd0, sample_terms} > limited_cap) ? {4'd0, sample_terms} :
                                                                        limited_cap;
  assign final_cap = set_sampled ? sampled_cap : limited_cap;

  // Bound of the largest work unit, and the combination limit as the aggregation estimate
  // of a full work unit
  assign set_unit  = {set_row_beats, 6'd0} + 12'd6;
  // Only whole beats of the bound count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [25:0] bound_bytes = {1'b0, need_product} + 26'd388;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [20:0] bound_max = {1'b0, bound_bytes[25:6]} + 21'd16;
  assign keep_max   = (bound_max > {5'd0, depth}) ? {4'd0, depth} : bound_max[BW-1:0];
  assign comb_limit = {1'b0, agg_product};

  function [CAPW-1:0] agg_cap_of;
    input [3:0] factor;
    begin
      case (factor)
        4'd0, 4'd1: agg_cap_of = LOOKAHEAD;
        4'd2: agg_cap_of = LOOKAHEAD / 4;
        4'd3: agg_cap_of = LOOKAHEAD / 6;
        4'd4: agg_cap_of = LOOKAHEAD / 8;
        4'd5: agg_cap_of = LOOKAHEAD / 10;
        4'd6: agg_cap_of = LOOKAHEAD / 12;
        4'd7: agg_cap_of = LOOKAHEAD / 14;
        default: agg_cap_of = LOOKAHEAD / 16;
      endcase
    end
  endfunction

endmodule
