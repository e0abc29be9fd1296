// Combination job planner
`include "bw_defs.vh"
`include "bw_comb_job.vh"

module bw_comb_plan (
    input  wire                         clk,
    input  wire                         rst_n,

    // Interval table entry under the planner
    input  wire [1:0]                   iv_in_ptr,
    output wire                         plan_entry,
    input  wire [`BW_WUI_W-1:0]         entry_info,
    input  wire [511:0]                 entry_desc,
    input  wire                         entry_pass2,
    input  wire [`BW_FLEN_W-1:0]        entry_vertices,
    input  wire                         entry_killed,

    // Planner state, weight tags and the side's loader
    output wire [2:0]                   plan_state,
    output wire [`BW_CTX_W-1:0]         plan_ctx,
    output wire [7:0]                   plan_seq,
    output wire [3:0]                   plan_pass,
    output wire                         plan_pass2,
    output wire                         plan_half,
    output wire                         plan_holds,
    output wire                         plan_killed,
    output wire [`BW_OFF_W-1:0]         plan_w,
    output wire [`BW_OFF_W-1:0]         plan_bias,
    output wire [`BW_FLEN_W-1:0]        plan_flen_in,
    output wire [`BW_FLEN_W-1:0]        plan_flen_out,
    output wire [11:0]                  plan_row_bytes,
    output wire [4:0]                   plan_tile_first,
    output wire [4:0]                   plan_tiles,
    output wire                         plan_first,
    input  wire                         plan_go,
    input  wire [1:0]                   tag_hit,
    input  wire                         miss_half,
    input  wire                         rechoose,
    input  wire                         tag_follow,
    input  wire                         fetch_start,
    input  wire                         fetch_done,
    input  wire                         fetch_cancel,
    output wire                         claim_valid,
    output wire                         claim_half,

    // Jobs for the array sequencer
    output wire                         job_push,
    output wire                         job_valid,
    input  wire                         job_pop,
    output wire [`BW_CJOB_W-1:0]        job_head
);

    reg  [1:0]  plan_ptr_reg;
    reg  [2:0]  plan_state_reg;
    reg  [`BW_COMB_GROUP_W-1:0] plan_group_reg;
    reg  [3:0]  plan_pass_reg;
    reg         plan_half_reg;
    reg         plan_holds_reg;

    // Only the fields of the layer are taken from the info and the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`BW_WUI_W-1:0]  plan_info     = entry_info;
    wire [511:0]          plan_desc     = entry_desc;
    wire                  plan_bf16     = plan_desc[`BW_D_FMT];

    assign plan_entry    = plan_ptr_reg[0];
    assign plan_ctx      = plan_info[`BW_WUI_CTX];
    assign plan_seq      = plan_info[`BW_WUI_LAYER_SEQ];
    assign plan_pass2    = entry_pass2;
    assign plan_flen_in  = plan_desc[`BW_D_FLEN_IN];
    assign plan_flen_out = plan_desc[`BW_D_FLEN_OUT];
    assign plan_w        = {{(`BW_OFF_W - `BW_PTR_W) {1'b0}}, plan_desc[`BW_D_W]};
    assign plan_bias     = {{(`BW_OFF_W - `BW_PTR_W) {1'b0}}, plan_desc[`BW_D_BIAS]};

    // Plan in words of 64 bytes, so a BF16 tile of 64 columns is two words per k
    assign plan_row_bytes = plan_bf16 ? {plan_flen_out, 1'b0} : {1'b0, plan_flen_out};
    wire [11:0]           plan_bytes_less = plan_row_bytes - 1'b1;
    wire [5:0]            plan_tiles_all = plan_bytes_less[11:6] + 6'd1;
    wire [5:0]            plan_per_pass = (plan_flen_in <= 11'd256) ? 6'd16 :
                                          (plan_flen_in <= 11'd512) ? 6'd8 : 6'd4;
    wire                  plan_fits     = (plan_tiles_all <= plan_per_pass);
    wire [3:0]            plan_last_pass = (plan_per_pass == 6'd16) ? {2'd0, plan_bytes_less[11:10]} :
                                           (plan_per_pass == 6'd8)  ? {1'd0, plan_bytes_less[11:9]} :
                                                                      {1'd0, plan_bytes_less[10:8]};
    wire [`BW_FLEN_W-1:0] plan_vert_less = entry_vertices - 1'b1;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`BW_COMB_GROUP_W-1:0] plan_last_group = plan_vert_less[`BW_VOFF_W-1:`BW_COMB_ROW_W];
    // Passes of a streamed matrix hold four, eight or sixteen words per k
    assign                plan_tile_first = plan_fits ? 5'd0 :
                                            (plan_per_pass == 6'd16) ? {plan_pass_reg[0], 4'd0} :
                                            (plan_per_pass == 6'd8)  ? {plan_pass_reg[1:0], 3'd0} :
                                                                       {plan_pass_reg[2:0], 2'd0};
    wire [5:0]            plan_tiles_left = plan_tiles_all - {1'b0, plan_tile_first};
    assign                plan_tiles    = plan_fits ? plan_tiles_all[4:0] :
                                          (plan_tiles_left < plan_per_pass) ? plan_tiles_left[4:0] : plan_per_pass[4:0];
    assign                plan_pass     = plan_fits ? 4'd0 : plan_pass_reg;
    assign                plan_killed   = entry_killed;
    assign                plan_first    = !plan_fits && (plan_pass_reg == 4'd0);
    wire                  plan_last_job = plan_fits || ((plan_group_reg == plan_last_group) && (plan_pass_reg == plan_last_pass));
    wire                  plan_last_pass_now = plan_fits || (plan_pass_reg == plan_last_pass);

    wire                  job_ready;
    wire [`BW_CJOB_W-1:0] job_in;

    assign job_push = (plan_state_reg == `BW_CPLAN_PUSH) && job_ready;

    assign job_in[`BW_CJOB_ENTRY]       = plan_entry;
    assign job_in[`BW_CJOB_GROUP_FIRST] = plan_fits ? {`BW_COMB_GROUP_W{1'b0}} : plan_group_reg;
    assign job_in[`BW_CJOB_GROUP_LAST]  = plan_fits ? plan_last_group : plan_group_reg;
    assign job_in[`BW_CJOB_TILE_FIRST]  = plan_tile_first;
    assign job_in[`BW_CJOB_TILES]       = plan_tiles;
    assign job_in[`BW_CJOB_HALF]        = plan_half_reg;
    assign job_in[`BW_CJOB_HOLDS]       = plan_holds_reg;
    assign job_in[`BW_CJOB_LAST_PASS]   = plan_last_pass_now;
    assign job_in[`BW_CJOB_LAST_JOB]    = plan_last_job;

    assign plan_state  = plan_state_reg;
    assign plan_half   = plan_half_reg;
    assign plan_holds  = plan_holds_reg;
    assign claim_valid = job_push && plan_holds_reg;
    assign claim_half  = plan_half_reg;

    always @(posedge clk) begin
        if (!rst_n) begin
            plan_state_reg <= `BW_CPLAN_IDLE;
            plan_ptr_reg   <= 2'd0;
        end else begin
            case (plan_state_reg)
                `BW_CPLAN_IDLE: begin
                    if (plan_ptr_reg != iv_in_ptr) begin
                        plan_state_reg <= `BW_CPLAN_JOB;
                    end
                end
                `BW_CPLAN_JOB: begin
                    if (plan_killed) begin
                        plan_state_reg <= `BW_CPLAN_PUSH;
                    end else if (plan_go && !tag_follow) begin
                        plan_state_reg <= (|tag_hit) ? `BW_CPLAN_PUSH : `BW_CPLAN_WAIT;
                    end
                end
                `BW_CPLAN_WAIT: begin
                    if (plan_killed) begin
                        plan_state_reg <= `BW_CPLAN_PUSH;
                    end else if (fetch_start) begin
                        plan_state_reg <= `BW_CPLAN_LOAD;
                    end
                end
                `BW_CPLAN_LOAD: begin
                    if (fetch_done || fetch_cancel) begin
                        plan_state_reg <= `BW_CPLAN_PUSH;
                    end
                end
                `BW_CPLAN_PUSH: begin
                    if (job_push) begin
                        plan_state_reg <= `BW_CPLAN_IDLE;
                        if (plan_last_job) begin
                            plan_ptr_reg <= plan_ptr_reg + 1'b1;
                        end
                    end
                end
                default: begin
                    plan_state_reg <= `BW_CPLAN_IDLE;
                end
            endcase
        end
    end

    // Step through groups and passes of a streamed matrix
    always @(posedge clk) begin
        if (!rst_n) begin
            plan_group_reg <= {`BW_COMB_GROUP_W{1'b0}};
            plan_pass_reg  <= 4'd0;
        end else if (job_push) begin
            if (plan_last_job) begin
                plan_group_reg <= {`BW_COMB_GROUP_W{1'b0}};
                plan_pass_reg  <= 4'd0;
            end else if (plan_pass_reg == plan_last_pass) begin
                plan_group_reg <= plan_group_reg + 1'b1;
                plan_pass_reg  <= 4'd0;
            end else begin
                plan_pass_reg <= plan_pass_reg + 1'b1;
            end
        end
    end

    // Choose the half and whether the job holds it
    always @(posedge clk) begin
        if (plan_state_reg == `BW_CPLAN_JOB) begin
            plan_half_reg  <= (|tag_hit) ? tag_hit[1] : miss_half;
            plan_holds_reg <= !plan_killed;
        end else if ((plan_state_reg == `BW_CPLAN_WAIT) && rechoose) begin
            plan_half_reg <= !plan_half_reg;
        end else if ((plan_state_reg == `BW_CPLAN_WAIT) && plan_killed) begin
            plan_holds_reg <= 1'b0;
        end else if ((plan_state_reg == `BW_CPLAN_LOAD) && fetch_cancel) begin
            plan_holds_reg <= 1'b0;
        end
    end

    // Queue jobs for the sequencer
    /* verilator lint_off PINCONNECTEMPTY */
    bw_fifo #(
        .WIDTH (`BW_CJOB_W),
        .DEPTH (4)
    ) u_jobs (
        .clk     (clk),
        .rst_n   (rst_n),
        .s_valid (job_push),
        .s_ready (job_ready),
        .s_data  (job_in),
        .m_valid (job_valid),
        .m_ready (job_pop),
        .m_data  (job_head),
        .level   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

endmodule
