// Work-unit cut and emit
`include "bw_defs.vh"
`include "bw_cmd_wu.vh"

module bw_cmd_plan_cut (
    input wire running,
    input wire emit_room,

    // Working state of the active context
    input wire [17:0] w_wu_comb,
    input wire        w_x_valid,
    input wire [32:0] w_t,
    input wire [23:0] w_v,
    input wire [10:0] w_wu_nv,
    input wire [12:0] w_wu_edges,
    input wire [12:0] w_wu_terms,
    input wire [23:0] w_wu_fv,
    input wire [31:0] w_wu_fe,
    input wire [10:0] w_cell_left,
    input wire        w_layer_first,
    input wire        w_end_pending,
    input wire        w_hub,
    input wire [31:0] w_hub_left,
    input wire [31:0] w_hub_e,
    input wire        w_hub_first,

    // Layer constants of the active context
    input wire [`BW_WU_CAP_W-1:0] k_cap,
    input wire [            10:0] k_vmax,
    input wire [            16:0] k_comb,
    input wire                    k_self,
    input wire [            23:0] k_nv,
    input wire                    k_limited,
    input wire [            17:0] k_comb_limit,

    output wire                  act_end,
    output wire                  act_hub,
    output wire                  is_hub_v,
    output wire [          17:0] comb_after,
    output wire                  emit_want,
    output wire                  take_x,
    output wire                  emit,
    output wire                  piece_last,
    output wire [          12:0] piece_n,
    output wire [          10:0] cell_after,
    output reg  [`BW_CMDQ_W-1:0] emit_entry,
    output reg  [          12:0] emit_terms,
    output wire [          23:0] emit_vfirst,
    output wire [          23:0] emit_vend,
    output wire [          23:0] emit_vlast,
    output wire [          30:0] emit_efirst,
    output wire [          30:0] emit_elast,
    output wire [          12:0] emit_ecount
);

  localparam CAPW = `BW_WU_CAP_W;

  // Vertices of a work unit of a read-limited context
  localparam [10:0] LIMITED_VERTICES = 11'd64;

  // Vertices of a work unit that bw_edge holds
  localparam [10:0] EDGE_COLUMNS = `BW_EDGE_COLUMNS;

  // Cut the vertex stream
  assign is_hub_v = (w_t > {20'd0, k_cap});
  wire [13:0] terms_sum = {1'b0, w_wu_terms} + w_t[13:0];
  wire over_cap = (w_t[32:13] != 20'd0) || (terms_sum > {1'b0, k_cap});
  assign act_end = w_end_pending;
  assign act_hub = !act_end && w_hub;
  wire act_vtx = !act_end && !w_hub && w_x_valid;
  wire [18:0] comb_sum = {1'b0, w_wu_comb} + {2'd0, k_comb};
  wire over_comb = (w_wu_nv[4:0] == 5'd0) && (comb_sum > {1'b0, k_comb_limit});
  assign comb_after = comb_sum[17:0];
  wire over_vertices = (k_limited && (w_wu_nv == LIMITED_VERTICES)) || (w_wu_nv == EDGE_COLUMNS);
  wire cut = act_vtx && (w_wu_nv != 11'd0) &&
             (is_hub_v || over_cap || over_comb || over_vertices || (w_cell_left == 11'd0));
  assign emit_want = act_end || act_hub || cut;
  assign take_x = act_vtx && !cut;
  assign emit = running && emit_want && emit_room;

  // Hub pieces of cap - 1 real edges
  wire [CAPW-1:0] piece_max = k_cap - 13'd1;
  assign piece_last = (w_hub_left <= {19'd0, piece_max});
  assign piece_n = piece_last ? w_hub_left[12:0] : piece_max;
  wire [10:0] cell_open = (w_cell_left == 11'd0) ? k_vmax : w_cell_left;
  assign cell_after = cell_open - 11'd1;

  // Build the emitted work unit
  always @* begin
    emit_entry = {`BW_CMDQ_W{1'b0}};
    emit_terms = 13'd0;
    if (act_end || cut) begin
      emit_entry[`BW_CMDQ_FIRST_VERTEX] = w_wu_fv;
      emit_entry[`BW_CMDQ_NUM_VERTEX]   = w_wu_nv;
      emit_entry[`BW_CMDQ_END_VERTEX]   = w_wu_fv + {13'd0, w_wu_nv};
      emit_entry[`BW_CMDQ_FIRST_EDGE]   = w_wu_fe;
      emit_entry[`BW_CMDQ_NUM_EDGE]     = w_wu_edges;
      emit_entry[`BW_CMDQ_LAYER_LAST]   = act_end;
      emit_entry[`BW_CMDQ_GRID_END]     = (w_cell_left == 11'd0);
      emit_terms                        = w_wu_terms;
    end else begin
      emit_entry[`BW_CMDQ_FIRST_VERTEX] = w_v;
      emit_entry[`BW_CMDQ_NUM_VERTEX]   = 11'd1;
      emit_entry[`BW_CMDQ_END_VERTEX]   = piece_last ? (w_v + 24'd1) : w_v;
      emit_entry[`BW_CMDQ_FIRST_EDGE]   = w_hub_e;
      emit_entry[`BW_CMDQ_NUM_EDGE]     = piece_n;
      emit_entry[`BW_CMDQ_HUB]          = 1'b1;
      emit_entry[`BW_CMDQ_HUB_FIRST]    = w_hub_first;
      emit_entry[`BW_CMDQ_HUB_LAST]     = piece_last;
      emit_entry[`BW_CMDQ_LAYER_LAST]   = piece_last && (w_v == k_nv - 24'd1);
      emit_entry[`BW_CMDQ_GRID_END]     = piece_last && (cell_after == 11'd0);
      // The piece holding row v also holds the self edge, which is unknown here
      emit_terms                        = piece_n + {12'd0, k_self};
    end
    emit_entry[`BW_CMDQ_LAYER_FIRST] = w_layer_first;
  end

  // Form the read ranges of the emitted work unit, as bw_edge fetches them
  wire [10:0] emit_vcount = act_hub ? 11'd1 : w_wu_nv;
  assign emit_vfirst = act_hub ? w_v : w_wu_fv;
  assign emit_efirst = act_hub ? w_hub_e[30:0] : w_wu_fe[30:0];
  assign emit_ecount = act_hub ? piece_n : w_wu_edges;
  assign emit_vend   = emit_vfirst + {13'd0, emit_vcount};
  assign emit_vlast  = emit_vfirst + {13'd0, emit_vcount} - 24'd1;
  assign emit_elast  = emit_efirst + {18'd0, emit_ecount} - 31'd1;

endmodule

