// BF16 cluster of two by two accumulators
`include "bw_defs.vh"

module bw_comb_cluster (
    input  wire         clk,
    input  wire         rst_n,

    input  wire [31:0]  a_in,
    input  wire         valid_in,
    input  wire         first_in,
    input  wire         last_in,
    input  wire [31:0]  w_in,

    output wire [31:0]  a_out,
    output wire         valid_out,
    output wire         first_out,
    output wire         last_out,
    output wire [31:0]  w_out,

    // Results of (row 0, col 0), (row 0, col 1), (row 1, col 0), (row 1, col 1)
    output wire [127:0] result
);

    localparam [1:0] OP_ADD = 2'd0;

    integer index;

    // Hold the operands of one k for the four phases
    reg [31:0] a_reg;
    reg [31:0] w_reg;
    reg        valid_reg;
    reg        first_reg;
    reg        last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            valid_reg <= 1'b0;
        end else begin
            valid_reg <= valid_in;
        end
        if (valid_in) begin
            a_reg     <= a_in;
            w_reg     <= w_in;
            first_reg <= first_in;
            last_reg  <= last_in;
        end
    end

    assign a_out     = a_reg;
    assign valid_out = valid_reg;
    assign first_out = first_reg;
    assign last_out  = last_reg;
    assign w_out     = w_reg;

    // Step through the four accumulators, one product per cycle
    reg [2:0] phase_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg <= 3'd0;
        end else begin
            phase_reg <= {phase_reg[1:0], valid_reg};
        end
    end

    wire       issue  = |phase_reg | valid_reg;
    wire [1:0] select = valid_reg    ? 2'd0 :
                        phase_reg[0] ? 2'd1 :
                        phase_reg[1] ? 2'd2 : 2'd3;

    wire [15:0] feature    = select[1] ? a_reg[31:16] : a_reg[15:0];
    wire [15:0] multiplier = select[0] ? w_reg[31:16] : w_reg[15:0];

    // Follow each product through the shared adder
    reg [1:0] add_select_reg;
    reg       add_first_reg;
    reg [3:0] done_valid_reg;
    reg [1:0] done_select_reg [0:3];
    reg [3:0] done_last_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            done_valid_reg <= 4'd0;
        end else begin
            done_valid_reg <= {done_valid_reg[2:0], issue};
        end
        add_select_reg     <= select;
        add_first_reg      <= first_reg;
        done_select_reg[0] <= select;
        done_last_reg[0]   <= last_reg;
        for (index = 1; index < 4; index = index + 1) begin
            done_select_reg[index] <= done_select_reg[index-1];
            done_last_reg[index]   <= done_last_reg[index-1];
        end
    end

    // A sum is written at the start of the cycle in which the next term of the same accumulator
    // reads it, so the four phases need no bypass
    reg  [31:0] acc_reg    [0:3];
    reg  [31:0] result_reg [0:3];
    wire [31:0] sum;

    bw_agg_float u_adder (
        .clk        (clk),
        .advance    (1'b1),
        .feature    (feature),
        .multiplier (multiplier),
        .acc_in     (acc_reg[add_select_reg]),
        .start      (add_first_reg),
        .op         (OP_ADD),
        .sum        (sum)
    );

    // Store the sum, and the result on the last term
    always @(posedge clk) begin
        if (done_valid_reg[3]) begin
            acc_reg[done_select_reg[3]] <= sum;
            if (done_last_reg[3]) begin
                result_reg[done_select_reg[3]] <= sum;
            end
        end
    end

    assign result = {result_reg[3], result_reg[2], result_reg[1], result_reg[0]};

endmodule
