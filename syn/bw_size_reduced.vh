// Reduced sizes for unit layout
// Every macro of the size section of bw_defs.vh is defined here. A size met by two units
// sits in the shared group, so that a reduced bw_gnn still joins its units.

// Shared sizes
`define BW_EDGE_SLOTS      8
`define BW_EDGE_LANES      4
`define BW_ROW_LANES       4
`define BW_LANES           256
`define BW_PIPE_ELEMS      32
`define BW_TILE_OUT        64
