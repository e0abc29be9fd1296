// Aggregation head item decode
`include "bw_defs.vh"

module bw_agg_decode (
    // Only the format, reduction and row length are read from the info
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [       `BW_WUI_W-1:0] info,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ `BW_AGG_CHUNK_W-1:0] chunk,
    input wire [                 2:0] terms,
    input wire [`BW_BEAT_TERMS*16-1:0] coefs,
    input wire [  `BW_BEAT_TERMS-1:0] selves,
    input wire                        pair,
    input wire [                 1:0] pair_terms,

    // BF16 multiplier of the first term and the operation
    output reg  [                15:0] multiplier,
    output reg  [                 1:0] op,
    // INT8 multiplier and shift of each term
    output reg  [`BW_BEAT_TERMS*16-1:0] term_multiplier,
    output reg  [ `BW_BEAT_TERMS*2-1:0] term_shift,
    // Granules written, terms held and the fold layout
    output wire [    `BW_LANES/16-1:0] mask,
    output wire [                 3:0] present,
    output wire                        quad
);

  localparam [1:0] OP_ADD = 2'd0;
  localparam [1:0] OP_MAX = 2'd1;
  localparam [1:0] OP_MIN = 2'd2;

  localparam [1:0] SHIFT_NONE = 2'd0;
  localparam [1:0] SHIFT_ONE = 2'd1;
  localparam [1:0] SHIFT_Q15 = 2'd2;

  localparam [15:0] BF16_ONE = 16'h3F80;

  // One granule of 16 elements per core, half of them in BF16
  localparam CHUNK_W = `BW_AGG_CHUNK_W;
  localparam CORES = `BW_LANES / 16;
  localparam CORE_W = $clog2(CORES);
  localparam integer INTEGER_GRANULES = CORES;
  localparam integer FLOAT_GRANULES = CORES / 2;

  wire float = info[`BW_D_FMT];
  wire [2:0] agg = info[`BW_D_AGG];
  wire [`BW_FLEN_W-1:0] flen = info[`BW_D_FLEN_IN];

  // Mask granules past the row
  wire [6:0] row_granules = flen[10:4] + {6'd0, |flen[3:0]};
  wire [6:0] float_start = {{(7 - CHUNK_W) {1'b0}}, chunk} << (CORE_W - 1);
  wire [6:0] integer_start = {{(8 - CHUNK_W) {1'b0}}, chunk[CHUNK_W-2:0]} << CORE_W;
  wire [6:0] chunk_granules = row_granules - (float ? float_start : integer_start);
  wire [6:0] chunk_limit = float ? FLOAT_GRANULES[6:0] : INTEGER_GRANULES[6:0];
  wire [CORES-1:0] all_granules = float ? {{(CORES / 2) {1'b0}}, {(CORES / 2) {1'b1}}} : {CORES{1'b1}};
  wire [CORES-1:0] row_mask = (chunk_limit <= chunk_granules) ? all_granules :
                              ({{(CORES - 1) {1'b0}}, 1'b1} << chunk_granules[CORE_W-1:0]) - 1'b1;

  // A pair writes its second row from the middle granule of the word
  assign mask = pair ? {row_mask[CORES/2-1:0], row_mask[CORES/2-1:0]} : row_mask;

  // Rows of half a chunk or less fold four terms per element, longer rows two or one
  assign quad = (flen <= `BW_LANES / 2);

  // Terms the beat holds, the pair's from term 2
  assign present = pair ? {pair_terms == 2'd2, 1'b1, terms == 3'd2, 1'b1} : (4'b1111 >> (3'd4 - terms));

  // Pick the BF16 multiplier and the operation
  always @* begin
    multiplier = BF16_ONE;
    op         = OP_ADD;
    case (agg)
      `BW_AGG_SUM: begin
        if (selves[0]) begin
          multiplier = coefs[15:0];
        end
      end
      `BW_AGG_SUM_COEF: begin
        multiplier = coefs[15:0];
      end
      `BW_AGG_MAX: begin
        op = OP_MAX;
      end
      `BW_AGG_MIN: begin
        op = OP_MIN;
      end
      default: begin
      end
    endcase
  end

  // Pick the INT8 multiplier and shift of each term
  integer term;
  always @* begin
    for (term = 0; term < `BW_BEAT_TERMS; term = term + 1) begin
      term_multiplier[term*16+:16] = 16'd1;
      term_shift[term*2+:2]        = SHIFT_Q15;
      case (agg)
        `BW_AGG_SUM: begin
          if (selves[term]) begin
            term_multiplier[term*16+:16] = coefs[term*16+:16];
            term_shift[term*2+:2]        = SHIFT_ONE;
          end
        end
        `BW_AGG_SUM_COEF: begin
          term_multiplier[term*16+:16] = coefs[term*16+:16];
          term_shift[term*2+:2]        = SHIFT_NONE;
        end
        `BW_AGG_MEAN: begin
          term_shift[term*2+:2] = SHIFT_NONE;
        end
        default: begin
        end
      endcase
    end
  end

endmodule
