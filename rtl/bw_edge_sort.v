// Edge sample sort
`include "bw_defs.vh"

module bw_edge_sort (
    input  wire                  clk,
    input  wire                  rst_n,

    // Work unit
    input  wire                  start,
    input  wire                  enable,
    input  wire [`BW_EDGE_SLOT_W-1:0] slot,
    input  wire [5:0]            sidx_low,
    input  wire [7:0]            samples,
    input  wire [9:0]            last_col,
    input  wire [23:0]           first_v,
    input  wire [23:0]           nv,
    input  wire                  self_loop,

    // Sample slots in the rowidx region
    output wire                  rd_re,
    output wire [11:0]           rd_raddr,
    input  wire [`BW_DATA_W-1:0] rd_data,

    // Column state and head of each sorted column
    output wire                  col_we,
    output wire [9:0]            col_waddr,
    output wire [83:0]           col_wdata,
    output wire                  head_we,
    output wire [9:0]            head_waddr,
    output wire [24:0]           head_wdata,

    output wire                  fault,
    output wire [12:0]           fault_index,
    output wire                  done,

    // Sorted rows for the window scan
    input  wire                  sorted_re,
    // Address bits above the work-unit cap stay zero
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0]           sorted_raddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [31:0]           sorted_rdata
);

  localparam ROWIDX_BEATS = `BW_EDGE_ROWIDX_BEATS;
  localparam SORTED_ADDR_W = $clog2(`BW_WU_CAP_MAX);
  localparam [24:0] NONE = 25'h1FF_FFFF;

  localparam P_LOAD  = 2'd0;
  localparam P_RANK  = 2'd1;
  localparam P_STATE = 2'd2;
  localparam P_DRAIN = 2'd3;

  integer i;
  integer k;

  reg [1:0]  phase_reg;
  reg [9:0]  col_reg;
  reg [6:0]  issue_reg;
  reg        load_reg;
  reg [6:0]  index_reg;
  reg [6:0]  count_reg;
  reg [23:0] head_reg;
  reg [3:0]  lane_reg;
  reg [31:0] values [0:63];

  wire [12:0] base    = col_reg * samples[6:0];
  wire [12:0] element = base + {6'd0, issue_reg};
  // Beat of the slot; the byte bits go by lane
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] position = {10'd0, sidx_low} + {1'b0, element, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [23:0] vertex  = first_v + {14'd0, col_reg};
  wire        issuing = enable && (phase_reg == P_LOAD) && ({1'b0, issue_reg} < samples);
  wire        ranking = enable && (phase_reg == P_RANK);

  // Pick the slot to rank
  reg        pick_valid_reg;
  reg [31:0] pick_value_reg;
  reg [6:0]  pick_index_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      pick_valid_reg <= 1'b0;
    end else if (enable) begin
      pick_valid_reg <= ranking;
    end
  end

  always @(posedge clk) begin
    if (ranking) begin
      pick_value_reg <= values[index_reg[5:0]];
      pick_index_reg <= index_reg;
    end
  end

  wire pick_empty = (pick_value_reg == `BW_SIDX_EMPTY);
  wire pick_bad   = !pick_empty && (pick_value_reg >= {8'd0, nv});

  // Count smaller values, and equal ones from earlier slots, in groups of eight
  reg [63:0] earlier;
  reg [3:0]  group [0:7];
  always @* begin
    for (i = 0; i < 64; i = i + 1) begin
      earlier[i] = (i < samples) && ((values[i] < pick_value_reg) ||
                   ((values[i] == pick_value_reg) && (i < pick_index_reg)));
    end
    for (i = 0; i < 8; i = i + 1) begin
      group[i] = 4'd0;
      for (k = 0; k < 8; k = k + 1) begin
        group[i] = group[i] + {3'd0, earlier[i * 8 + k]};
      end
    end
  end

  reg        count_valid_reg;
  reg [31:0] count_value_reg;
  reg        count_empty_reg;
  reg [3:0]  count_group_reg [0:7];

  always @(posedge clk) begin
    if (!rst_n || start) begin
      count_valid_reg <= 1'b0;
    end else if (enable) begin
      count_valid_reg <= pick_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (enable && pick_valid_reg) begin
      count_value_reg <= pick_value_reg;
      count_empty_reg <= pick_empty;
      for (i = 0; i < 8; i = i + 1) begin
        count_group_reg[i] <= group[i];
      end
    end
  end

  // Sum the groups into the rank
  reg [6:0] rank;
  always @* begin
    rank = 7'd0;
    for (i = 0; i < 8; i = i + 1) begin
      rank = rank + {3'd0, count_group_reg[i]};
    end
  end

  // Register the write before the RAM, whose address fans out to every macro
  reg        write_valid_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [11:0] write_addr_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] write_data_reg;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      write_valid_reg <= 1'b0;
    end else if (enable) begin
      write_valid_reg <= count_valid_reg;
    end else begin
      write_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (enable && count_valid_reg) begin
      write_addr_reg <= base[11:0] + {5'd0, rank};
      write_data_reg <= count_value_reg;
    end
  end

  // Sorted rows of the work unit
  bw_ram_1r1w #(
    .WIDTH (32),
    .DEPTH (`BW_WU_CAP_MAX)
  ) u_sorted_ram (
    .clk   (clk),
    .re    (sorted_re),
    .raddr (sorted_raddr[SORTED_ADDR_W-1:0]),
    .rdata (sorted_rdata),
    .we    (write_valid_reg),
    .waddr (write_addr_reg[SORTED_ADDR_W-1:0]),
    .wdata (write_data_reg)
  );

  wire [24:0] real_head = (count_reg != 7'd0) ? {1'b0, head_reg} : NONE;

  assign rd_re       = issuing;
  assign rd_raddr    = slot * ROWIDX_BEATS + {2'd0, position[15:6]};
  assign col_we      = enable && (phase_reg == P_STATE);
  assign col_waddr   = col_reg;
  assign col_wdata   = {32'd0, 1'b0, self_loop, head_reg, base + {6'd0, count_reg}, base};
  assign head_we     = col_we;
  assign head_waddr  = col_reg;
  assign head_wdata  = (self_loop && ({1'b0, vertex} < real_head)) ? {1'b0, vertex} : real_head;
  assign fault       = enable && pick_valid_reg && pick_bad;
  assign fault_index = base + {6'd0, pick_index_reg};
  assign done        = col_we && (col_reg == last_col);

  always @(posedge clk) begin
    if (!rst_n || start) begin
      phase_reg <= P_LOAD;
      col_reg   <= 10'd0;
      issue_reg <= 7'd0;
      load_reg  <= 1'b0;
    end else if (enable) begin
      if (count_valid_reg && !count_empty_reg) begin
        count_reg <= count_reg + 7'd1;
      end
      if (count_valid_reg && (rank == 7'd0)) begin
        head_reg <= count_value_reg[23:0];
      end

      case (phase_reg)
        // Load the slots of one column, one per cycle
        P_LOAD: begin
          load_reg <= issuing;
          if (issuing) begin
            issue_reg <= issue_reg + 7'd1;
            index_reg <= issue_reg;
            lane_reg  <= sidx_low[5:2] + element[3:0];
          end
          if (load_reg) begin
            values[index_reg[5:0]] <= rd_data[lane_reg * 32 +: 32];
            if ({1'b0, index_reg} == samples - 8'd1) begin
              index_reg <= 7'd0;
              count_reg <= 7'd0;
              phase_reg <= P_RANK;
            end
          end
        end

        // Rank each slot, so empty slots sort last
        P_RANK: begin
          if ({1'b0, index_reg} == samples - 8'd1) begin
            phase_reg <= P_DRAIN;
          end else begin
            index_reg <= index_reg + 7'd1;
          end
        end

        // Wait for the last rank, which sets the head and the count
        P_DRAIN: begin
          if (!pick_valid_reg && !count_valid_reg) begin
            phase_reg <= P_STATE;
          end
        end

        default: begin
          col_reg   <= col_reg + 10'd1;
          issue_reg <= 7'd0;
          load_reg  <= 1'b0;
          phase_reg <= P_LOAD;
        end
      endcase
    end
  end

endmodule
