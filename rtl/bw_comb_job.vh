// Combination job entry and planner states
`ifndef BW_COMB_JOB_VH
`define BW_COMB_JOB_VH

// Array shape, from the rows and tile width of the size section
`define BW_COMB_ROWS         `BW_PIPE_ELEMS
`define BW_COMB_ROW_W        $clog2(`BW_PIPE_ELEMS)
// Groups of vertices per interval and blocks of elements per row read, as bw_pipe counts them
`define BW_COMB_GROUP_W      `BW_PIPE_GROUP_W
`define BW_COMB_TILE_W       $clog2((1 << (`BW_FLEN_W - 1)) / `BW_TILE_OUT)
// Retired-tile counts that order one context's tiles across the two streams
`define BW_COMB_ORDER_W      4

`define BW_CJOB_LAST_JOB     0
`define BW_CJOB_LAST_PASS    1
`define BW_CJOB_HOLDS        2
`define BW_CJOB_HALF         3
`define BW_CJOB_TILES        8:4
`define BW_CJOB_TILE_FIRST   13:9
`define BW_CJOB_GROUP_LAST   (13+`BW_COMB_GROUP_W):14
`define BW_CJOB_GROUP_FIRST  (13+2*`BW_COMB_GROUP_W):(14+`BW_COMB_GROUP_W)
`define BW_CJOB_ENTRY        (14+2*`BW_COMB_GROUP_W)
`define BW_CJOB_W            (15+2*`BW_COMB_GROUP_W)

`define BW_CPLAN_IDLE        3'd0
`define BW_CPLAN_JOB         3'd1
`define BW_CPLAN_WAIT        3'd2
`define BW_CPLAN_LOAD        3'd3
`define BW_CPLAN_PUSH        3'd4

`endif
