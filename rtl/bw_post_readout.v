// Readout rows of the post unit
`include "bw_defs.vh"
`include "bw_post_tile.vh"

module bw_post_readout (
    input  wire                               clk,
    input  wire                               rst_n,

    // Fold one beat of outputs into its context's row
    input  wire                               fold_valid,
    input  wire [`BW_CTX_W-1:0]               fold_ctx,
    input  wire [`BW_POST_TILE_W-1:0]         fold_tile,
    input  wire                               fold_init,
    input  wire                               fold_max,
    input  wire                               fold_float,
    input  wire                               fold_sub,
    input  wire [`BW_TILE_OUT*8-1:0]          fold_data,
    output wire                               fold_busy,

    // Read the finished row, a quarter tile per beat
    input  wire                               emit_valid,
    input  wire [`BW_CTX_W-1:0]               emit_ctx,
    input  wire [`BW_POST_TILE_W-1:0]         emit_tile,
    input  wire [1:0]                         emit_quarter,
    input  wire                               emit_mean,
    input  wire                               emit_float,
    input  wire [32:0]                        emit_recip,
    input  wire [31:0]                        emit_frecip,
    output wire                               emit_out_valid,
    output wire [`BW_TILE_OUT*8-1:0]          emit_out_data
);

    localparam LANES     = `BW_TILE_OUT;
    localparam ROW_BITS  = LANES * `BW_ACC_W;
    localparam QUARTER   = LANES / 4;
    localparam TILE_W    = `BW_POST_TILE_W;
    localparam ADDR_W    = `BW_CTX_W + TILE_W;
    localparam HALF      = LANES / 2;
    localparam HALF_BITS = HALF * `BW_ACC_W;
    localparam FLOAT_LAT = 3;

    integer lane;
    genvar  part;

    // One row of BW_TILE_OUT values per context and tile
    wire                row_re;
    wire [ADDR_W-1:0]   row_raddr;
    wire [ROW_BITS-1:0] row_rdata;
    reg                 write_valid_reg;
    reg  [ADDR_W-1:0]   write_addr_reg;
    reg  [ROW_BITS-1:0] write_data_reg;

    bw_ram_1r1w #(
        .WIDTH (ROW_BITS),
        .DEPTH (`BW_NCTX << TILE_W)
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
    reg  [FLOAT_LAT:0]    float_valid_reg;
    reg  [ADDR_W-1:0]     float_addr_reg  [0:FLOAT_LAT];
    reg                   merge_valid_reg;
    reg  [ADDR_W-1:0]     merge_addr_reg;
    reg                   merge_init_reg;
    reg                   merge_max_reg;
    reg  [LANES*8-1:0]    merge_data_reg;
    reg                   last_valid_reg;
    reg  [ROW_BITS-1:0]   last_data_reg;
    // One copy of the selects per lane keeps their fan-out off the loop
    (* keep *) reg [LANES-1:0] take_write_reg;
    (* keep *) reg [LANES-1:0] take_last_reg;
    (* keep *) reg [LANES-1:0] take_ram_reg;

    // Compare the next merge address with the next two writes one cycle ahead
    // The compare then selects the whole row from a register, which keeps it off the
    // read-modify-write loop through the saturating adds.
    wire [ADDR_W-1:0]     fold_addr       = {fold_ctx, fold_tile};
    wire                  write_valid_next = merge_valid_reg || float_valid_reg[FLOAT_LAT];
    wire [ADDR_W-1:0]     write_addr_next = float_valid_reg[FLOAT_LAT] ? float_addr_reg[FLOAT_LAT] : merge_addr_reg;
    wire                  hit_write_next  = write_valid_next && (write_addr_next == fold_addr);
    wire                  hit_last_next   = write_valid_reg && (write_addr_reg == fold_addr);

    always @(posedge clk) begin
        if (!rst_n) begin
            merge_valid_reg <= 1'b0;
            write_valid_reg <= 1'b0;
            last_valid_reg  <= 1'b0;
        end else begin
            merge_valid_reg <= fold_valid && !emit_valid && !fold_float;
            write_valid_reg <= merge_valid_reg || float_valid_reg[FLOAT_LAT];
            last_valid_reg  <= write_valid_reg;
        end
        merge_addr_reg <= fold_addr;
        take_write_reg <= {LANES{hit_write_next}};
        take_last_reg  <= {LANES{!hit_write_next && hit_last_next}};
        take_ram_reg   <= {LANES{!hit_write_next && !hit_last_next}};
        merge_init_reg <= fold_init;
        merge_max_reg  <= fold_max;
        merge_data_reg <= fold_data;
        last_data_reg  <= write_data_reg;
    end

    // Take the newest copy of the row, since the two folds before may not be in the RAM yet
    reg  [ROW_BITS-1:0] current;

    always @* begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            current[`BW_ACC_W*lane +: `BW_ACC_W] =
                ({`BW_ACC_W{take_write_reg[lane]}} & write_data_reg[`BW_ACC_W*lane +: `BW_ACC_W]) |
                ({`BW_ACC_W{take_last_reg[lane]}} & last_data_reg[`BW_ACC_W*lane +: `BW_ACC_W]) |
                ({`BW_ACC_W{take_ram_reg[lane]}} & row_rdata[`BW_ACC_W*lane +: `BW_ACC_W]);
        end
    end

    reg [ROW_BITS-1:0] merged;
    reg [7:0]          byte_value;
    reg                byte_negative;
    reg [31:0]         value;
    reg [31:0]         old;
    reg [8:0]          low_sum;
    reg [23:0]         upper_up;
    reg [23:0]         upper_down;
    reg                upper_top;
    reg                upper_bottom;
    reg                low_below;
    reg                value_above;
    reg [31:0]         sum;

    // Combine in vertex order: saturating sum, or maximum
    // The byte meets only the low eight bits, and the upper 24 bits step by one at most, so
    // the step, the saturation and the compare are formed beside the low add instead of
    // behind a 33-bit carry. This stage closes the fold loop through write_data_reg.
    always @* begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
            byte_value    = merge_data_reg[8*lane +: 8];
            byte_negative = byte_value[7];
            value         = {{24{byte_negative}}, byte_value};
            old           = current[`BW_ACC_W*lane +: `BW_ACC_W];

            // Add the low byte and step the upper bits
            low_sum      = {1'b0, old[7:0]} + {1'b0, byte_value};
            upper_up     = old[31:8] + 24'd1;
            upper_down   = old[31:8] - 24'd1;
            upper_top    = old[31:8] == 24'h7F_FFFF;
            upper_bottom = old[31:8] == 24'h80_0000;
            if (low_sum[8] && !byte_negative) begin
                sum = upper_top ? 32'h7FFF_FFFF : {upper_up, low_sum[7:0]};
            end else if (!low_sum[8] && byte_negative) begin
                sum = upper_bottom ? 32'h8000_0000 : {upper_down, low_sum[7:0]};
            end else begin
                sum = {old[31:8], low_sum[7:0]};
            end

            // Compare the byte with the running value
            low_below = old[7:0] < byte_value;
            if (byte_negative) begin
                value_above = old[31] && (!(&old[31:8]) || low_below);
            end else begin
                value_above = old[31] || (!(|old[31:8]) && low_below);
            end

            if (merge_init_reg) begin
                merged[`BW_ACC_W*lane +: `BW_ACC_W] = value;
            end else if (merge_max_reg) begin
                merged[`BW_ACC_W*lane +: `BW_ACC_W] = value_above ? value : old;
            end else begin
                merged[`BW_ACC_W*lane +: `BW_ACC_W] = sum;
            end
        end
    end

    // Fold BF16 outputs as binary32 into half a row; the adder needs three cycles, so one fold runs at a time
    reg  [FLOAT_LAT:0]    float_init_reg;
    reg  [FLOAT_LAT:0]    float_max_reg;
    reg  [FLOAT_LAT:0]    float_sub_reg;
    reg  [HALF*16-1:0]    float_data_reg;
    reg  [HALF_BITS-1:0]  float_value_reg [1:FLOAT_LAT];
    reg  [HALF_BITS-1:0]  float_keep_reg  [1:FLOAT_LAT];
    reg  [HALF_BITS-1:0]  float_larger_reg [1:FLOAT_LAT];
    wire [HALF_BITS-1:0]  float_sum;
    wire [HALF_BITS-1:0]  float_old   = float_sub_reg[0] ? row_rdata[HALF_BITS +: HALF_BITS] : row_rdata[0 +: HALF_BITS];
    wire [HALF_BITS-1:0]  float_other = float_sub_reg[0] ? row_rdata[0 +: HALF_BITS] : row_rdata[HALF_BITS +: HALF_BITS];
    reg  [HALF_BITS-1:0]  float_new;
    reg  [HALF_BITS-1:0]  float_larger;

    integer stage;

    always @(posedge clk) begin
        if (!rst_n) begin
            float_valid_reg <= {(FLOAT_LAT+1){1'b0}};
        end else begin
            float_valid_reg <= {float_valid_reg[FLOAT_LAT-1:0], fold_valid && fold_float && !emit_valid};
        end
        float_addr_reg[0] <= {fold_ctx, fold_tile};
        float_init_reg    <= {float_init_reg[FLOAT_LAT-1:0], fold_init};
        float_max_reg     <= {float_max_reg[FLOAT_LAT-1:0], fold_max};
        float_sub_reg     <= {float_sub_reg[FLOAT_LAT-1:0], fold_sub};
        float_data_reg    <= fold_data;
        float_value_reg[1]  <= float_new;
        float_keep_reg[1]   <= float_other;
        float_larger_reg[1] <= float_larger;
        for (stage = 1; stage <= FLOAT_LAT; stage = stage + 1) begin
            float_addr_reg[stage] <= float_addr_reg[stage-1];
        end
        for (stage = 2; stage <= FLOAT_LAT; stage = stage + 1) begin
            float_value_reg[stage]  <= float_value_reg[stage-1];
            float_keep_reg[stage]   <= float_keep_reg[stage-1];
            float_larger_reg[stage] <= float_larger_reg[stage-1];
        end
    end

    // Widen to binary32 and keep the larger value, NaN first and -0 below +0
    reg [31:0] old_value;
    reg [31:0] new_value;
    reg        old_nan;
    reg        new_nan;
    reg        new_above;

    always @* begin
        for (lane = 0; lane < HALF; lane = lane + 1) begin
            old_value = float_old[`BW_ACC_W*lane +: `BW_ACC_W];
            new_value = {float_data_reg[16*lane +: 16], 16'd0};
            old_nan   = (old_value[30:23] == 8'hFF) && (old_value[22:0] != 23'd0);
            new_nan   = (new_value[30:23] == 8'hFF) && (new_value[22:0] != 23'd0);
            if (old_value[31] != new_value[31]) begin
                new_above = !new_value[31];
            end else if (new_value[31]) begin
                new_above = new_value[30:0] < old_value[30:0];
            end else begin
                new_above = new_value[30:0] > old_value[30:0];
            end
            float_new[`BW_ACC_W*lane +: `BW_ACC_W] = new_value;
            if (old_nan || new_nan) begin
                float_larger[`BW_ACC_W*lane +: `BW_ACC_W] = 32'h7FC0_0000;
            end else begin
                float_larger[`BW_ACC_W*lane +: `BW_ACC_W] = new_above ? new_value : old_value;
            end
        end
    end

    genvar adder;

    generate
        for (adder = 0; adder < HALF; adder = adder + 1) begin : g_fadd
            bw_post_fadd u_add (
                .clk (clk),
                .a   (float_old[`BW_ACC_W*adder +: `BW_ACC_W]),
                .b   (float_new[`BW_ACC_W*adder +: `BW_ACC_W]),
                .sum (float_sum[`BW_ACC_W*adder +: `BW_ACC_W])
            );
        end
    endgenerate

    wire [HALF_BITS-1:0] float_result = float_init_reg[FLOAT_LAT] ? float_value_reg[FLOAT_LAT] :
                                        float_max_reg[FLOAT_LAT] ? float_larger_reg[FLOAT_LAT] : float_sum;
    wire [ROW_BITS-1:0]  float_row    = float_sub_reg[FLOAT_LAT] ? {float_result, float_keep_reg[FLOAT_LAT]} :
                                                                   {float_keep_reg[FLOAT_LAT], float_result};

    always @(posedge clk) begin
        write_addr_reg <= float_valid_reg[FLOAT_LAT] ? float_addr_reg[FLOAT_LAT] : merge_addr_reg;
        write_data_reg <= float_valid_reg[FLOAT_LAT] ? float_row : merged;
    end

    assign fold_busy = merge_valid_reg || write_valid_reg || last_valid_reg || (float_valid_reg != {(FLOAT_LAT+1){1'b0}});

    // Emit a quarter row, scaled by 1/n under MEAN
    reg                  pick_valid_reg;
    reg                  pick_mean_reg;
    reg                  pick_float_reg;
    reg [31:0]           pick_frecip_reg;
    reg [1:0]            pick_quarter_reg;
    reg [32:0]           pick_recip_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            pick_valid_reg <= 1'b0;
        end else begin
            pick_valid_reg <= emit_valid;
        end
        pick_mean_reg    <= emit_mean;
        pick_float_reg   <= emit_float;
        pick_frecip_reg  <= emit_frecip;
        pick_quarter_reg <= emit_quarter;
        pick_recip_reg   <= emit_recip;
    end

    // Register the selected quarter before the MEAN products
    reg [QUARTER*`BW_ACC_W-1:0] quarter_reg;
    reg [31:0]           scale_frecip_reg;
    reg [32:0]           scale_recip_reg;

    always @(posedge clk) begin
        quarter_reg     <= row_rdata[QUARTER*`BW_ACC_W*pick_quarter_reg +: QUARTER*`BW_ACC_W];
        scale_frecip_reg <= pick_frecip_reg;
        scale_recip_reg  <= pick_recip_reg;
    end

    reg [4:0] stage_valid_reg;
    reg [3:0] stage_mean_reg;
    reg [3:0] stage_float_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            stage_valid_reg <= 5'd0;
        end else begin
            stage_valid_reg <= {stage_valid_reg[3:0], pick_valid_reg};
        end
        stage_mean_reg  <= {stage_mean_reg[2:0], pick_mean_reg};
        stage_float_reg <= {stage_float_reg[2:0], pick_float_reg};
    end

    generate
        for (part = 0; part < QUARTER; part = part + 1) begin : g_mean
            wire [31:0] total = quarter_reg[`BW_ACC_W*part +: `BW_ACC_W];

            reg signed [32:0] hh_reg;
            reg signed [32:0] hl_reg;
            reg        [32:0] lh_reg;
            reg        [31:0] ll_reg;
            reg        [31:0] plain1_reg;

            always @(posedge clk) begin
                hh_reg     <= $signed(total[31:16]) * $signed({1'b0, scale_recip_reg[32:16]});
                hl_reg     <= $signed(total[31:16]) * $signed({1'b0, scale_recip_reg[15:0]});
                lh_reg     <= total[15:0] * scale_recip_reg[32:16];
                ll_reg     <= total[15:0] * scale_recip_reg[15:0];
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

            // Scale a binary32 sum by fp32(1/n)
            wire [31:0] float_mean;

            bw_comb_fmul u_scale (
                .clk     (clk),
                .a       (total),
                .b       (scale_frecip_reg),
                .product (float_mean)
            );

            reg [31:0] out_reg;

            always @(posedge clk) begin
                if (!stage_mean_reg[3]) begin
                    out_reg <= plain3_reg;
                end else if (stage_float_reg[3]) begin
                    out_reg <= float_mean;
                end else begin
                    out_reg <= rounded[63:32];
                end
            end

            assign emit_out_data[`BW_ACC_W*part +: `BW_ACC_W] = out_reg;
        end
    endgenerate

    assign emit_out_valid = stage_valid_reg[4];

endmodule
