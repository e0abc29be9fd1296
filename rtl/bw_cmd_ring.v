// Ring fetch and descriptor validation
`include "bw_defs.vh"

module bw_cmd_ring (
    input wire clk,
    input wire rst_n,

    input wire [           `BW_NCTX-1:0] ctx_clear,
    input wire [           `BW_NCTX-1:0] ctx_stop,
    input wire [ `BW_NCTX*`BW_PTR_W-1:0] cfg_ring_base,
    input wire [`BW_NCTX*`BW_RING_W-1:0] cfg_ring_size,

    input  wire                           db_valid,
    input  wire [          `BW_CTX_W-1:0] db_ctx,
    input  wire [         `BW_RING_W-1:0] db_tail,
    output wire [`BW_NCTX*`BW_RING_W-1:0] ring_head,

    // Layer hand-off to the planner and scheduler
    input  wire [           `BW_NCTX-1:0] release_desc,
    output wire [           `BW_NCTX-1:0] desc_valid,
    output wire [`BW_NCTX*`BW_DESC_W-1:0] desc_flat,
    output wire [`BW_NCTX*`BW_DESC_W-1:0] desc2_flat,
    output wire [`BW_NCTX*`BW_RING_W-1:0] desc_index,
    output wire [         `BW_NCTX*8-1:0] desc_seq,
    output wire [         `BW_NCTX*8-1:0] fetch_seq,
    output wire [           `BW_NCTX-1:0] fetch_busy,

    output wire                    m_rd_valid,
    input  wire                    m_rd_ready,
    output wire [   `BW_CTX_W-1:0] m_rd_ctx,
    output wire [   `BW_OFF_W-1:0] m_rd_offset,
    output wire [   `BW_TAG_W-1:0] m_rd_tag,
    input  wire [             1:0] s_rsp_valid,
    input  wire [ 2*`BW_CTX_W-1:0] s_rsp_ctx,
    input  wire [ 2*`BW_TAG_W-1:0] s_rsp_tag,
    input  wire [             1:0] s_rsp_err,
    input  wire [2*`BW_DATA_W-1:0] s_rsp_data,

    // One fault lane per response port
    output wire [              1:0] fault_valid,
    output wire [  2*`BW_CTX_W-1:0] fault_ctx,
    output wire [2*`BW_FAULT_W-1:0] fault_code,
    output wire [  2*`BW_OFF_W-1:0] fault_offset
);

  localparam NCTX = `BW_NCTX;
  localparam RW = `BW_RING_W;
  localparam PTR_W = `BW_PTR_W;
  localparam OFF_W = `BW_OFF_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REQ1 = 3'd1;
  localparam [2:0] ST_WAIT1 = 3'd2;
  localparam [2:0] ST_REQ2 = 3'd3;
  localparam [2:0] ST_WAIT2 = 3'd4;
  localparam [2:0] ST_HELD = 3'd5;
  localparam [2:0] ST_STOP = 3'd6;

  integer                   c;
  integer                   lane;

  reg     [            2:0] state_reg      [0:NCTX-1];
  reg     [         RW-1:0] head_reg       [0:NCTX-1];
  reg     [         RW-1:0] tail_reg       [0:NCTX-1];
  reg     [         RW-1:0] req_idx_reg    [0:NCTX-1];
  reg     [  `BW_OFF_W-1:0] req_off_reg    [0:NCTX-1];
  reg     [  `BW_OFF_W-1:0] first_off_reg  [0:NCTX-1];
  reg     [ `BW_DESC_W-1:0] desc_reg       [0:NCTX-1];
  reg     [ `BW_DESC_W-1:0] desc2_reg      [0:NCTX-1];
  reg     [         RW-1:0] index_reg      [0:NCTX-1];
  reg     [            7:0] seq_reg        [0:NCTX-1];
  reg     [            7:0] next_seq_reg   [0:NCTX-1];
  reg     [         NCTX-1:0] cleared_reg;

  reg                       rd_valid_reg;
  reg     [  `BW_CTX_W-1:0] rd_ctx_reg;
  reg     [  `BW_OFF_W-1:0] rd_off_reg;
  reg     [         RW-1:0] rd_tag_reg;
  reg     [  `BW_CTX_W-1:0] rd_pointer_reg;

  // Response capture, then check, per port
  reg     [            1:0] cap_valid_reg;
  reg     [  `BW_CTX_W-1:0] cap_ctx_reg    [     0:1];
  reg     [         RW-1:0] cap_tag_reg    [     0:1];
  reg     [            1:0] cap_err_reg;
  reg     [ `BW_DESC_W-1:0] cap_data_reg   [     0:1];

  reg     [            1:0] chk_valid_reg;
  reg     [  `BW_CTX_W-1:0] chk_ctx_reg    [     0:1];
  reg     [            1:0] chk_err_reg;
  reg     [            1:0] chk_second_reg;
  reg     [            1:0] chk_mlp_reg;
  reg     [`BW_FAULT_W-1:0] chk_code_reg   [     0:1];

  reg     [            1:0] flt_valid_reg;
  reg     [  `BW_CTX_W-1:0] flt_ctx_reg    [     0:1];
  reg     [`BW_FAULT_W-1:0] flt_code_reg   [     0:1];
  reg     [  `BW_OFF_W-1:0] flt_off_reg    [     0:1];

  // Ring geometry
  function [RW-1:0] ring_next;
    input [RW-1:0] index;
    input [RW-1:0] size;
    reg [RW-1:0] size_eff;
    begin
      size_eff  = (size == {RW{1'b0}}) ? {{(RW - 1) {1'b0}}, 1'b1} : size;
      ring_next = (index + 1'b1 >= size_eff) ? {RW{1'b0}} : index + 1'b1;
    end
  endfunction

  wire [RW-1:0] size_of[0:NCTX-1];
  wire [`BW_OFF_W-1:0] base_of[0:NCTX-1];
  genvar g;
  generate
    for (g = 0; g < NCTX; g = g + 1) begin : g_cfg
      assign size_of[g] = cfg_ring_size[g*RW+:RW];
      assign base_of[g] = {{(OFF_W - PTR_W) {1'b0}}, cfg_ring_base[g*PTR_W+:PTR_W]};
      assign ring_head[g*RW+:RW] = head_reg[g];
      assign desc_valid[g] = (state_reg[g] == ST_HELD);
      assign desc_flat[g*`BW_DESC_W+:`BW_DESC_W] = desc_reg[g];
      assign desc2_flat[g*`BW_DESC_W+:`BW_DESC_W] = desc2_reg[g];
      assign desc_index[g*RW+:RW] = index_reg[g];
      assign desc_seq[g*8+:8] = seq_reg[g];
      assign fetch_seq[g*8+:8] = next_seq_reg[g];
      assign fetch_busy[g] = (state_reg[g] != ST_IDLE) && (state_reg[g] != ST_STOP);
    end
  endgenerate

  // Pick a requesting context, rotating
  reg     [     NCTX-1:0] want;
  reg                     pick_any;
  reg     [`BW_CTX_W-1:0] pick_ctx;
  reg     [   2*NCTX-1:0] want_twice;
  integer                 k;
  always @* begin
    for (c = 0; c < NCTX; c = c + 1) begin
      want[c] = ((state_reg[c] == ST_REQ1) || (state_reg[c] == ST_REQ2)) &&
                      !ctx_clear[c] && !ctx_stop[c];
    end
    want_twice = {want, want};
    pick_any   = |want;
    pick_ctx   = rd_pointer_reg;
    for (k = NCTX - 1; k >= 0; k = k - 1) begin
      if (want_twice[{1'b0, rd_pointer_reg}+k[`BW_CTX_W:0]]) begin
        pick_ctx = rd_pointer_reg + k[`BW_CTX_W-1:0];
      end
    end
  end

  wire rd_load = pick_any && (!rd_valid_reg || m_rd_ready);

  assign m_rd_valid  = rd_valid_reg;
  assign m_rd_ctx    = rd_ctx_reg;
  assign m_rd_offset = rd_off_reg;
  assign m_rd_tag    = {{(`BW_TAG_W-RW){1'b0}}, rd_tag_reg};

  // Check captured descriptors
  wire [`BW_FAULT_W-1:0] check_code   [0:1];
  wire [            1:0] check_second;
  wire [            1:0] check_match;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_lane
      wire [`BW_CTX_W-1:0] lane_ctx = cap_ctx_reg[g];
      wire [          2:0] lane_state = state_reg[lane_ctx];
      assign check_second[g] = (lane_state == ST_WAIT2);
      assign check_match[g]  = ((lane_state == ST_WAIT1) || (lane_state == ST_WAIT2)) &&
                                     (cap_tag_reg[g] == req_idx_reg[lane_ctx]);
      bw_cmd_check u_check (
          .desc       (cap_data_reg[g]),
          .second     (check_second[g]),
          .next_posted(ring_next(head_reg[lane_ctx], size_of[lane_ctx]) != tail_reg[lane_ctx]),
          .first_desc (desc_reg[lane_ctx]),
          .code       (check_code[g])
      );
      assign fault_valid[g]                         = flt_valid_reg[g];
      assign fault_ctx[g*`BW_CTX_W+:`BW_CTX_W]      = flt_ctx_reg[g];
      assign fault_code[g*`BW_FAULT_W+:`BW_FAULT_W] = flt_code_reg[g];
      assign fault_offset[g*`BW_OFF_W+:`BW_OFF_W]   = flt_off_reg[g];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg   <= 1'b0;
      rd_pointer_reg <= {`BW_CTX_W{1'b0}};
      cap_valid_reg  <= 2'b00;
      chk_valid_reg  <= 2'b00;
      flt_valid_reg  <= 2'b00;
      cleared_reg    <= {NCTX{1'b1}};
      for (c = 0; c < NCTX; c = c + 1) begin
        state_reg[c]    <= ST_IDLE;
        head_reg[c]     <= {RW{1'b0}};
        tail_reg[c]     <= {RW{1'b0}};
        req_idx_reg[c]  <= {RW{1'b0}};
        seq_reg[c]      <= 8'd0;
        next_seq_reg[c] <= 8'd0;
      end
    end else begin
      // Issue the picked read
      if (rd_valid_reg && m_rd_ready) begin
        rd_valid_reg <= 1'b0;
      end
      if (rd_load) begin
        rd_valid_reg   <= 1'b1;
        rd_ctx_reg     <= pick_ctx;
        rd_off_reg     <= req_off_reg[pick_ctx];
        rd_tag_reg     <= req_idx_reg[pick_ctx];
        rd_pointer_reg <= pick_ctx + 1'b1;
      end

      // Capture responses
      for (lane = 0; lane < 2; lane = lane + 1) begin
        cap_valid_reg[lane] <= s_rsp_valid[lane];
        cap_ctx_reg[lane]   <= s_rsp_ctx[lane*`BW_CTX_W+:`BW_CTX_W];
        cap_tag_reg[lane]   <= s_rsp_tag[lane*`BW_TAG_W+:RW];
        cap_err_reg[lane]   <= s_rsp_err[lane];
        if (s_rsp_valid[lane]) begin
          cap_data_reg[lane] <= s_rsp_data[lane*`BW_DATA_W+:`BW_DATA_W];
        end
      end

      // Register check results and keep a first descriptor
      for (lane = 0; lane < 2; lane = lane + 1) begin
        chk_valid_reg[lane]  <= cap_valid_reg[lane] && check_match[lane] &&
                                        !ctx_clear[cap_ctx_reg[lane]];
        chk_ctx_reg[lane] <= cap_ctx_reg[lane];
        chk_err_reg[lane] <= cap_err_reg[lane];
        chk_second_reg[lane] <= check_second[lane];
        chk_mlp_reg[lane] <= cap_data_reg[lane][`BW_D_MLP_NEXT];
        chk_code_reg[lane] <= check_code[lane];
        // Keep the chained descriptor, or zero for a layer without one
        if (cap_valid_reg[lane] && check_match[lane] && !check_second[lane]) begin
          desc_reg[cap_ctx_reg[lane]]  <= cap_data_reg[lane];
          desc2_reg[cap_ctx_reg[lane]] <= {`BW_DESC_W{1'b0}};
        end
        if (cap_valid_reg[lane] && check_match[lane] && check_second[lane]) begin
          desc2_reg[cap_ctx_reg[lane]] <= cap_data_reg[lane];
        end
      end

      // Report faults
      for (lane = 0; lane < 2; lane = lane + 1) begin
        flt_valid_reg[lane] <= chk_valid_reg[lane] && !chk_err_reg[lane] &&
                                       (chk_code_reg[lane] != `BW_FAULT_NONE) &&
                                       !ctx_clear[chk_ctx_reg[lane]];
        flt_ctx_reg[lane] <= chk_ctx_reg[lane];
        flt_code_reg[lane] <= chk_code_reg[lane];
        flt_off_reg[lane]   <= (chk_second_reg[lane] &&
                                        (chk_code_reg[lane] == `BW_FAULT_DESC_CHAIN)) ?
                                       first_off_reg[chk_ctx_reg[lane]] :
                                       req_off_reg[chk_ctx_reg[lane]];
      end

      // Advance each context
      // The head stays readable while the context is killed or closed. The first cycle after
      // the clear ends is the reopen, which zeroes the head and starts no fetch.
      cleared_reg <= ctx_clear;
      for (c = 0; c < NCTX; c = c + 1) begin
        if (db_valid && (db_ctx == c[`BW_CTX_W-1:0])) begin
          tail_reg[c] <= db_tail;
        end

        if (ctx_clear[c]) begin
          state_reg[c]    <= ST_IDLE;
          seq_reg[c]      <= 8'd0;
          next_seq_reg[c] <= 8'd0;
          if (!(db_valid && (db_ctx == c[`BW_CTX_W-1:0]))) begin
            tail_reg[c] <= {RW{1'b0}};
          end
        end else if (cleared_reg[c]) begin
          head_reg[c] <= {RW{1'b0}};
        end else if (ctx_stop[c]) begin
          state_reg[c] <= ST_STOP;
        end else begin
          case (state_reg[c])
            ST_IDLE: begin
              if (head_reg[c] != tail_reg[c]) begin
                state_reg[c]     <= ST_REQ1;
                req_idx_reg[c]   <= head_reg[c];
                req_off_reg[c]   <= base_of[c] + {{(OFF_W - RW - 6) {1'b0}}, head_reg[c], 6'd0};
                first_off_reg[c] <= base_of[c] + {{(OFF_W - RW - 6) {1'b0}}, head_reg[c], 6'd0};
              end
            end
            ST_REQ1: begin
              if (rd_load && (pick_ctx == c[`BW_CTX_W-1:0])) begin
                state_reg[c] <= ST_WAIT1;
              end
            end
            ST_REQ2: begin
              if (rd_load && (pick_ctx == c[`BW_CTX_W-1:0])) begin
                state_reg[c] <= ST_WAIT2;
              end
            end
            ST_HELD: begin
              if (release_desc[c]) begin
                state_reg[c] <= ST_IDLE;
              end
            end
            default: begin
            end
          endcase

          // Apply check results
          for (lane = 0; lane < 2; lane = lane + 1) begin
            if (chk_valid_reg[lane] && (chk_ctx_reg[lane] == c[`BW_CTX_W-1:0])) begin
              // A descriptor that faults counts as fetched, so the head moves past it
              if (chk_err_reg[lane] || (chk_code_reg[lane] != `BW_FAULT_NONE)) begin
                state_reg[c] <= ST_STOP;
                head_reg[c]  <= ring_next(req_idx_reg[c], size_of[c]);
              end else if (!chk_second_reg[lane] && chk_mlp_reg[lane]) begin
                state_reg[c] <= ST_REQ2;
                req_idx_reg[c] <= ring_next(req_idx_reg[c], size_of[c]);
                req_off_reg[c] <= base_of[c] + {{(OFF_W - RW - 6) {1'b0}}, ring_next(req_idx_reg[c], size_of[c]), 6'd0};
              end else begin
                state_reg[c]    <= ST_HELD;
                head_reg[c]     <= ring_next(req_idx_reg[c], size_of[c]);
                index_reg[c]    <= head_reg[c];
                seq_reg[c]      <= next_seq_reg[c];
                next_seq_reg[c] <= next_seq_reg[c] + 8'd1;
              end
            end
          end
        end
      end
    end
  end

endmodule
