// Configuration registers of one context
`include "bw_defs.vh"

module bw_host_config #(
    parameter WIN_COPIES = 1
) (
    input wire clk,
    input wire rst_n,

    // Register write of this context while it is closed
    input wire        write,
    input wire [ 7:0] offset,
    input wire [31:0] data,

    output reg  [                     7:0] weight,
    output reg  [           `BW_QOS_W-1:0] qos,
    output reg  [          `BW_USER_W-1:0] stream,
    output wire [          `BW_GRAN_W-1:0] out_base,
    output reg  [`BW_NWIN*`BW_WLEN_W-1:0] win_len,
    output wire [WIN_COPIES*`BW_NWIN*`BW_GRAN_W-1:0] base_copy,
    output reg  [                     5:0] rd_rate,
    output reg  [                    15:0] rd_depth,
    output reg  [                     5:0] wr_rate,
    output reg  [                    15:0] wr_depth,
    output reg  [           `BW_PTR_W-1:6] ring_base,
    output reg  [          `BW_RING_W-1:0] ring_size,
    output reg  [           `BW_PTR_W-1:6] cq_base,
    output reg  [          `BW_RING_W-1:0] cq_size,
    output reg                             win_wrap,

    // Read data of a configuration register, zero for other words
    input  wire [                     5:0] read_word,
    output reg  [                    31:0] read_data
);

  localparam GRAN_W = `BW_GRAN_W;
  localparam WLEN_W = `BW_WLEN_W;
  localparam PTR_W = `BW_PTR_W;
  localparam RING_W = `BW_RING_W;
  localparam QOS_W = `BW_QOS_W;
  localparam USER_W = `BW_USER_W;
  localparam NWIN = `BW_NWIN;

  // Ring, plan and weight reads wait for 12 free read beats, and below about 22 beats the
  // planner can only cut work units of two terms that run one at a time, so a shallower
  // bucket is stored as 32
  localparam [15:0] RD_DEPTH_MIN = 16'd32;

  reg [NWIN*GRAN_W-1:0] win_base;

  // Scheduling, StreamID, token buckets, ring and completion queue
  always @(posedge clk) begin
    if (!rst_n) begin
      weight    <= 8'd1;
      qos       <= {QOS_W{1'b0}};
      stream    <= {USER_W{1'b0}};
      rd_rate   <= 6'd16;
      rd_depth  <= 16'h0200;
      wr_rate   <= 6'd16;
      wr_depth  <= 16'h0200;
      ring_base <= {(PTR_W - 6) {1'b0}};
      ring_size <= 16'd1;
      cq_base   <= {(PTR_W - 6) {1'b0}};
      cq_size   <= 16'd1;
    end else if (write) begin
      case (offset)
        `BW_CREG_SCHED: begin
          weight <= data[7:0];
          qos    <= data[11:8];
        end
        `BW_CREG_STREAM: stream <= data[USER_W-1:0];
        `BW_CREG_RD_TB: begin
          rd_rate  <= data[5:0];
          rd_depth <= (data[31:16] < RD_DEPTH_MIN) ? RD_DEPTH_MIN : data[31:16];
        end
        `BW_CREG_WR_TB: begin
          wr_rate  <= data[5:0];
          wr_depth <= data[31:16];
        end
        `BW_CREG_RING_BASE: ring_base <= data[PTR_W-1:6];
        `BW_CREG_RING_SIZE: ring_size <= data[RING_W-1:0];
        `BW_CREG_CQ_BASE:   cq_base <= data[PTR_W-1:6];
        `BW_CREG_CQ_SIZE:   cq_size <= data[RING_W-1:0];
        default: begin
        end
      endcase
    end
  end

  // Windows keep their base 4 KB aligned
  // Every copy of a base is written like the base itself, and keep holds the copies apart in
  // synthesis, so each consumer of the bases gets a register of its own.
  (* keep *) reg [WIN_COPIES*NWIN*GRAN_W-1:0] copy_reg;
  integer                                     w;
  integer                                     copy;

  function [7:0] window_block;
    input [1:0] index;
    begin
      window_block = `BW_CREG_WIN_BASE_LO + {2'b00, index, 4'h0};
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      win_base <= {NWIN * GRAN_W{1'b0}};
      win_len  <= {NWIN * WLEN_W{1'b0}};
      copy_reg <= {WIN_COPIES * NWIN * GRAN_W{1'b0}};
    end else if (write) begin
      for (w = 0; w < NWIN; w = w + 1) begin
        if (offset == window_block(w[1:0])) begin
          win_base[w*GRAN_W+:32] <= {data[31:6], 6'b000000};
          for (copy = 0; copy < WIN_COPIES; copy = copy + 1) begin
            copy_reg[(copy*NWIN+w)*GRAN_W+:32] <= {data[31:6], 6'b000000};
          end
        end
        if (offset == window_block(w[1:0]) + 8'h04) begin
          win_base[w*GRAN_W+32+:GRAN_W-32] <= data[GRAN_W-33:0];
          for (copy = 0; copy < WIN_COPIES; copy = copy + 1) begin
            copy_reg[(copy*NWIN+w)*GRAN_W+32+:GRAN_W-32] <= data[GRAN_W-33:0];
          end
        end
        if (offset == window_block(w[1:0]) + 8'h08) begin
          win_len[w*WLEN_W+:WLEN_W] <= data[WLEN_W-1:0];
        end
      end
    end
  end

  assign base_copy = copy_reg;
  assign out_base  = win_base[`BW_WIN_FEAT_OUT*GRAN_W+:GRAN_W];

  // Flag a window that passes the top of the address space
  // Configuration changes only while the context is closed and an open is a later write, so
  // the registered flag is current when an open looks at it.
  reg [NWIN-1:0] wrap;

  always @* begin
    for (w = 0; w < NWIN; w = w + 1) begin
      wrap[w] = ({1'b0, win_base[w*GRAN_W+:GRAN_W]} +
                 {{(GRAN_W - WLEN_W + 1) {1'b0}}, win_len[w*WLEN_W+:WLEN_W]}) >
                {1'b1, {GRAN_W{1'b0}}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      win_wrap <= 1'b0;
    end else begin
      win_wrap <= |wrap;
    end
  end

  // Read back the configuration registers
  wire [7:0] weight_read = (weight == 8'd0) ? 8'd1 : weight;

  always @* begin
    case (read_word)
      6'h06:   read_data = {20'd0, qos, weight_read};
      6'h07:   read_data = {16'd0, stream};
      6'h08:   read_data = win_base[0*GRAN_W+:32];
      6'h09:   read_data = {22'd0, win_base[0*GRAN_W+32+:GRAN_W-32]};
      6'h0A:   read_data = win_len[0*WLEN_W+:WLEN_W];
      6'h0C:   read_data = win_base[1*GRAN_W+:32];
      6'h0D:   read_data = {22'd0, win_base[1*GRAN_W+32+:GRAN_W-32]};
      6'h0E:   read_data = win_len[1*WLEN_W+:WLEN_W];
      6'h10:   read_data = win_base[2*GRAN_W+:32];
      6'h11:   read_data = {22'd0, win_base[2*GRAN_W+32+:GRAN_W-32]};
      6'h12:   read_data = win_len[2*WLEN_W+:WLEN_W];
      6'h14:   read_data = win_base[3*GRAN_W+:32];
      6'h15:   read_data = {22'd0, win_base[3*GRAN_W+32+:GRAN_W-32]};
      6'h16:   read_data = win_len[3*WLEN_W+:WLEN_W];
      6'h18:   read_data = {rd_depth, 10'd0, rd_rate};
      6'h19:   read_data = {wr_depth, 10'd0, wr_rate};
      6'h1A:   read_data = {ring_base, 6'b000000};
      6'h1B:   read_data = {16'd0, ring_size};
      6'h1E:   read_data = {cq_base, 6'b000000};
      6'h1F:   read_data = {16'd0, cq_size};
      default: read_data = 32'd0;
    endcase
  end

endmodule
