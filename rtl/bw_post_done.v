// Post unit write counts and completions
`include "bw_defs.vh"

module bw_post_done (
    input  wire                      clk,
    input  wire                      rst_n,

    input  wire [`BW_NCTX-1:0]       ctx_kill,

    // Bursts issued and acknowledged
    input  wire                      wr_fire,
    input  wire [`BW_CTX_W-1:0]      wr_ctx,
    input  wire                      s_wb0_valid,
    input  wire [`BW_CTX_W-1:0]      s_wb0_ctx,
    input  wire                      s_wb0_err,
    input  wire                      s_wb1_valid,
    input  wire [`BW_CTX_W-1:0]      s_wb1_ctx,
    input  wire                      s_wb1_err,

    // Last group of a layer handed to the write lane
    input  wire                      layer_flushed,
    input  wire [`BW_CTX_W-1:0]      layer_ctx,
    input  wire [`BW_RING_W-1:0]     layer_ring,

    output wire                      m_done_valid,
    output wire [`BW_CTX_W-1:0]      m_done_ctx,
    output wire [`BW_RING_W-1:0]     m_done_ring_idx,

    // Nothing outstanding and no completion pending, per context
    output wire [`BW_NCTX-1:0]       quiet
);

    integer index;

    // Count outstanding bursts and report finished layers
    reg [5:0]             writes_reg    [0:`BW_NCTX-1];
    reg [`BW_NCTX-1:0]    done_wait_reg;
    reg [`BW_NCTX-1:0]    failed_reg;
    reg [`BW_RING_W-1:0]  done_ring_reg [0:`BW_NCTX-1];
    reg                   done_valid_reg;
    reg [`BW_CTX_W-1:0]   done_ctx_reg;
    reg [`BW_RING_W-1:0]  done_ring_out_reg;

    reg [`BW_NCTX-1:0] done_ready;
    reg [`BW_CTX_W-1:0] done_pick;
    reg                 done_any;

    always @* begin
        done_any  = 1'b0;
        done_pick = {`BW_CTX_W{1'b0}};
        for (index = `BW_NCTX - 1; index >= 0; index = index - 1) begin
            done_ready[index] = done_wait_reg[index] && (writes_reg[index] == 6'd0) &&
                                !failed_reg[index] && !ctx_kill[index];
            if (done_ready[index]) begin
                done_any  = 1'b1;
                done_pick = index[`BW_CTX_W-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                writes_reg[index] <= 6'd0;
            end
            done_wait_reg  <= {`BW_NCTX{1'b0}};
            failed_reg     <= {`BW_NCTX{1'b0}};
            done_valid_reg <= 1'b0;
        end else begin
            for (index = 0; index < `BW_NCTX; index = index + 1) begin
                // Hold back the layer of a failed write until the fault kills its context, because
                // the fault reaches bw_host later than the response reaches this count
                if (ctx_kill[index]) begin
                    failed_reg[index] <= 1'b0;
                end else if ((s_wb0_valid && s_wb0_err && (s_wb0_ctx == index[`BW_CTX_W-1:0])) ||
                             (s_wb1_valid && s_wb1_err && (s_wb1_ctx == index[`BW_CTX_W-1:0]))) begin
                    failed_reg[index] <= 1'b1;
                end
                if (ctx_kill[index]) begin
                    writes_reg[index] <= 6'd0;
                end else begin
                    writes_reg[index] <= writes_reg[index]
                                         + {5'd0, wr_fire && (wr_ctx == index[`BW_CTX_W-1:0])}
                                         - {5'd0, s_wb0_valid && (s_wb0_ctx == index[`BW_CTX_W-1:0])}
                                         - {5'd0, s_wb1_valid && (s_wb1_ctx == index[`BW_CTX_W-1:0])};
                end
                if (ctx_kill[index] || (done_any && (done_pick == index[`BW_CTX_W-1:0]))) begin
                    done_wait_reg[index] <= 1'b0;
                end else if (layer_flushed && (layer_ctx == index[`BW_CTX_W-1:0])) begin
                    done_wait_reg[index] <= 1'b1;
                end
            end
            done_valid_reg <= done_any;
        end
        if (layer_flushed) begin
            done_ring_reg[layer_ctx] <= layer_ring;
        end
        done_ctx_reg      <= done_pick;
        done_ring_out_reg <= done_ring_reg[done_pick];
    end

    assign m_done_valid    = rst_n && done_valid_reg;
    assign m_done_ctx      = done_ctx_reg;
    assign m_done_ring_idx = done_ring_out_reg;

    genvar number;

    generate
        for (number = 0; number < `BW_NCTX; number = number + 1) begin : g_quiet
            assign quiet[number] = (writes_reg[number] == 6'd0) && !done_wait_reg[number];
        end
    endgenerate

endmodule
