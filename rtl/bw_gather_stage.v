// Gather read stage, buffer banks and staged rows
`include "bw_defs.vh"

module bw_gather_stage #(
    parameter POSITIONS = 12,
    parameter ENTRIES   = 3,
    parameter AHEAD     = 4
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Choice of this cycle, taken when free is high
    output wire                                   free,
    input  wire                                   enter,
    input  wire                                   choice_load,
    input  wire                                   choice_marker,
    input  wire [12:0]                            choice_release,
    input  wire [POSITIONS-1:0]                   choice_read,
    input  wire [POSITIONS*`BW_GATHER_BANKS-1:0]  choice_banks,
    input  wire [POSITIONS*($clog2(`BW_GATHER_SLOTS)+1)-1:0] choice_start,
    input  wire [AHEAD*POSITIONS-1:0]             choice_ahead_lane,
    input  wire [POSITIONS-1:0]                   choice_ahead,
    input  wire [POSITIONS*4-1:0]                 choice_index,
    input  wire [POSITIONS*6-1:0]                 choice_shift,
    input  wire [ENTRIES*8-1:0]                   choice_bytes,
    input  wire [ENTRIES*`BW_CTX_W-1:0]           choice_ctx,
    input  wire [2:0]                             choice_terms,
    input  wire                                   choice_quad,
    input  wire                                   choice_pair,
    input  wire [`BW_WUI_W-1:0]                   choice_info,
    input  wire [`BW_AGG_CHUNK_W-1:0]             choice_chunk,
    input  wire                                   choice_chunk_last,
    input  wire [11:0]                            choice_left,
    input  wire [1:0]                             choice_second,
    input  wire [`BW_EDGE_LANES*(`BW_VTX_W+`BW_VOFF_W+21)-1:0] choice_edges,
    input  wire [`BW_EDGE_LANES*$clog2(`BW_GATHER_BANKS)-1:0] choice_beat_banks,
    input  wire [`BW_EDGE_LANES*6-1:0]            choice_shifts,
    input  wire [`BW_EDGE_LANES-1:0]              choice_term,
    input  wire [`BW_EDGE_LANES-1:0]              choice_staged,
    input  wire [`BW_EDGE_LANES*4-1:0]            choice_beat_index,
    output wire [12:0]                            release_count,

    // Buffer writes from the response queues
    input  wire                                   write0,
    input  wire [$clog2(`BW_GATHER_SLOTS):0]      write0_addr,
    input  wire [`BW_DATA_W-1:0]                  write0_data,
    input  wire                                   write1,
    input  wire [$clog2(`BW_GATHER_SLOTS):0]      write1_addr,
    input  wire [`BW_DATA_W-1:0]                  write1_data,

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

  localparam LANES      = `BW_EDGE_LANES;
  localparam EDGE_W     = `BW_VTX_W + `BW_VOFF_W + 16 + 5;
  localparam BEAT_W     = `BW_DATA_W;
  localparam STAGE_W    = `BW_BEAT_BYTES * 2;
  localparam SLOT_W     = $clog2(`BW_GATHER_SLOTS);
  localparam BUF_W      = SLOT_W + 1;
  localparam BANKS      = `BW_GATHER_BANKS;
  localparam BANK_W     = $clog2(BANKS);
  localparam DEPTH      = 2 * `BW_GATHER_SLOTS / BANKS;
  localparam INDEX_W    = 4;
  localparam CHUNK_INDEX_W = `BW_AGG_CHUNK_W;
  // Memory beats under a staged row at any offset in its first beat
  localparam AHEAD_SPAN = (`BW_BEAT_BYTES / 4 + 126) / 64;

  genvar g;
  integer i;
  integer j;

  wire e2_free;

  // Registered choice, its reads and the fields of its beat
  reg                       r_valid_reg;
  reg                       r_load_reg;
  reg                       r_marker_reg;
  reg [12:0]                r_release_reg;
  reg [POSITIONS-1:0]       r_read_reg;
  reg [POSITIONS*BANKS-1:0] r_banks_reg;
  reg [POSITIONS*BUF_W-1:0] r_start_reg;
  reg [AHEAD*POSITIONS-1:0] r_ahead_lane_reg;
  reg [POSITIONS-1:0]       r_ahead_reg;
  reg [POSITIONS*INDEX_W-1:0] r_index_reg;
  reg [POSITIONS*6-1:0]     r_shift_reg;
  reg [ENTRIES*8-1:0]       r_bytes_reg;
  reg [ENTRIES*`BW_CTX_W-1:0] r_ctx_reg;
  reg [2:0]                 r_terms_reg;
  reg                       r_quad_reg;
  reg                       r_pair_reg;
  reg [`BW_WUI_W-1:0]       r_info_reg;
  reg [CHUNK_INDEX_W-1:0]   r_chunk_reg;
  reg                       r_chunk_last_reg;
  reg [11:0]                r_left_reg;
  reg [1:0]                 r_second_reg;
  reg [LANES*EDGE_W-1:0]    r_edges_reg;
  reg [LANES*BANK_W-1:0]    r_beat_banks_reg;
  reg [LANES*6-1:0]         r_shifts_reg;
  reg [LANES-1:0]           r_term_reg;
  reg [LANES-1:0]           r_staged_reg;
  reg [LANES*INDEX_W-1:0]   r_beat_index_reg;

  // A stage that only releases windows moves at once, one that reads waits for the beat stage
  wire r_reads  = r_load_reg || (r_read_reg != {POSITIONS{1'b0}});
  wire r_move   = r_valid_reg && (e2_free || !r_reads);
  assign free = !r_valid_reg || r_move;

  // Release the slots of retired windows once the stage that reads them has moved on, so that no
  // slot is taken by another row before its last read
  assign release_count = r_move ? r_release_reg : 13'd0;

  // A context killed while its choice waits here reads nothing more, and its beat is dropped as a
  // beat of a killed head is, because the kill clears its slots
  reg [POSITIONS-1:0] r_live;
  always @* begin
    for (i = 0; i < POSITIONS; i = i + 1) begin
      r_live[i] = !ctx_kill[r_ctx_reg[(i/LANES)*`BW_CTX_W +: `BW_CTX_W]];
    end
  end
  wire r_beat_live = r_marker_reg || !ctx_kill[r_info_reg[`BW_WUI_CTX]];

  wire [POSITIONS-1:0] read_now = r_move ? r_read_reg & r_live : {POSITIONS{1'b0}};

  // Buffer banks, bank = beat modulo BANKS, so the beats of one row are in different banks
  wire [BEAT_W-1:0] bank_rdata [0:BANKS-1];

  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank
      localparam [BANK_W-1:0] BANK = g;
      reg             read;
      reg [BUF_W-1:0] raddr;
      // The reads chosen use distinct banks, so their addresses are merged before the gating
      always @* begin
        read  = 1'b0;
        raddr = {BUF_W{1'b0}};
        for (i = 0; i < POSITIONS; i = i + 1) begin
          if (read_now[i] && r_banks_reg[i*BANKS + g]) begin
            read = 1'b1;
          end
          if (r_read_reg[i] && r_banks_reg[i*BANKS + g]) begin
            raddr = raddr | (r_start_reg[i*BUF_W +: BUF_W] +
                             {{(BUF_W-BANK_W){1'b0}}, BANK - r_start_reg[i*BUF_W +: BANK_W]});
          end
        end
      end

      wire we0 = write0 && (write0_addr[BANK_W-1:0] == BANK);
      wire we1 = write1 && (write1_addr[BANK_W-1:0] == BANK);

      bw_ram_1r1w #(
        .WIDTH (BEAT_W),
        .DEPTH (DEPTH)
      ) u_bank (
        .clk   (clk),
        .re    (read),
        .raddr (raddr[BUF_W-1:BANK_W]),
        .rdata (bank_rdata[g]),
        .we    (we0 || we1),
        .waddr (we0 ? write0_addr[BUF_W-1:BANK_W] : write1_addr[BUF_W-1:BANK_W]),
        .wdata (we0 ? write0_data : write1_data)
      );
    end
  endgenerate

  // Read-ahead lanes, one cycle behind their read
  reg [AHEAD-1:0]   ahead_valid_reg;
  reg [INDEX_W-1:0] ahead_index_reg [0:AHEAD-1];
  reg [BANK_W-1:0]  ahead_bank_reg  [0:AHEAD-1];
  reg [5:0]         ahead_shift_reg [0:AHEAD-1];
  reg [7:0]         ahead_bytes_reg [0:AHEAD-1];

  reg [AHEAD-1:0]   ahead_lane_valid;
  reg [INDEX_W-1:0] ahead_lane_index [0:AHEAD-1];
  reg [BANK_W-1:0]  ahead_lane_bank  [0:AHEAD-1];
  reg [5:0]         ahead_lane_shift [0:AHEAD-1];
  reg [7:0]         ahead_lane_bytes [0:AHEAD-1];
  always @* begin
    for (j = 0; j < AHEAD; j = j + 1) begin
      ahead_lane_valid[j] = 1'b0;
      ahead_lane_index[j] = {INDEX_W{1'b0}};
      ahead_lane_bank[j]  = {BANK_W{1'b0}};
      ahead_lane_shift[j] = 6'd0;
      ahead_lane_bytes[j] = 8'd0;
      for (i = 0; i < POSITIONS; i = i + 1) begin
        if (r_ahead_lane_reg[j*POSITIONS + i]) begin
          ahead_lane_valid[j] = ahead_lane_valid[j] | (r_move && r_ahead_reg[i] && r_live[i]);
          ahead_lane_index[j] = ahead_lane_index[j] | r_index_reg[i*INDEX_W +: INDEX_W];
          ahead_lane_bank[j]  = ahead_lane_bank[j] | r_start_reg[i*BUF_W +: BANK_W];
          ahead_lane_shift[j] = ahead_lane_shift[j] | r_shift_reg[i*6 +: 6];
          ahead_lane_bytes[j] = ahead_lane_bytes[j] | r_bytes_reg[(i/LANES)*8 +: 8];
        end
      end
    end
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      ahead_valid_reg <= {AHEAD{1'b0}};
    end else begin
      ahead_valid_reg <= ahead_lane_valid;
    end
    for (j = 0; j < AHEAD; j = j + 1) begin
      ahead_index_reg[j] <= ahead_lane_index[j];
      ahead_bank_reg[j]  <= ahead_lane_bank[j];
      ahead_shift_reg[j] <= ahead_lane_shift[j];
      ahead_bytes_reg[j] <= ahead_lane_bytes[j];
    end
  end

  // Staged rows, one word of a quarter beat per entry lane
  reg [STAGE_W-1:0]       stage_reg [0:ENTRIES*LANES-1];
  wire [AHEAD*STAGE_W-1:0] ahead_data;

  generate
    for (g = 0; g < AHEAD; g = g + 1) begin : g_ahead
      reg [AHEAD_SPAN*BEAT_W-1:0] window;
      reg [STAGE_W-1:0]           keep;
      always @* begin
        for (i = 0; i < AHEAD_SPAN; i = i + 1) begin
          window[i*BEAT_W +: BEAT_W] = bank_rdata[ahead_bank_reg[g] + i[BANK_W-1:0]];
        end
        for (i = 0; i < STAGE_W / 8; i = i + 1) begin
          keep[i*8 +: 8] = (i < ahead_bytes_reg[g]) ? 8'hFF : 8'h00;
        end
      end
      /* verilator lint_off UNUSEDSIGNAL */
      wire [AHEAD_SPAN*BEAT_W-1:0] shifted = window >> {ahead_shift_reg[g], 3'b000};
      /* verilator lint_on UNUSEDSIGNAL */
      assign ahead_data[g*STAGE_W +: STAGE_W] = shifted[STAGE_W-1:0] & keep;
    end
  endgenerate

  always @(posedge clk) begin
    for (j = 0; j < AHEAD; j = j + 1) begin
      if (ahead_valid_reg[j]) begin
        stage_reg[ahead_index_reg[j]] <= ahead_data[j*STAGE_W +: STAGE_W];
      end
    end
  end

  // Register the choice. The fields load whenever the stage is free and count only while it is
  // valid, so the late enter signal reaches one register and not the enables of every field.
  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else if (free) begin
      r_valid_reg <= enter;
    end
    if (free) begin
      r_load_reg       <= choice_load;
      r_marker_reg     <= choice_marker;
      r_release_reg    <= choice_release;
      r_read_reg       <= choice_read;
      r_banks_reg      <= choice_banks;
      r_ahead_lane_reg <= choice_ahead_lane;
      r_ahead_reg      <= choice_ahead;
      r_terms_reg      <= choice_terms;
      r_quad_reg       <= choice_quad;
      r_pair_reg       <= choice_pair;
      r_info_reg       <= choice_info;
      r_chunk_reg      <= choice_chunk;
      r_chunk_last_reg <= choice_chunk_last;
      r_left_reg       <= choice_left;
      r_second_reg     <= choice_second;
      r_edges_reg      <= choice_edges;
      r_beat_banks_reg <= choice_beat_banks;
      r_shifts_reg     <= choice_shifts;
      r_term_reg       <= choice_term;
      r_staged_reg     <= choice_staged;
      r_beat_index_reg <= choice_beat_index;
      r_start_reg      <= choice_start;
      r_index_reg      <= choice_index;
      r_shift_reg      <= choice_shift;
      r_bytes_reg      <= choice_bytes;
      r_ctx_reg        <= choice_ctx;
    end
  end

  // Flatten the bank data and staged rows for the beat stage
  wire [BANKS*BEAT_W-1:0]           bank_data;
  wire [ENTRIES*LANES*STAGE_W-1:0]  stage_data;
  generate
    for (g = 0; g < BANKS; g = g + 1) begin : g_bank_data
      assign bank_data[g*BEAT_W +: BEAT_W] = bank_rdata[g];
    end
    for (g = 0; g < ENTRIES * LANES; g = g + 1) begin : g_stage_data
      assign stage_data[g*STAGE_W +: STAGE_W] = stage_reg[g];
    end
  endgenerate

  wire [`BW_NCTX-1:0] beat_busy;

  bw_gather_beat #(
    .BANKS   (BANKS),
    .BANK_W  (BANK_W),
    .STAGED  (ENTRIES * LANES),
    .INDEX_W (INDEX_W)
  ) u_beat (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .load                  (r_move && r_load_reg && r_beat_live),
    .load_marker           (r_marker_reg),
    .load_terms            (r_terms_reg),
    .load_quad             (r_quad_reg),
    .load_pair             (r_pair_reg),
    .load_edges            (r_edges_reg),
    .load_info             (r_info_reg),
    .load_chunk            (r_chunk_reg),
    .load_chunk_last       (r_chunk_last_reg),
    .load_banks            (r_beat_banks_reg),
    .load_shifts           (r_shifts_reg),
    .load_left             (r_left_reg),
    .load_term             (r_term_reg),
    .load_staged           (r_staged_reg),
    .load_index            (r_beat_index_reg),
    .load_second_terms     (r_second_reg),
    .free                  (e2_free),
    .bank_data             (bank_data),
    .stage_data            (stage_data),
    .m_feat_valid          (m_feat_valid),
    .m_feat_ready          (m_feat_ready),
    .m_feat_marker         (m_feat_marker),
    .m_feat_data           (m_feat_data),
    .m_feat_terms          (m_feat_terms),
    .m_feat_chunk          (m_feat_chunk),
    .m_feat_chunk_last     (m_feat_chunk_last),
    .m_feat_src            (m_feat_src),
    .m_feat_dst            (m_feat_dst),
    .m_feat_coef           (m_feat_coef),
    .m_feat_self           (m_feat_self),
    .m_feat_run_first      (m_feat_run_first),
    .m_feat_run_last       (m_feat_run_last),
    .m_feat_dst_first      (m_feat_dst_first),
    .m_feat_dst_last       (m_feat_dst_last),
    .m_feat_info           (m_feat_info),
    .m_feat_pair           (m_feat_pair),
    .m_feat_pair_dst       (m_feat_pair_dst),
    .m_feat_pair_terms     (m_feat_pair_terms),
    .m_feat_pair_dst_first (m_feat_pair_dst_first),
    .m_feat_pair_dst_last  (m_feat_pair_dst_last),
    .m_feat_pair_run_last  (m_feat_pair_run_last),
    .busy_ctx              (beat_busy)
  );

  // Contexts with a choice or beat in flight
  reg [`BW_NCTX-1:0] busy_next;
  always @* begin
    busy_next = beat_busy;
    if (r_valid_reg && r_load_reg) begin
      busy_next[r_info_reg[`BW_WUI_CTX]] = 1'b1;
    end
  end

  assign busy_ctx = busy_next;

endmodule
