// Edge work-unit passes
`include "bw_defs.vh"

module bw_edge_start (
    input  wire                          clk,
    input  wire                          rst_n,

    // Scan state and output room
    input  wire                          start,
    input  wire                          start_flat,
    input  wire                          in_init,
    input  wire                          in_sort,
    input  wire                          in_flat,
    input  wire                          in_abort,
    input  wire                          killed,
    input  wire                          can_emit,
    input  wire                          group_ready,

    // Work unit
    input  wire [`BW_EDGE_SLOT_W-1:0]    slot,
    input  wire                          hub,
    input  wire                          self_loop,
    input  wire                          column_self,
    input  wire [`BW_OFF_W-1:0]          colptr_off,
    input  wire [`BW_OFF_W-1:0]          rowidx_off,
    input  wire [5:0]                    coef_low,
    input  wire [5:0]                    self_low,
    input  wire [31:0]                   first_e,
    input  wire [31:0]                   end_e,
    input  wire [12:0]                   num_e,
    input  wire [10:0]                   num_v,
    input  wire [23:0]                   first_v,
    input  wire [23:0]                   nv,
    input  wire [9:0]                    iv_base,
    input  wire                          coef_on,
    input  wire [15:0]                   fixed_self_coef,
    input  wire [7:0]                    samples,

    // Slot region reads of the passes
    output wire                          reads,
    output reg                           colptr_re,
    output reg  [11:0]                   colptr_raddr,
    input  wire [`BW_DATA_W-1:0]         colptr_rdata,
    output reg                           rowidx_re,
    output reg  [11:0]                   rowidx_raddr,
    input  wire [`BW_DATA_W-1:0]         rowidx_rdata,
    input  wire [`BW_DATA_W-1:0]         rowidx_next_rdata,
    output reg                           coef_re,
    output reg  [11:0]                   coef_raddr,
    input  wire [`BW_DATA_W-1:0]         coef_rdata,
    input  wire [`BW_DATA_W-1:0]         coef_next_rdata,
    output reg                           self_re,
    output reg  [11:0]                   self_raddr,
    input  wire [`BW_DATA_W-1:0]         self_rdata,

    // Sorted rows of sampled columns, read by the runs
    input  wire                          sorted_re,
    input  wire [11:0]                   sorted_raddr,
    output wire [31:0]                   sorted_rdata,

    // Column state and heads written by the column pass and the sort
    output wire                          col_we,
    output wire [9:0]                    col_waddr,
    output wire [83:0]                   col_wdata,
    output wire                          head_we,
    output wire [9:0]                    head_waddr,
    output wire [24:0]                   head_wdata,

    // Edges and rows of the single-window pass
    output wire                          flat_edge_push,
    output wire [2:0]                    flat_edge_push_count,
    output wire [`BW_EDGE_LANES*57-1:0]  flat_edge_push_items,
    output wire                          flat_dedup_valid,
    output wire [2:0]                    flat_dedup_count,
    output wire [`BW_EDGE_LANES*24-1:0]  flat_dedup_rows,
    output wire                          flat_dedup_close,
    output wire                          flat_release_push,
    output wire                          flat_held_valid,

    // Outcome of the pass in progress
    output wire                          fault,
    output wire [`BW_FAULT_W-1:0]        fault_code,
    output wire [`BW_OFF_W-1:0]          fault_offset,
    output wire                          done
);

  // Sampled work units: slots sorted per column
  wire        sort_rd_re;
  wire [11:0] sort_rd_raddr;
  wire        sort_col_we;
  wire [9:0]  sort_col_waddr;
  wire [83:0] sort_col_wdata;
  wire        sort_head_we;
  wire [9:0]  sort_head_waddr;
  wire [24:0] sort_head_wdata;
  wire        sort_fault;
  wire [12:0] sort_fault_index;
  wire        sort_done;

  bw_edge_sort u_sort (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .enable       (in_sort),
    .slot         (slot),
    .sidx_low     (rowidx_off[5:0]),
    .samples      (samples),
    .last_col     (num_v[9:0] - 10'd1),
    .first_v      (first_v),
    .nv           (nv),
    .self_loop    (self_loop),
    .rd_re        (sort_rd_re),
    .rd_raddr     (sort_rd_raddr),
    .rd_data      (rowidx_rdata),
    .col_we       (sort_col_we),
    .col_waddr    (sort_col_waddr),
    .col_wdata    (sort_col_wdata),
    .head_we      (sort_head_we),
    .head_waddr   (sort_head_waddr),
    .head_wdata   (sort_head_wdata),
    .fault        (sort_fault),
    .fault_index  (sort_fault_index),
    .done         (sort_done),
    .sorted_re    (sorted_re),
    .sorted_raddr (sorted_raddr),
    .sorted_rdata (sorted_rdata)
  );

  // Column pass of a work unit with colptr
  wire                   init_colptr_re;
  wire [11:0]            init_colptr_raddr;
  wire                   init_rowidx_re;
  wire [11:0]            init_rowidx_raddr;
  wire                   init_self_re;
  wire [11:0]            init_self_raddr;
  wire                   init_coef_re;
  wire [11:0]            init_coef_raddr;
  wire                   init_col_we;
  wire [9:0]             init_col_waddr;
  wire [83:0]            init_col_wdata;
  wire                   init_head_we;
  wire [9:0]             init_head_waddr;
  wire [24:0]            init_head_wdata;
  wire                   init_fault;
  wire [`BW_FAULT_W-1:0] init_fault_code;
  wire [`BW_OFF_W-1:0]   init_fault_offset;
  wire                   init_done;

  bw_edge_init u_init (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .enable       (in_init),
    .slot         (slot),
    .hub          (hub),
    .colptr_off   (colptr_off),
    .rowidx_off   (rowidx_off),
    .self_low     (self_low),
    .coef_low     (coef_low),
    .first_e      (first_e),
    .end_e        (end_e),
    .num_v        (num_v),
    .first_v      (first_v),
    .nv           (nv),
    .with_self    (column_self),
    .colptr_re    (init_colptr_re),
    .colptr_raddr (init_colptr_raddr),
    .colptr_rdata (colptr_rdata),
    .rowidx_re    (init_rowidx_re),
    .rowidx_raddr (init_rowidx_raddr),
    .rowidx_rdata (rowidx_rdata),
    .self_re      (init_self_re),
    .self_raddr   (init_self_raddr),
    .self_rdata   (self_rdata),
    .coef_re      (init_coef_re),
    .coef_raddr   (init_coef_raddr),
    .coef_rdata   (coef_rdata),
    .col_we       (init_col_we),
    .col_waddr    (init_col_waddr),
    .col_wdata    (init_col_wdata),
    .head_we      (init_head_we),
    .head_waddr   (init_head_waddr),
    .head_wdata   (init_head_wdata),
    .fault        (init_fault),
    .fault_code   (init_fault_code),
    .fault_offset (init_fault_offset),
    .done         (init_done)
  );

  // Single-window pass
  wire                   flat_colptr_re;
  wire [11:0]            flat_colptr_raddr;
  wire                   flat_self_re;
  wire [11:0]            flat_self_raddr;
  wire                   flat_rowidx_re;
  wire [11:0]            flat_rowidx_raddr;
  wire                   flat_coef_re;
  wire [11:0]            flat_coef_raddr;
  wire                   flat_fault;
  wire [`BW_FAULT_W-1:0] flat_fault_code;
  wire [`BW_OFF_W-1:0]   flat_fault_offset;
  wire                   flat_done;

  bw_edge_flat u_flat (
    .clk               (clk),
    .rst_n             (rst_n),
    .start             (start && start_flat),
    .enable            (in_flat),
    .in_abort          (in_abort),
    .killed            (killed),
    .can_emit          (can_emit),
    .group_ready       (group_ready),
    .slot              (slot),
    .colptr_off        (colptr_off),
    .rowidx_off        (rowidx_off),
    .coef_low          (coef_low),
    .self_first_lane   (self_low[5:1]),
    .first_e           (first_e),
    .num_e             (num_e),
    .num_v             (num_v),
    .first_v           (first_v),
    .nv                (nv),
    .iv_base           (iv_base),
    .with_self         (self_loop),
    .coef_on           (coef_on),
    .fixed_self_coef   (fixed_self_coef),
    .colptr_re         (flat_colptr_re),
    .colptr_raddr      (flat_colptr_raddr),
    .colptr_rdata      (colptr_rdata),
    .self_re           (flat_self_re),
    .self_raddr        (flat_self_raddr),
    .self_rdata        (self_rdata),
    .rowidx_re         (flat_rowidx_re),
    .rowidx_raddr      (flat_rowidx_raddr),
    .rowidx_rdata      (rowidx_rdata),
    .rowidx_next_rdata (rowidx_next_rdata),
    .coef_re           (flat_coef_re),
    .coef_raddr        (flat_coef_raddr),
    .coef_rdata        (coef_rdata),
    .coef_next_rdata   (coef_next_rdata),
    .edge_push         (flat_edge_push),
    .edge_push_count   (flat_edge_push_count),
    .edge_push_items   (flat_edge_push_items),
    .dedup_valid       (flat_dedup_valid),
    .dedup_count       (flat_dedup_count),
    .dedup_rows        (flat_dedup_rows),
    .dedup_close       (flat_dedup_close),
    .release_push      (flat_release_push),
    .held_valid        (flat_held_valid),
    .fault             (flat_fault),
    .fault_code        (flat_fault_code),
    .fault_offset      (flat_fault_offset),
    .done              (flat_done)
  );

  // Column state and heads outside the runs
  assign col_we     = (in_init && init_col_we) || (in_sort && sort_col_we);
  assign col_waddr  = in_sort ? sort_col_waddr : init_col_waddr;
  assign col_wdata  = in_sort ? sort_col_wdata : init_col_wdata;
  assign head_we    = in_sort ? sort_head_we : init_head_we;
  assign head_waddr = in_sort ? sort_head_waddr : init_head_waddr;
  assign head_wdata = in_sort ? sort_head_wdata : init_head_wdata;

  // Outcome of the pass in progress
  assign fault        = (in_init && init_fault) || (in_sort && sort_fault) || (in_flat && flat_fault);
  assign fault_code   = in_init ? init_fault_code : in_flat ? flat_fault_code : `BW_FAULT_ROW_RANGE;
  assign fault_offset = in_init ? init_fault_offset : in_flat ? flat_fault_offset :
                        (rowidx_off + {{(`BW_OFF_W - 15) {1'b0}}, sort_fault_index, 2'b00});
  assign done         = (in_init && init_done) || (in_sort && sort_done) || (in_flat && flat_done);

  // Reads of the pass in progress
  assign reads = in_init || in_sort || in_flat;
  always @* begin
    colptr_re    = 1'b0;
    colptr_raddr = init_colptr_raddr;
    rowidx_re    = 1'b0;
    rowidx_raddr = init_rowidx_raddr;
    coef_re      = 1'b0;
    coef_raddr   = init_coef_raddr;
    self_re      = 1'b0;
    self_raddr   = init_self_raddr;
    if (in_init) begin
      colptr_re = init_colptr_re;
      rowidx_re = init_rowidx_re;
      self_re   = init_self_re;
      coef_re   = init_coef_re;
    end else if (in_sort) begin
      rowidx_re    = sort_rd_re;
      rowidx_raddr = sort_rd_raddr;
    end else if (in_flat) begin
      colptr_re    = flat_colptr_re;
      colptr_raddr = flat_colptr_raddr;
      self_re      = flat_self_re;
      self_raddr   = flat_self_raddr;
      rowidx_re    = flat_rowidx_re;
      rowidx_raddr = flat_rowidx_raddr;
      coef_re      = flat_coef_re;
      coef_raddr   = flat_coef_raddr;
    end
  end

endmodule
