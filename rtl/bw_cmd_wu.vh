// Work-unit queue entry, planner to scheduler
`ifndef BW_CMD_WU_VH
`define BW_CMD_WU_VH

`define BW_CMDQ_FIRST_VERTEX  23:0
`define BW_CMDQ_NUM_VERTEX    34:24
`define BW_CMDQ_END_VERTEX    58:35
`define BW_CMDQ_FIRST_EDGE    90:59
`define BW_CMDQ_NUM_EDGE      103:91
`define BW_CMDQ_HUB           104
`define BW_CMDQ_HUB_FIRST     105
`define BW_CMDQ_HUB_LAST      106
`define BW_CMDQ_LAYER_FIRST   107
`define BW_CMDQ_LAYER_LAST    108
`define BW_CMDQ_GRID_END      109
`define BW_CMDQ_AGG_EST       129:110
`define BW_CMDQ_AGG_BOUND     130
`define BW_CMDQ_CHARGE        150:131
`define BW_CMDQ_RD_BEATS      170:151
`define BW_CMDQ_RD_KEEP       190:171
`define BW_CMDQ_RD_NEED       210:191
`define BW_CMDQ_W             211
`define BW_CMDQ_CHARGE_W      20
`define BW_CMDQ_BEATS_W       20
`define BW_CMDQ_DEPTH         4
`define BW_CMDQ_LEVEL_W       3

`endif
