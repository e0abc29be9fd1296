// Post unit tile fields
`ifndef BW_POST_TILE_VH
`define BW_POST_TILE_VH

// Tiles of a row of up to 1,024 outputs, and hidden-row lane groups of 16 elements per tile
`define BW_POST_TILE_W       $clog2((1 << (`BW_FLEN_W - 1)) / `BW_TILE_OUT)
`define BW_POST_MASK_W       (`BW_TILE_OUT / 16)

`endif
