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
`define BW_CMDQ_CHARGE        153:131
`define BW_CMDQ_W             154
`define BW_CMDQ_CHARGE_W      23
`define BW_CMDQ_DEPTH         4
`define BW_CMDQ_LEVEL_W       3

`endif
