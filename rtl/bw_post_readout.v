// Readout rows of the post unit
`include "bw_defs.vh"

module bw_post_readout (
    input  wire                               clk,
    input  wire                               rst_n,

    // Fold one beat of outputs into its context's row
    input  wire                               fold_valid,
    input  wire [`BW_CTX_W-1:0]               fold_ctx,
    input  wire [3:0]                         fold_tile,
    input  wire                               fold_init,
    input  wire                               fold_max,
    input  wire [`BW_TILE_OUT*8-1:0]          fold_data,
    output wire                               fold_busy,

    // Read the finished row, 16 values per beat
    input  wire                               emit_valid,
    input  wire [`BW_CTX_W-1:0]               emit_ctx,
    input  wire [3:0]                         emit_tile,
    input  wire [1:0]                         emit_quarter,
    input  wire                               emit_mean,
    input  wire [32:0]                        emit_recip,
    output wire                               emit_out_valid,
    output wire [`BW_DATA_W-1:0]              emit_out_data
);

    localparam LANES     = `BW_TILE_OUT;
    localparam ROW_BITS  = LANES * `BW_ACC_W;
    localparam QUARTER   = 16;

    integer lane;
    genvar  part;

    // One row of 64 values per context and tile
    wire                row_re;
    wire [6:0]          row_raddr;
    wire [ROW_BITS-1:0] row_rdata;
    reg                 write_valid_reg;
    reg  [6:0]          write_addr_reg;
    reg  [ROW_BITS-1:0] write_data_reg;

    bw_ram_1r1w #(
        .WIDTH (ROW_BITS),
        .DEPTH (`BW_NCTX * 16)
    ) u_rows (
        .clk   (clk),
        .re    (row_re),
        .raddr (row_raddr),
        .rdata (row_rdata),
        .we    (write_valid_reg),
        .waddr (write_addr_reg),
        .wdata (write_data_reg)
    );

    assign row_re    = fold_valid || emit_valid;
    assign row_raddr = emit_valid ? {emit_ctx, emit_tile} : {fold_ctx, fold_tile};

    // Read stage of the fold
    reg                   merge_valid_reg;
    reg  [6:0]            merge_addr_reg;
    reg                   merge_init_reg;
    reg                   merge_max_reg;
    reg  [LANES*8-1:0]    merge_data_reg;
    reg                   last_valid_reg;
    reg  [6:0]            last_addr_reg;
    reg  [ROW_BITS-1:0]   last_data_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            merge_valid_reg <= 1'b0;
            write_valid_reg <= 1'b0;
            last_valid_reg  <= 1'b0;
        end else begin
            merge_valid_reg <= fold_valid && !emit_valid;
            write_valid_reg <= merge_valid_reg;
            last_valid_reg  <= write_valid_reg;
        end
        merge_addr_reg <= {fold_ctx, fold_tile};
        merge_init_reg <= fold_init;
        merge_max_reg  <= fold_max;
        merge_data_reg <= fold_data;
        last_addr_reg  <= write_addr_reg;
        last_data_reg  <= write_data_reg;
    end

    // Take the newest copy of the row, since the two folds before may not be in the RAM yet
    wire [ROW_BITS-1:0] current = (write_valid_reg && (write_addr_reg == merge_addr_reg)) ? write_data_reg :
                                  (last_valid_reg && (last_addr_reg == merge_addr_reg)) ? last_data_reg :
                                  row_rdata;

    reg [ROW_BITS-1:0] merged;
    reg [32:0]         sum;
    reg [31:0]         value;
    reg [31:0]         old;

    // Combine in vertex order: saturating sum, or maximum
    always @* begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            value = {{24{merge_data_reg[8*lane+7]}}, merge_data_reg[8*lane +: 8]};
            old   = current[`BW_ACC_W*lane +: `BW_ACC_W];
            sum   = {old[31], old} + {value[31], value};
            if (merge_init_reg) begin
                merged[`BW_ACC_W*lane +: `BW_ACC_W] = value;
            end else if (merge_max_reg) begin
                merged[`BW_ACC_W*lane +: `BW_ACC_W] = ($signed(value) > $signed(old)) ? value : old;
            end else if (sum[32] != sum[31]) begin
                merged[`BW_ACC_W*lane +: `BW_ACC_W] = sum[32] ? 32'h8000_0000 : 32'h7FFF_FFFF;
            end else begin
                merged[`BW_ACC_W*lane +: `BW_ACC_W] = sum[31:0];
            end
        end
    end

    always @(posedge clk) begin
        write_addr_reg <= merge_addr_reg;
        write_data_reg <= merged;
    end

    assign fold_busy = merge_valid_reg || write_valid_reg || last_valid_reg;

    // Emit a quarter row, scaled by 1/n under MEAN
    reg                  pick_valid_reg;
    reg                  pick_mean_reg;
    reg [1:0]            pick_quarter_reg;
    reg [32:0]           pick_recip_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            pick_valid_reg <= 1'b0;
        end else begin
            pick_valid_reg <= emit_valid;
        end
        pick_mean_reg    <= emit_mean;
        pick_quarter_reg <= emit_quarter;
        pick_recip_reg   <= emit_recip;
    end

    wire [`BW_DATA_W-1:0] quarter_data = row_rdata[`BW_DATA_W*pick_quarter_reg +: `BW_DATA_W];

    reg [3:0] stage_valid_reg;
    reg [2:0] stage_mean_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            stage_valid_reg <= 4'd0;
        end else begin
            stage_valid_reg <= {stage_valid_reg[2:0], pick_valid_reg};
        end
        stage_mean_reg <= {stage_mean_reg[1:0], pick_mean_reg};
    end

    generate
        for (part = 0; part < QUARTER; part = part + 1) begin : g_mean
            wire [31:0] total = quarter_data[`BW_ACC_W*part +: `BW_ACC_W];

            reg signed [32:0] hh_reg;
            reg signed [32:0] hl_reg;
            reg        [32:0] lh_reg;
            reg        [31:0] ll_reg;
            reg        [31:0] plain1_reg;

            always @(posedge clk) begin
                hh_reg     <= $signed(total[31:16]) * $signed({1'b0, pick_recip_reg[32:16]});
                hl_reg     <= $signed(total[31:16]) * $signed({1'b0, pick_recip_reg[15:0]});
                lh_reg     <= total[15:0] * pick_recip_reg[32:16];
                ll_reg     <= total[15:0] * pick_recip_reg[15:0];
                plain1_reg <= total;
            end

            reg signed [64:0] outer_reg;
            reg signed [34:0] middle_reg;
            reg        [31:0] plain2_reg;

            always @(posedge clk) begin
                outer_reg  <= $signed({hh_reg, ll_reg});
                middle_reg <= $signed({{2{hl_reg[32]}}, hl_reg}) + $signed({2'b00, lh_reg});
                plain2_reg <= plain1_reg;
            end

            reg signed [64:0] product_reg;
            reg        [31:0] plain3_reg;

            always @(posedge clk) begin
                product_reg <= outer_reg + ($signed({{14{middle_reg[34]}}, middle_reg}) <<< 16);
                plain3_reg  <= plain2_reg;
            end

            // Round away from zero by 32 bits; the low half of the sum is shifted out
            /* verilator lint_off UNUSEDSIGNAL */
            wire signed [64:0] rounded = product_reg + 65'sh8000_0000 - {64'd0, product_reg[64]};
            /* verilator lint_on UNUSEDSIGNAL */

            reg [31:0] out_reg;

            always @(posedge clk) begin
                out_reg <= stage_mean_reg[2] ? rounded[63:32] : plain3_reg;
            end

            assign emit_out_data[`BW_ACC_W*part +: `BW_ACC_W] = out_reg;
        end
    endgenerate

    assign emit_out_valid = stage_valid_reg[3];

endmodule
