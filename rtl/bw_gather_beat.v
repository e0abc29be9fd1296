// Gather beat alignment and output
`include "bw_defs.vh"

module bw_gather_beat #(
    parameter BANKS   = 16,
    parameter BANK_W  = 4,
    parameter STAGED  = 12,
    parameter INDEX_W = 4
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Beat chosen this cycle, with the buffer banks read for it
    input  wire                                   load,
    input  wire                                   load_marker,
    input  wire [2:0]                             load_terms,
    input  wire                                   load_quad,
    input  wire                                   load_pair,
    input  wire [`BW_EDGE_LANES*(`BW_VTX_W+`BW_VOFF_W+21)-1:0] load_edges,
    input  wire [`BW_WUI_W-1:0]                   load_info,
    input  wire [`BW_AGG_CHUNK_W-1:0]            load_chunk,
    input  wire                                   load_chunk_last,
    input  wire [`BW_EDGE_LANES*BANK_W-1:0]       load_banks,
    input  wire [`BW_EDGE_LANES*6-1:0]            load_shifts,
    input  wire [11:0]                            load_left,
    input  wire [`BW_EDGE_LANES-1:0]              load_term,
    input  wire [`BW_EDGE_LANES-1:0]              load_staged,
    input  wire [`BW_EDGE_LANES*INDEX_W-1:0]      load_index,
    input  wire [1:0]                             load_second_terms,
    output wire                                   free,

    // Bank read data of the previous cycle and the staged rows
    input  wire [BANKS*`BW_DATA_W-1:0]            bank_data,
    input  wire [STAGED*`BW_BEAT_BYTES*2-1:0]     stage_data,

    output wire                                   m_feat_valid,
    input  wire                                   m_feat_ready,
    output wire                                   m_feat_marker,
    output wire [`BW_BEAT_BYTES*8-1:0]            m_feat_data,
    output wire [2:0]                             m_feat_terms,
    output wire [`BW_AGG_CHUNK_W-1:0]            m_feat_chunk,
    output wire                                   m_feat_chunk_last,
    output wire [`BW_BEAT_TERMS*`BW_VTX_W-1:0]    m_feat_src,
    output wire [`BW_VOFF_W-1:0]                  m_feat_dst,
    output wire [`BW_BEAT_TERMS*16-1:0]           m_feat_coef,
    output wire [`BW_BEAT_TERMS-1:0]              m_feat_self,
    output wire                                   m_feat_run_first,
    output wire                                   m_feat_run_last,
    output wire                                   m_feat_dst_first,
    output wire                                   m_feat_dst_last,
    output wire [`BW_WUI_W-1:0]                   m_feat_info,
    output wire                                   m_feat_pair,
    output wire [`BW_VOFF_W-1:0]                  m_feat_pair_dst,
    output wire [1:0]                             m_feat_pair_terms,
    output wire                                   m_feat_pair_dst_first,
    output wire                                   m_feat_pair_dst_last,
    output wire                                   m_feat_pair_run_last,

    output wire [`BW_NCTX-1:0]                    busy_ctx
);

  localparam LANES   = `BW_EDGE_LANES;
  localparam EDGE_W  = `BW_VTX_W + `BW_VOFF_W + 16 + 5;
  localparam BEAT_W  = `BW_DATA_W;
  localparam CHUNK_W = `BW_FEAT_BYTES * 8;
  localparam OUT_W   = `BW_BEAT_BYTES * 8;
  localparam QUARTER = OUT_W / 4;
  localparam STAGE_W = QUARTER;
  localparam CHUNK_INDEX_W = `BW_AGG_CHUNK_W;
  // Memory beats under a chunk at any offset in its first beat
  localparam CHUNK_SPAN    = `BW_FEAT_BYTES / 64 + 1;

  genvar g;
  integer i;

  // Beat stage registers
  reg                     e2_valid_reg;
  reg                     e2_marker_reg;
  reg [2:0]               e2_terms_reg;
  reg                     e2_quad_reg;
  reg                     e2_pair_reg;
  reg [LANES*EDGE_W-1:0]  e2_edges_reg;
  reg [`BW_WUI_W-1:0]     e2_info_reg;
  reg [CHUNK_INDEX_W-1:0] e2_chunk_reg;
  reg                     e2_chunk_last_reg;
  reg [LANES*BANK_W-1:0]  e2_bank_reg;
  reg [LANES*6-1:0]       e2_shift_reg;
  reg [11:0]              e2_left_reg;
  reg [LANES-1:0]         e2_term_reg;
  reg [LANES-1:0]         e2_staged_reg;
  reg [LANES*INDEX_W-1:0] e2_index_reg;
  reg                     e2_second_reg;
  reg [1:0]               e2_second_terms_reg;

  // Output registers
  reg                     e3_valid_reg;
  reg                     e3_marker_reg;
  reg [2:0]               e3_terms_reg;
  reg [LANES*EDGE_W-1:0]  e3_edges_reg;
  reg [`BW_WUI_W-1:0]     e3_info_reg;
  reg [CHUNK_INDEX_W-1:0] e3_chunk_reg;
  reg                     e3_chunk_last_reg;
  reg [OUT_W-1:0]         e3_data_reg;
  reg                     e3_second_reg;
  reg [1:0]               e3_second_terms_reg;

  wire e2_move = e2_valid_reg && (!e3_valid_reg || m_feat_ready);
  assign free  = !e2_valid_reg || e2_move;

  // Unpack the bank read data
  wire [BEAT_W-1:0] bank_word [0:BANKS-1];

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank_word
      assign bank_word[g] = bank_data[g*BEAT_W +: BEAT_W];
    end
  endgenerate

  // Realign each term: the beats under a chunk from its first bank, shifted by its offset, zero past the row,
  // or the staged row when it was read ahead
  wire [CHUNK_W-1:0] term_data [0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_align
      reg [CHUNK_SPAN*BEAT_W-1:0] window;
      reg [CHUNK_W-1:0]           keep;
      wire [BANK_W-1:0]           first_bank = e2_bank_reg[g*BANK_W +: BANK_W];
      wire [INDEX_W-1:0] index      = e2_index_reg[g*INDEX_W +: INDEX_W];
      always @* begin
        for (i = 0; i < CHUNK_SPAN; i = i + 1) begin
          window[i*BEAT_W +: BEAT_W] = bank_word[first_bank + i[BANK_W-1:0]];
        end
        for (i = 0; i < `BW_FEAT_BYTES; i = i + 1) begin
          keep[i*8 +: 8] = (i < e2_left_reg && e2_term_reg[g]) ? 8'hFF : 8'h00;
        end
      end
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CHUNK_SPAN*BEAT_W-1:0] shifted = window >> {e2_shift_reg[g*6 +: 6], 3'b000};
      /* verilator lint_on UNUSEDSIGNAL */
      wire [STAGE_W-1:0]  staged  = stage_data[index*STAGE_W +: STAGE_W];
      assign term_data[g] = e2_staged_reg[g] ? {{(CHUNK_W-STAGE_W){1'b0}}, staged} : (shifted[CHUNK_W-1:0] & keep);
    end
  endgenerate

  // Place the terms at quarter-beat or half-beat strides
  wire [OUT_W-1:0] e2_data =
      e2_marker_reg ? {OUT_W{1'b0}} :
      e2_quad_reg   ? {term_data[3][QUARTER-1:0], term_data[2][QUARTER-1:0],
                       term_data[1][QUARTER-1:0], term_data[0][QUARTER-1:0]} :
      e2_pair_reg   ? {term_data[1], term_data[0]} :
                      {{CHUNK_W{1'b0}}, term_data[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      e2_valid_reg <= 1'b0;
      e3_valid_reg <= 1'b0;
    end else begin
      if (load) begin
        e2_valid_reg        <= 1'b1;
        e2_marker_reg       <= load_marker;
        e2_terms_reg        <= load_marker ? 3'd0 : load_terms;
        e2_quad_reg         <= load_quad;
        e2_pair_reg         <= load_pair;
        e2_edges_reg        <= load_edges;
        e2_info_reg         <= load_info;
        e2_chunk_reg        <= (load_marker || load_quad || load_pair) ? {CHUNK_INDEX_W{1'b0}} : load_chunk;
        e2_chunk_last_reg   <= load_marker || load_chunk_last;
        e2_bank_reg         <= load_banks;
        e2_shift_reg        <= load_shifts;
        e2_left_reg         <= load_left;
        e2_term_reg         <= load_marker ? {LANES{1'b0}} : load_term;
        e2_staged_reg       <= load_marker ? {LANES{1'b0}} : load_staged;
        e2_index_reg        <= load_index;
        e2_second_reg       <= !load_marker && (load_second_terms != 2'd0);
        e2_second_terms_reg <= load_second_terms;
      end else if (e2_move) begin
        e2_valid_reg <= 1'b0;
      end

      if (e2_move) begin
        e3_valid_reg        <= 1'b1;
        e3_marker_reg       <= e2_marker_reg;
        e3_terms_reg        <= e2_terms_reg;
        e3_edges_reg        <= e2_edges_reg;
        e3_info_reg         <= e2_info_reg;
        e3_chunk_reg        <= e2_chunk_reg;
        e3_chunk_last_reg   <= e2_chunk_last_reg;
        e3_data_reg         <= e2_data;
        e3_second_reg       <= e2_second_reg;
        e3_second_terms_reg <= e2_second_terms_reg;
      end else if (m_feat_ready) begin
        e3_valid_reg <= 1'b0;
      end
    end
  end

  // Beat fields: per-term source, coefficient and self flag, run flags from the first and last term
  reg [`BW_BEAT_TERMS*`BW_VTX_W-1:0] beat_src;
  reg [`BW_BEAT_TERMS*16-1:0]        beat_coef;
  reg [`BW_BEAT_TERMS-1:0]           beat_self;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [EDGE_W-1:0]                   beat_last_edge;
  /* verilator lint_on UNUSEDSIGNAL */
  always @* begin
    beat_last_edge = e3_edges_reg[EDGE_W-1:0];
    for (i = 0; i < LANES; i = i + 1) begin
      beat_src[i*`BW_VTX_W +: `BW_VTX_W] = e3_edges_reg[i*EDGE_W + EDGE_W - `BW_VTX_W +: `BW_VTX_W];
      beat_coef[i*16 +: 16]              = e3_edges_reg[i*EDGE_W + 5 +: 16];
      beat_self[i]                       = e3_edges_reg[i*EDGE_W + 4];
      if (i + 1 == {29'd0, e3_terms_reg}) begin
        beat_last_edge = e3_edges_reg[i*EDGE_W +: EDGE_W];
      end
    end
  end

  assign m_feat_valid          = e3_valid_reg;
  assign m_feat_marker         = e3_marker_reg;
  assign m_feat_data           = e3_data_reg;
  assign m_feat_terms          = e3_terms_reg;
  assign m_feat_chunk          = e3_chunk_reg;
  assign m_feat_chunk_last     = e3_chunk_last_reg;
  assign m_feat_src            = beat_src;
  assign m_feat_dst            = e3_edges_reg[21 +: `BW_VOFF_W];
  assign m_feat_coef           = beat_coef;
  assign m_feat_self           = beat_self;
  assign m_feat_run_first      = e3_edges_reg[3];
  assign m_feat_run_last       = beat_last_edge[2];
  assign m_feat_dst_first      = e3_edges_reg[1];
  assign m_feat_dst_last       = beat_last_edge[0];
  assign m_feat_info           = e3_info_reg;
  assign m_feat_pair           = e3_second_reg;
  assign m_feat_pair_dst       = e3_edges_reg[2*EDGE_W + 21 +: `BW_VOFF_W];
  assign m_feat_pair_terms     = e3_second_terms_reg;
  assign m_feat_pair_dst_first = e3_edges_reg[2*EDGE_W + 1];
  assign m_feat_pair_dst_last  = e3_second_terms_reg[1] ? e3_edges_reg[3*EDGE_W] : e3_edges_reg[2*EDGE_W];
  assign m_feat_pair_run_last  = e3_second_terms_reg[1] ? e3_edges_reg[3*EDGE_W + 2] : e3_edges_reg[2*EDGE_W + 2];

  // Contexts with a beat or marker in the stages
  reg [`BW_NCTX-1:0] busy_next;
  always @* begin
    busy_next = {`BW_NCTX{1'b0}};
    if (e2_valid_reg) begin
      busy_next[e2_info_reg[`BW_WUI_CTX]] = 1'b1;
    end
    if (e3_valid_reg) begin
      busy_next[e3_info_reg[`BW_WUI_CTX]] = 1'b1;
    end
  end

  assign busy_ctx = busy_next;

endmodule
