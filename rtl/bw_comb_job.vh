// Combination job entry and planner states
`ifndef BW_COMB_JOB_VH
`define BW_COMB_JOB_VH

`define BW_CJOB_LAST_JOB     0
`define BW_CJOB_LAST_PASS    1
`define BW_CJOB_HOLDS        2
`define BW_CJOB_HALF         3
`define BW_CJOB_TILES        8:4
`define BW_CJOB_TILE_FIRST   13:9
`define BW_CJOB_GROUP_LAST   18:14
`define BW_CJOB_GROUP_FIRST  23:19
`define BW_CJOB_ENTRY        24
`define BW_CJOB_W            25

`define BW_CPLAN_IDLE        3'd0
`define BW_CPLAN_JOB         3'd1
`define BW_CPLAN_WAIT        3'd2
`define BW_CPLAN_LOAD        3'd3
`define BW_CPLAN_PUSH        3'd4

`endif
