// Reduced sizes for unit layout
// Every macro of the size section of bw_defs.vh is defined here. A size met by two units
// sits in the shared group, so that a reduced bw_gnn still joins its units.

// Shared sizes
`define BW_EDGE_LANES      4
`define BW_ROW_LANES       4
`define BW_LANES           64
`define BW_PIPE_ELEMS      16
`define BW_TILE_OUT        32
`define BW_FEAT_BYTES      64
`define BW_BEAT_BYTES      128
`define BW_AGG_CHUNK_W     5
`define BW_PIPE_GROUP_W    6
`define BW_PIPE_HALF_GRANULES 512
`define BW_GATHER_SLOTS    512
`define BW_WU_CAP_MAX      512
`define BW_WU_CAP_RESET    13'd512

// bw_edge
// Work units of at most BW_EDGE_COLUMNS vertices, in four slots. The slot regions hold
// columns / 16 + 8, cap / 16 + 8, cap / 32 + 8 and columns / 32 + 8 beats.
`define BW_EDGE_SLOTS      4
`define BW_EDGE_SLOT_W     2
`define BW_EDGE_COLUMNS    128
`define BW_EDGE_ROW_DEPTH  256
`define BW_EDGE_COLPTR_BEATS 7'd16
`define BW_EDGE_ROWIDX_BEATS 9'd40
`define BW_EDGE_COEF_BEATS 8'd24
`define BW_EDGE_SELF_BEATS 6'd12

// bw_gather
`define BW_GATHER_FILLS    64
`define BW_GATHER_BANKS    8
`define BW_GATHER_TAG_BANKS 4
`define BW_GATHER_CREDITS  64

// bw_agg, partial rows in flight or waiting
`define BW_AGG_PARTIAL_SLOTS 4
