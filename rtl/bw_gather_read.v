// Input buffer and feature read path
`include "bw_defs.vh"

module bw_gather_read (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,
    input  wire [5:0]                             geometry_stride,
    input  wire [11:0]                            geometry_mask,

    // Slot state from the row stage, one slot per lane
    input  wire                                   window_ready,
    output wire [`BW_EDGE_LANES*12-1:0]           slots,
    input  wire [`BW_EDGE_LANES-1:0]              slots_ok,
    output wire                                   retire_window,
    output wire                                   retire_interval,
    output wire                                   retire_half,

    input  wire                                   s_edge_valid,
    output wire                                   s_edge_ready,
    input  wire                                   s_edge_marker,
    input  wire [2:0]                             s_edge_count,
    input  wire [`BW_EDGE_LANES*`BW_VTX_W-1:0]    s_edge_src,
    input  wire [`BW_EDGE_LANES*`BW_VOFF_W-1:0]   s_edge_dst,
    input  wire [`BW_EDGE_LANES*16-1:0]           s_edge_coef,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_self,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_run_first,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_run_last,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_dst_first,
    input  wire [`BW_EDGE_LANES-1:0]              s_edge_dst_last,
    input  wire                                   s_edge_win_last,
    input  wire [`BW_WUI_W-1:0]                   s_edge_info,

    // Buffer writes from the response queues
    input  wire                                   write0,
    input  wire [12:0]                            write0_addr,
    input  wire [`BW_DATA_W-1:0]                  write0_data,
    input  wire                                   write1,
    input  wire [12:0]                            write1_addr,
    input  wire [`BW_DATA_W-1:0]                  write1_data,

    output wire                                   m_feat_valid,
    input  wire                                   m_feat_ready,
    output wire                                   m_feat_marker,
    output wire [`BW_BEAT_BYTES*8-1:0]            m_feat_data,
    output wire [2:0]                             m_feat_terms,
    output wire [2:0]                             m_feat_chunk,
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

    output wire [`BW_NCTX-1:0]                    busy_ctx
);

  localparam LANES  = `BW_EDGE_LANES;
  localparam EDGE_W = `BW_VTX_W + `BW_VOFF_W + 16 + 5;
  localparam BANKS  = 16;
  localparam BEAT_W = `BW_DATA_W;
  localparam CHUNK_W = `BW_FEAT_BYTES * 8;
  localparam OUT_W  = `BW_BEAT_BYTES * 8;

  genvar g;
  integer i;
  integer j;

  // Transfer register, taken one beat at a time
  reg                        e1_valid_reg;
  reg                        e1_marker_reg;
  reg [LANES*EDGE_W-1:0]     e1_edges_reg;
  reg [1:0]                  e1_lane_reg;
  reg [1:0]                  e1_lane_max_reg;
  reg                        e1_win_last_reg;
  reg [`BW_WUI_W-1:0]        e1_info_reg;
  reg [2:0]                  e1_chunk_reg;

  // Pack each lane as one edge word
  reg [LANES*EDGE_W-1:0] input_edges;
  always @* begin
    for (i = 0; i < LANES; i = i + 1) begin
      input_edges[i*EDGE_W +: EDGE_W] = {s_edge_src[i*`BW_VTX_W +: `BW_VTX_W], s_edge_dst[i*`BW_VOFF_W +: `BW_VOFF_W],
                                         s_edge_coef[i*16 +: 16], s_edge_self[i], s_edge_run_first[i],
                                         s_edge_run_last[i], s_edge_dst_first[i], s_edge_dst_last[i]};
    end
  end
  // A count of four wraps to lane 3
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] input_lane_max = s_edge_count - 3'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row geometry of the transfer's layer
  wire [`BW_CTX_W-1:0] e1_ctx    = e1_info_reg[`BW_WUI_CTX];
  wire                 e1_killed = ctx_kill[e1_ctx];
  wire                 e1_float  = e1_info_reg[`BW_D_FMT];
  wire [11:0]          e1_bytes  = e1_float ? {e1_info_reg[`BW_D_FLEN_IN], 1'b0} :
                                              {1'b0, e1_info_reg[`BW_D_FLEN_IN]};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0]          e1_bytes_up = e1_bytes + 12'd255;
  wire [31:0]          e1_x_in   = e1_info_reg[`BW_D_X_IN];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0]           e1_chunk_max = e1_bytes_up[11:8] - 4'd1;
  wire [11:0]          e1_left   = e1_bytes - {1'b0, e1_chunk_reg, 8'd0};
  wire                 e1_chunk_last = ({1'b0, e1_chunk_reg} == e1_chunk_max);

  // Slots of the second half are offset by half the buffer, as in the row stage
  wire [11:0]          half_offset = e1_info_reg[`BW_WUI_HALF] ? {1'b0, geometry_mask[11:1]} + 12'd1 : 12'd0;

  // Beat modes: four rows of up to 128 bytes, two of up to 256, or one 256-byte chunk of a row
  wire       e1_quad  = !e1_float && (e1_bytes <= 12'd128);
  wire       e1_pair  = !e1_float && (e1_bytes > 12'd128) && (e1_bytes <= 12'd256);
  wire [2:0] e1_limit = e1_quad ? 3'd4 : e1_pair ? 3'd2 : 3'd1;

  // A second destination may join a beat when the padded row is 1, 2, 4 or 8 granules, so rows
  // of unlike parity fall on disjoint banks of the aggregation buffer
  wire [11:0] e1_granules = (e1_bytes + 12'd15) >> 4;
  wire        e1_second_ok = e1_quad && !e1_info_reg[`BW_WUI_HUB] &&
                             (e1_granules == 12'd1 || e1_granules == 12'd2 ||
                              e1_granules == 12'd4 || e1_granules == 12'd8);

  // Per-lane slot, buffer position, byte offset and banks. The row and base are read only by the
  // bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`BW_VTX_W-1:0] lane_src      [0:LANES-1];
  wire [12:0]          lane_base     [0:LANES-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [12:0]          lane_start    [0:LANES-1];
  wire [5:0]           lane_shift    [0:LANES-1];
  wire [BANKS-1:0]     lane_banks    [0:LANES-1];
  wire [LANES-1:0]     lane_run_last;
  wire [LANES-1:0]     lane_parity;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      /* verilator lint_off UNUSEDSIGNAL */
      wire [EDGE_W-1:0] edge_word = e1_edges_reg[g*EDGE_W +: EDGE_W];
      wire [11:0] product   = edge_word[EDGE_W-`BW_VTX_W +: 6] * e1_bytes[5:0];
      wire [17:0] base_full = slots[g*12 +: 12] * geometry_stride;
      wire [12:0] span_end  = {7'd0, lane_shift[g]} + {1'b0, e1_bytes} + 13'd63;
      wire [2:0]  span      = (e1_quad || e1_pair) ? span_end[8:6] : 3'd5;
      wire [BANKS-1:0] run  = (16'd1 << span) - 16'd1;
      wire [31:0] rotated   = {run, run} << lane_start[g][3:0];
      /* verilator lint_on UNUSEDSIGNAL */

      assign lane_src[g]      = edge_word[EDGE_W-1 -: `BW_VTX_W];
      assign lane_shift[g]    = product[5:0] + e1_x_in[5:0];
      assign lane_base[g]     = base_full[12:0];
      assign lane_start[g]    = base_full[12:0] + ((e1_quad || e1_pair) ? 13'd0 : {8'd0, e1_chunk_reg, 2'b00});
      assign lane_banks[g]    = rotated[31:16];
      assign lane_run_last[g] = edge_word[2];
      assign lane_parity[g]   = edge_word[21];
      assign slots[g*12 +: 12] = (edge_word[EDGE_W-`BW_VTX_W +: 12] + half_offset) & geometry_mask;
    end
  endgenerate

  // Lanes that join the beat: the next rows of one destination run, ready, on free banks
  reg [LANES-1:0] take;
  reg [BANKS-1:0] banks_used;
  reg             taking;
  reg [2:0]       take_count;
  always @* begin
    take       = {LANES{1'b0}};
    banks_used = {BANKS{1'b0}};
    taking     = 1'b1;
    take_count = 3'd0;
    for (j = 0; j < LANES; j = j + 1) begin
      if (j >= e1_lane_reg && j <= e1_lane_max_reg) begin
        if (j > e1_lane_reg) begin
          taking = taking && !lane_run_last[j-1] && (take_count < e1_limit) &&
                   ((lane_banks[j] & banks_used) == {BANKS{1'b0}});
        end
        taking = taking && slots_ok[j];
        if (taking) begin
          take[j]    = 1'b1;
          banks_used = banks_used | lane_banks[j];
          take_count = take_count + 3'd1;
        end
      end
    end
  end

  // The next run joins as a second destination when it ends within two lanes of this transfer
  reg [LANES-1:0] second_take;
  reg [1:0]       second_count;
  reg [2:0]       second_lane;
  reg             second_open;
  always @* begin
    second_take  = {LANES{1'b0}};
    second_count = 2'd0;
    second_lane  = {1'b0, e1_lane_reg} + take_count;
    second_open  = e1_second_ok && (take_count != 3'd0) && (take_count <= 3'd2) &&
                   (second_lane <= {1'b0, e1_lane_max_reg});
    for (j = 1; j < LANES; j = j + 1) begin
      if (second_open && j == {29'd0, second_lane} && lane_run_last[j-1] &&
          lane_parity[j] != lane_parity[e1_lane_reg] && slots_ok[j] &&
          ((lane_banks[j] & banks_used) == {BANKS{1'b0}})) begin
        if (lane_run_last[j]) begin
          second_take[j] = 1'b1;
          second_count   = 2'd1;
        end else if (j + 1 < LANES && j + 1 <= {30'd0, e1_lane_max_reg} && lane_run_last[(j+1)%LANES] &&
                     slots_ok[(j+1)%LANES] &&
                     ((lane_banks[(j+1)%LANES] & (banks_used | lane_banks[j])) == {BANKS{1'b0}})) begin
          second_take[j]            = 1'b1;
          second_take[(j+1)%LANES]  = 1'b1;
          second_count              = 2'd2;
        end
      end
    end
  end

  wire [LANES-1:0] take_all = take | second_take;
  wire [2:0] e1_next_lane = {1'b0, e1_lane_reg} + take_count + {1'b0, second_count};
  wire       e1_all_taken = (e1_next_lane > {1'b0, e1_lane_max_reg});
  wire       e1_beat_last = e1_all_taken && ((e1_quad || e1_pair) || e1_chunk_last);

  // Output stages
  reg                     e2_valid_reg;
  reg                     e2_marker_reg;
  reg [2:0]               e2_terms_reg;
  reg                     e2_quad_reg;
  reg                     e2_pair_reg;
  reg [LANES*EDGE_W-1:0]  e2_edges_reg;
  reg [`BW_WUI_W-1:0]     e2_info_reg;
  reg [2:0]               e2_chunk_reg;
  reg                     e2_chunk_last_reg;
  reg [LANES*4-1:0]       e2_bank_reg;
  reg [LANES*6-1:0]       e2_shift_reg;
  reg [11:0]              e2_left_reg;
  reg [LANES-1:0]         e2_held_reg;
  reg                     e2_second_reg;
  reg [1:0]               e2_second_terms_reg;

  reg                     e3_valid_reg;
  reg                     e3_marker_reg;
  reg [2:0]               e3_terms_reg;
  reg [LANES*EDGE_W-1:0]  e3_edges_reg;
  reg [`BW_WUI_W-1:0]     e3_info_reg;
  reg [2:0]               e3_chunk_reg;
  reg                     e3_chunk_last_reg;
  reg [OUT_W-1:0]         e3_data_reg;
  reg                     e3_second_reg;
  reg [1:0]               e3_second_terms_reg;

  wire e2_move  = e2_valid_reg && (!e3_valid_reg || m_feat_ready);
  wire e2_free  = !e2_valid_reg || e2_move;

  // Issue a beat once its first row is in the buffer and its window's rows are placed
  wire edge_issue   = e1_valid_reg && !e1_marker_reg && !e1_killed && window_ready && take[e1_lane_reg] && e2_free;
  wire marker_issue = e1_valid_reg && e1_marker_reg && !e1_killed && e2_free;
  wire edge_drop    = e1_valid_reg && e1_killed && (!e1_win_last_reg || e1_marker_reg || window_ready);
  wire e1_finish    = (edge_issue && e1_beat_last) || marker_issue || edge_drop;

  assign s_edge_ready    = rst_n && (!e1_valid_reg || e1_finish);
  assign retire_window   = e1_valid_reg && !e1_marker_reg && e1_win_last_reg &&
                           ((edge_issue && e1_beat_last) || edge_drop);
  assign retire_interval = marker_issue && e1_info_reg[`BW_WUI_IV_CLOSE];
  assign retire_half     = e1_info_reg[`BW_WUI_HALF];

  // Buffer banks of 512 beats, bank = beat modulo 16, so the beats of one row are in different banks
  wire [BEAT_W-1:0] bank_rdata [0:BANKS-1];

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      localparam [3:0] BANK = g;
      reg        read;
      reg [12:0] raddr;
      always @* begin
        read  = 1'b0;
        raddr = 13'd0;
        for (i = 0; i < LANES; i = i + 1) begin
          if (take_all[i] && lane_banks[i][g]) begin
            read  = 1'b1;
            raddr = raddr | (lane_start[i] + {9'd0, BANK - lane_start[i][3:0]});
          end
        end
      end

      wire we0 = write0 && (write0_addr[3:0] == BANK);
      wire we1 = write1 && (write1_addr[3:0] == BANK);

      bw_ram_1r1w #(
        .WIDTH (BEAT_W),
        .DEPTH (512)
      ) u_bank (
        .clk   (clk),
        .re    (edge_issue && read),
        .raddr (raddr[12:4]),
        .rdata (bank_rdata[g]),
        .we    (we0 || we1),
        .waddr (we0 ? write0_addr[12:4] : write1_addr[12:4]),
        .wdata (we0 ? write0_data : write1_data)
      );
    end
  endgenerate

  // Realign each term: five beats from its first bank, shifted by its offset, zero past the row
  wire [CHUNK_W-1:0] term_data [0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_align
      reg [5*BEAT_W-1:0] window;
      reg [CHUNK_W-1:0]  keep;
      wire [3:0] first_bank = e2_bank_reg[g*4 +: 4];
      always @* begin
        for (i = 0; i < 5; i = i + 1) begin
          window[i*BEAT_W +: BEAT_W] = bank_rdata[(first_bank + i[3:0]) & 4'hF];
        end
        for (i = 0; i < `BW_FEAT_BYTES; i = i + 1) begin
          keep[i*8 +: 8] = (i < e2_left_reg && e2_held_reg[g]) ? 8'hFF : 8'h00;
        end
      end
      /* verilator lint_off UNUSEDSIGNAL */
      wire [5*BEAT_W-1:0] shifted = window >> {e2_shift_reg[g*6 +: 6], 3'b000};
      /* verilator lint_on UNUSEDSIGNAL */
      assign term_data[g] = shifted[CHUNK_W-1:0] & keep;
    end
  endgenerate

  // Place the terms at 128-byte or 256-byte strides
  localparam QUARTER = OUT_W / 4;
  wire [OUT_W-1:0] e2_data =
      e2_marker_reg ? {OUT_W{1'b0}} :
      e2_quad_reg   ? {term_data[3][QUARTER-1:0], term_data[2][QUARTER-1:0],
                       term_data[1][QUARTER-1:0], term_data[0][QUARTER-1:0]} :
      e2_pair_reg   ? {term_data[1], term_data[0]} :
                      {{CHUNK_W{1'b0}}, term_data[0]};

  // Lane fields of the beat, term 0 first, and a second destination from term 2
  reg [LANES*EDGE_W-1:0] beat_edges;
  reg [LANES*4-1:0]      beat_banks;
  reg [LANES*6-1:0]      beat_shifts;
  reg [LANES-1:0]        beat_held;
  always @* begin
    beat_edges  = {(LANES*EDGE_W){1'b0}};
    beat_banks  = {(LANES*4){1'b0}};
    beat_shifts = {(LANES*6){1'b0}};
    beat_held   = {LANES{1'b0}};
    for (i = 0; i < LANES; i = i + 1) begin
      for (j = 0; j < LANES; j = j + 1) begin
        if ((j == {30'd0, e1_lane_reg} + i && i < {29'd0, take_count}) ||
            (i >= 2 && j == {29'd0, second_lane} + i - 2 && i - 2 < {30'd0, second_count})) begin
          beat_edges[i*EDGE_W +: EDGE_W] = e1_edges_reg[j*EDGE_W +: EDGE_W];
          beat_banks[i*4 +: 4]           = lane_start[j][3:0];
          beat_shifts[i*6 +: 6]          = lane_shift[j];
          beat_held[i]                   = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg <= 1'b0;
      e2_valid_reg <= 1'b0;
      e3_valid_reg <= 1'b0;
    end else begin
      if (s_edge_valid && s_edge_ready) begin
        e1_valid_reg    <= 1'b1;
        e1_marker_reg   <= s_edge_marker;
        e1_edges_reg    <= input_edges;
        e1_lane_reg     <= 2'd0;
        e1_lane_max_reg <= s_edge_marker ? 2'd0 : input_lane_max[1:0];
        e1_win_last_reg <= s_edge_win_last && !s_edge_marker;
        e1_info_reg     <= s_edge_info;
        e1_chunk_reg    <= 3'd0;
      end else if (e1_finish) begin
        e1_valid_reg <= 1'b0;
      end else if (edge_issue && ((e1_quad || e1_pair) || e1_chunk_last)) begin
        e1_lane_reg  <= e1_next_lane[1:0];
        e1_chunk_reg <= 3'd0;
      end else if (edge_issue) begin
        e1_chunk_reg <= e1_chunk_reg + 3'd1;
      end

      if (edge_issue || marker_issue) begin
        e2_valid_reg      <= 1'b1;
        e2_marker_reg     <= e1_marker_reg;
        e2_terms_reg      <= e1_marker_reg ? 3'd0 : take_count;
        e2_quad_reg       <= e1_quad;
        e2_pair_reg       <= e1_pair;
        e2_edges_reg      <= beat_edges;
        e2_info_reg       <= e1_info_reg;
        e2_chunk_reg      <= (e1_marker_reg || e1_quad || e1_pair) ? 3'd0 : e1_chunk_reg;
        e2_chunk_last_reg <= e1_marker_reg || e1_quad || e1_pair || e1_chunk_last;
        e2_bank_reg       <= beat_banks;
        e2_shift_reg      <= beat_shifts;
        e2_left_reg       <= e1_left;
        e2_held_reg       <= e1_marker_reg ? {LANES{1'b0}} : beat_held;
        e2_second_reg     <= !e1_marker_reg && (second_count != 2'd0);
        e2_second_terms_reg <= second_count;
      end else if (e2_move) begin
        e2_valid_reg <= 1'b0;
      end

      if (e2_move) begin
        e3_valid_reg      <= 1'b1;
        e3_marker_reg     <= e2_marker_reg;
        e3_terms_reg      <= e2_terms_reg;
        e3_edges_reg      <= e2_edges_reg;
        e3_info_reg       <= e2_info_reg;
        e3_chunk_reg      <= e2_chunk_reg;
        e3_chunk_last_reg <= e2_chunk_last_reg;
        e3_data_reg       <= e2_data;
        e3_second_reg     <= e2_second_reg;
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

  assign m_feat_valid      = e3_valid_reg;
  assign m_feat_marker     = e3_marker_reg;
  assign m_feat_data       = e3_data_reg;
  assign m_feat_terms      = e3_terms_reg;
  assign m_feat_chunk      = e3_chunk_reg;
  assign m_feat_chunk_last = e3_chunk_last_reg;
  assign m_feat_src        = beat_src;
  assign m_feat_dst        = e3_edges_reg[21 +: `BW_VOFF_W];
  assign m_feat_coef       = beat_coef;
  assign m_feat_self       = beat_self;
  assign m_feat_run_first  = e3_edges_reg[3];
  assign m_feat_run_last   = beat_last_edge[2];
  assign m_feat_dst_first  = e3_edges_reg[1];
  assign m_feat_dst_last   = beat_last_edge[0];
  assign m_feat_info       = e3_info_reg;
  assign m_feat_pair       = e3_second_reg;
  assign m_feat_pair_dst   = e3_edges_reg[2*EDGE_W + 21 +: `BW_VOFF_W];
  assign m_feat_pair_terms = e3_second_terms_reg;
  assign m_feat_pair_dst_first = e3_edges_reg[2*EDGE_W + 1];
  assign m_feat_pair_dst_last  = e3_second_terms_reg[1] ? e3_edges_reg[3*EDGE_W] : e3_edges_reg[2*EDGE_W];

  // Contexts with an edge or marker in flight
  reg [`BW_NCTX-1:0] busy_next;
  always @* begin
    busy_next = {`BW_NCTX{1'b0}};
    if (e1_valid_reg) begin
      busy_next[e1_ctx] = 1'b1;
    end
    if (e2_valid_reg) begin
      busy_next[e2_info_reg[`BW_WUI_CTX]] = 1'b1;
    end
    if (e3_valid_reg) begin
      busy_next[e3_info_reg[`BW_WUI_CTX]] = 1'b1;
    end
  end

  assign busy_ctx = busy_next;

endmodule
