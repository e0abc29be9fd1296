// Hidden-row queue of the post unit
`include "bw_defs.vh"
`include "bw_post_tile.vh"

module bw_post_hidden #(
    parameter DEPTH = 8
) (
    input  wire                                   clk,
    input  wire                                   rst_n,

    input  wire [`BW_NCTX-1:0]                    ctx_kill,

    // Hidden beats in the lanes, and one leaving them
    input  wire [2:0]                             in_lanes,
    output wire                                   room,
    input  wire                                   push,
    input  wire                                   push_half,
    input  wire [`BW_CTX_W-1:0]                   push_ctx,
    input  wire [`BW_VOFF_W-1:0]                  push_vertex,
    input  wire [`BW_VOFF_W-1:0]                  push_first,
    input  wire [`BW_POST_MASK_W-1:0]             push_mask,
    input  wire                                   push_last,
    input  wire                                   push_float,
    input  wire [`BW_TILE_OUT*8-1:0]              push_bytes,

    // Hidden rows to bw_pipe
    output wire                                   m_hw_valid,
    input  wire                                   m_hw_ready,
    output wire                                   m_hw_half,
    output wire [`BW_CTX_W-1:0]                   m_hw_ctx,
    output wire [`BW_VOFF_W-1:0]                  m_hw_vertex,
    output wire [`BW_VOFF_W-1:0]                  m_hw_first,
    output wire [`BW_POST_MASK_W-1:0]             m_hw_mask,
    output wire [`BW_TILE_OUT*`BW_ACC_W-1:0]      m_hw_data,
    output wire                                   m_hdone_valid,
    output wire                                   m_hdone_half,

    output wire [`BW_NCTX-1:0]                    held
);

    localparam LANES  = `BW_TILE_OUT;
    localparam FLANES = `BW_TILE_OUT / 2;
    localparam WIDTH  = 1 + `BW_CTX_W + 2 * `BW_VOFF_W + `BW_POST_MASK_W + 1 + 1 + LANES * 8;

    integer index;
    genvar  lane;

    // Leave room for every hidden beat already in the lanes
    wire [$clog2(DEPTH+1)-1:0] level;

    assign room = ({1'b0, level} + {2'd0, in_lanes}) < DEPTH;

    // Withdraw an offer of a killed context one cycle after the kill, as every stream may
    reg [`BW_NCTX-1:0] kill_seen_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            kill_seen_reg <= {`BW_NCTX{1'b0}};
        end else begin
            kill_seen_reg <= ctx_kill;
        end
    end

    wire                  head_valid;
    wire                  head_half;
    wire [`BW_CTX_W-1:0]  head_ctx;
    wire                  head_last;
    wire                  head_float;
    wire [LANES*8-1:0]    head_bytes;
    wire                  drop = kill_seen_reg[head_ctx];
    wire                  pop  = head_valid && (m_hw_ready || drop);

    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH)
    ) u_queue (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (push),
        .s_ready (),
        .s_data  ({push_half, push_ctx, push_vertex, push_first, push_mask, push_last, push_float, push_bytes}),
        .m_valid (head_valid),
        .m_ready (pop),
        .m_data  ({head_half, head_ctx, m_hw_vertex, m_hw_first, m_hw_mask, head_last, head_float, head_bytes}),
        .level   (level)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Widen INT8 values by sign and BF16 values to binary32
    generate
        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_widen
            wire [7:0]  byte_value  = head_bytes[8*lane +: 8];
            // Both halves of a BF16 beat carry the same values; the mask keeps one
            wire [15:0] float_value = head_bytes[16*(lane % FLANES) +: 16];

            assign m_hw_data[`BW_ACC_W*lane +: `BW_ACC_W] = head_float ? {float_value, 16'd0} :
                                                             {{24{byte_value[7]}}, byte_value};
        end
    endgenerate

    assign m_hw_valid = head_valid && !drop;
    assign m_hw_half  = head_half;
    assign m_hw_ctx   = head_ctx;

    // Report the interval's half once its last hidden row is taken
    reg hdone_valid_reg;
    reg hdone_half_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            hdone_valid_reg <= 1'b0;
        end else begin
            hdone_valid_reg <= m_hw_valid && m_hw_ready && head_last;
        end
        hdone_half_reg <= head_half;
    end

    assign m_hdone_valid = rst_n && hdone_valid_reg;
    assign m_hdone_half  = hdone_half_reg;

    // Count queued rows per context
    reg [3:0] count_reg [0:`BW_NCTX-1];

    always @(posedge clk) begin
        if (!rst_n) begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                count_reg[index] <= 4'd0;
            end
        end else begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                count_reg[index] <= count_reg[index]
                                    + {3'd0, push && (push_ctx == index[`BW_CTX_W-1:0])}
                                    - {3'd0, pop && (head_ctx == index[`BW_CTX_W-1:0])};
            end
        end
    end

    genvar number;

    generate
        for (number = 0; number < `BW_NCTX; number = number + 1) begin : g_held
            assign held[number] = count_reg[number] != 4'd0;
        end
    endgenerate

endmodule
