// BF16 cluster of two by two processing elements
`include "bw_defs.vh"

module bw_comb_cluster (
    input  wire                    clk,
    input  wire                    rst_n,

    // Flags of element (0, 0) in the cycle it holds the low byte of a k
    input  wire                    float_mode,
    input  wire                    valid_in,
    input  wire                    first_in,
    input  wire                    last_in,

    // Held operands: activations of rows 0 and 1, weights of columns 0 and 1
    input  wire [15:0]             act_top,
    input  wire [15:0]             act_bottom,
    input  wire [15:0]             weight_left,
    input  wire [15:0]             weight_right,

    // Accumulators of (0, 0), (0, 1), (1, 0), (1, 1)
    input  wire [4*`BW_ACC_W-1:0]  acc,

    output wire [`BW_ACC_W-1:0]    sum,
    output wire [3:0]              write,
    output wire                    write_last
);

    localparam [1:0]  OP_ADD    = 2'd0;
    localparam [31:0] NEG_ZERO  = 32'h8000_0000;

    integer index;

    // Count the cycles after the low byte reaches element (0, 0)
    wire       start = float_mode && valid_in;
    reg  [3:0] phase_reg;
    reg        first_reg;
    reg        last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg <= 4'd0;
        end else begin
            phase_reg <= {phase_reg[2:0], start};
        end
        if (start) begin
            first_reg <= first_in;
            last_reg  <= last_in;
        end
    end

    // Select the operands of the four terms a cycle ahead, in the order (0, 0), (0, 1), (1, 0), (1, 1)
    reg       top_reg;
    reg       bottom_reg;
    reg       left_reg;
    reg       right_reg;
    reg [3:0] term_reg;
    reg       term_first_reg;
    reg       term_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            top_reg    <= 1'b0;
            bottom_reg <= 1'b0;
            left_reg   <= 1'b0;
            right_reg  <= 1'b0;
            term_reg   <= 4'd0;
        end else begin
            top_reg    <= phase_reg[0] || phase_reg[1];
            bottom_reg <= phase_reg[2] || phase_reg[3];
            left_reg   <= phase_reg[0] || phase_reg[2];
            right_reg  <= phase_reg[1] || phase_reg[3];
            term_reg   <= phase_reg;
        end
        term_first_reg <= first_reg;
        term_last_reg  <= last_reg;
    end

    // Register the selected operands, so the adder's product stage starts from registers
    reg [15:0] feature_reg;
    reg [15:0] multiplier_reg;
    reg [3:0]  enter_term_reg;
    reg        enter_first_reg;
    reg        enter_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            enter_term_reg <= 4'd0;
        end else begin
            enter_term_reg <= term_reg;
        end
        feature_reg     <= (act_top & {16{top_reg}}) | (act_bottom & {16{bottom_reg}});
        multiplier_reg  <= (weight_left & {16{left_reg}}) | (weight_right & {16{right_reg}});
        enter_first_reg <= term_first_reg;
        enter_last_reg  <= term_last_reg;
    end

    // Follow each term through the adder to its write, four cycles after it enters
    reg [3:0] done_term_reg [0:3];
    reg [3:0] done_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            for (index = 0; index < 4; index = index + 1) begin
                done_term_reg[index] <= 4'd0;
            end
        end else begin
            done_term_reg[0] <= enter_term_reg;
            for (index = 1; index < 4; index = index + 1) begin
                done_term_reg[index] <= done_term_reg[index-1];
            end
        end
        done_last_reg <= {done_last_reg[2:0], enter_last_reg};
    end

    // Register the accumulator of the entering term, taking the sum written in this cycle when it is the same one.
    // The first term adds to -0, which returns the product unchanged, including a product of -0.
    reg  [`BW_ACC_W-1:0] acc_in_reg;
    wire [`BW_ACC_W-1:0] sum_out;
    wire                 bypass = |(done_term_reg[3] & enter_term_reg);
    reg  [`BW_ACC_W-1:0] acc_pick;

    always @* begin
        acc_pick = {`BW_ACC_W{1'b0}};
        for (index = 0; index < 4; index = index + 1) begin
            acc_pick = acc_pick | (acc[`BW_ACC_W*index +: `BW_ACC_W] & {`BW_ACC_W{enter_term_reg[index]}});
        end
    end

    always @(posedge clk) begin
        if (enter_first_reg) begin
            acc_in_reg <= NEG_ZERO;
        end else if (bypass) begin
            acc_in_reg <= sum_out;
        end else begin
            acc_in_reg <= acc_pick;
        end
    end

    bw_agg_float u_adder (
        .clk        (clk),
        .advance    (1'b1),
        .feature    (feature_reg),
        .multiplier (multiplier_reg),
        .acc_in     (acc_in_reg),
        .start      (1'b0),
        .op         (OP_ADD),
        .sum        (sum_out)
    );

    assign sum   = sum_out;
    assign write = done_term_reg[3];
    assign write_last = done_last_reg[3];

endmodule
