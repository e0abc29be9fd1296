// Butwal-GNN shared definitions
`ifndef BW_DEFS_VH
`define BW_DEFS_VH

// Contexts
`define BW_NCTX            8
`define BW_CTX_W           3

// AXI4 memory ports
`define BW_ADDR_W          48
`define BW_DATA_W          512
`define BW_STRB_W          64
`define BW_ID_W            5
`define BW_USER_W          16
`define BW_QOS_W           4
`define BW_LEN_W           8

// AXI4-Lite register port
`define BW_AXIL_ADDR_W     16
`define BW_AXIL_DATA_W     32

// Windows, in 64-byte granules
`define BW_NWIN            4
`define BW_WIN_GRAPH       2'd0
`define BW_WIN_FEAT_IN     2'd1
`define BW_WIN_WEIGHTS     2'd2
`define BW_WIN_FEAT_OUT    2'd3
`define BW_GRAN_W          42
`define BW_WLEN_W          32

// Byte offsets into a window
// Pointers, RING_BASE and CQ_BASE are 32 bits. An element offset formed from one, at most
// x_in + 2 * (1,024 * v + k) with v below 2^24, stays below 2^36.
`define BW_PTR_W           32
`define BW_OFF_W           36

// Memory classes, highest priority first
`define BW_CLASS_EDGE      2'd0
`define BW_CLASS_FEAT      2'd1
`define BW_CLASS_WEIGHT    2'd2
`define BW_CLASS_OUT       2'd3

// Requesters
`define BW_NRD             5
`define BW_RD_RING         3'd0
`define BW_RD_PLAN         3'd1
`define BW_RD_EDGE         3'd2
`define BW_RD_GATHER       3'd3
`define BW_RD_COMB         3'd4
`define BW_NWR             2
`define BW_WR_POST         1'd0
`define BW_WR_HOST         1'd1
`define BW_REQ_W           3
`define BW_LAYER_W         3
`define BW_LANE_W          3
`define BW_LANE_WR_HOST    3'd6
`define BW_TAG_W           16
`define BW_WRLEN_W         4

// Sizes
// A build for layout defines BW_SIZE_REDUCED and takes every size below from
// bw_size_reduced.vh instead, so that both branches must name the same macros.
`ifdef BW_SIZE_REDUCED
`include "bw_size_reduced.vh"
`else
`define BW_EDGE_SLOTS      8
`define BW_EDGE_SLOT_W     3
`define BW_EDGE_LANES      4
`define BW_ROW_LANES       4
`define BW_LANES           256
`define BW_PIPE_ELEMS      32
`define BW_TILE_OUT        64
`define BW_FEAT_BYTES      256
`define BW_BEAT_BYTES      512
`define BW_AGG_CHUNK_W     3
`define BW_PIPE_GROUP_W    5
`define BW_PIPE_HALF_GRANULES 8192
`define BW_AGG_PARTIAL_SLOTS 8
`define BW_GATHER_SLOTS    4096
`define BW_WU_CAP_MAX      4096
`define BW_WU_CAP_RESET    13'd4096
`define BW_EDGE_COLPTR_BEATS 7'd72
`define BW_EDGE_ROWIDX_BEATS 9'd264
`define BW_EDGE_COEF_BEATS 8'd136
`define BW_EDGE_SELF_BEATS 6'd40
`define BW_EDGE_COLUMNS    1024
`define BW_EDGE_ROW_DEPTH  512
`define BW_GATHER_FILLS    512
`define BW_GATHER_BANKS    16
`define BW_GATHER_TAG_BANKS 8
`define BW_GATHER_CREDITS  384
`endif

// Read tracker and scheduler sizes
`define BW_ROB_SLOTS       128
`define BW_ROB_SLOT_W      7
`define BW_ROB_IDS         32
`define BW_WU_CAP_W        13
`define BW_VMAX            1024
`define BW_VOFF_W          10
`define BW_VTX_W           24
`define BW_EIDX_W          32
`define BW_FLEN_W          11
`define BW_RING_W          16
`define BW_CHARGE_W        20
`define BW_DEFICIT_W       24

// Engine widths
`define BW_ACC_W           32
`define BW_BEAT_TERMS      4
`define BW_FOLD_W          157

// Descriptor, 64 bytes, word w at bits [32*w+31:32*w]
`define BW_DESC_W          512
`define BW_D_AGG           2:0
`define BW_D_FMT           4
`define BW_D_SELF          5
`define BW_D_MLP_NEXT      6
`define BW_D_SAMPLED       7
`define BW_D_READOUT       9:8
`define BW_D_ACT           10
`define BW_D_CHAINED       11
`define BW_D_W0_RSV_LO     15:12
`define BW_D_SAMPLES       23:16
`define BW_D_W0_RSV_HI     31:24
`define BW_D_NV            55:32
`define BW_D_AGG_SHIFT     61:56
`define BW_D_W1_RSV        63:62
`define BW_D_FLEN_IN       74:64
`define BW_D_OUT_SHIFT     79:75
`define BW_D_FLEN_OUT      90:80
`define BW_D_W2_RSV        95:91
`define BW_D_HIDDEN        106:96
`define BW_D_W3_RSV        111:107
`define BW_D_SELF_WEIGHT   127:112
`define BW_D_AGG_MULT      143:128
`define BW_D_OUT_MULT      159:144
`define BW_D_RO_FIRST      183:160
`define BW_D_W5_RSV        191:184
`define BW_D_RO_LAST       215:192
`define BW_D_W6_RSV        223:216
`define BW_D_COLPTR        255:224
`define BW_D_ROWIDX        287:256
`define BW_D_COEF          319:288
`define BW_D_SELFCOEF      351:320
`define BW_D_X_IN          383:352
`define BW_D_W             415:384
`define BW_D_BIAS          447:416
`define BW_D_X_OUT         479:448
`define BW_D_RO_PTR        511:480

// Aggregation codes
`define BW_AGG_SUM         3'd0
`define BW_AGG_SUM_COEF    3'd1
`define BW_AGG_MEAN        3'd2
`define BW_AGG_MAX         3'd3
`define BW_AGG_MIN         3'd4

// Formats
`define BW_FMT_INT8        1'b0
`define BW_FMT_BF16        1'b1

// Readout codes
`define BW_RO_NONE         2'd0
`define BW_RO_SUM          2'd1
`define BW_RO_MEAN         2'd2
`define BW_RO_MAX          2'd3

// Activation codes
`define BW_ACT_NONE        1'b0
`define BW_ACT_RELU        1'b1

// Empty sample slot
`define BW_SIDX_EMPTY      32'hFFFF_FFFF

// Fault codes
`define BW_FAULT_W         8
`define BW_FAULT_NONE      8'h00
`define BW_FAULT_DESC_RSV  8'h01
`define BW_FAULT_DESC_CODE 8'h02
`define BW_FAULT_DESC_ALIGN 8'h03
`define BW_FAULT_DESC_RANGE 8'h04
`define BW_FAULT_DESC_CHAIN 8'h05
`define BW_FAULT_RING_TAIL 8'h06
`define BW_FAULT_COLPTR    8'h07
`define BW_FAULT_ROW_RANGE 8'h08
`define BW_FAULT_ROW_ORDER 8'h09
`define BW_FAULT_SLICE     8'h0A
`define BW_FAULT_WINDOW    8'h0B
`define BW_FAULT_RD_ERR    8'h0C
`define BW_FAULT_WR_ERR    8'h0D
`define BW_FAULT_ABORT     8'h0E
`define BW_FAULT_CQ_ERR    8'h0F

// Global registers
`define BW_REG_ID          16'h0000
`define BW_REG_QUIESCE     16'h0004
`define BW_REG_QSTATUS     16'h0008
`define BW_REG_QUANTUM     16'h000C
`define BW_REG_WU_CAP      16'h0010
`define BW_REG_PORT_MASK   16'h0014
`define BW_REG_BANK_MASK0  16'h0018
`define BW_REG_BANK_MASK1  16'h001C
`define BW_REG_AGING       16'h0020
`define BW_REG_IRQ_STATUS  16'h0028
`define BW_ID_VALUE        32'h4257_0100

// Per-context registers, block at 0x1000 + ctx * 0x100
`define BW_CTX_BASE        16'h1000
`define BW_CTX_STRIDE      16'h0100
`define BW_CREG_CTRL       8'h00
`define BW_CREG_STATUS     8'h04
`define BW_CREG_DONE_COUNT 8'h08
`define BW_CREG_FAULT      8'h0C
`define BW_CREG_FADDR_LO   8'h10
`define BW_CREG_FADDR_HI   8'h14
`define BW_CREG_SCHED      8'h18
`define BW_CREG_STREAM     8'h1C
`define BW_CREG_WIN_BASE_LO 8'h20
`define BW_CREG_WIN_BASE_HI 8'h24
`define BW_CREG_WIN_LEN    8'h28
`define BW_CREG_WIN_STRIDE 8'h10
`define BW_CREG_RD_TB      8'h60
`define BW_CREG_WR_TB      8'h64
`define BW_CREG_RING_BASE  8'h68
`define BW_CREG_RING_SIZE  8'h6C
`define BW_CREG_RING_TAIL  8'h70
`define BW_CREG_RING_HEAD  8'h74
`define BW_CREG_CQ_BASE    8'h78
`define BW_CREG_CQ_SIZE    8'h7C
`define BW_CREG_IRQ        8'h80
`define BW_CREG_IRQ_EN     8'h84

// Reset values
`define BW_QUANTUM_RESET   16'd1024
`define BW_PORT_MASK_RESET 32'h0000_0001
`define BW_BANK_MASK0_RESET 32'h0000_0002
`define BW_BANK_MASK1_RESET 32'h0000_0004
`define BW_AGING_RESET     16'd512


// Work-unit info vector, carried from bw_cmd to bw_post
`define BW_WUI_DESC           511:0
`define BW_WUI_CTX            514:512
`define BW_WUI_HALF           515
`define BW_WUI_RING_IDX       531:516
`define BW_WUI_FIRST_VERTEX   555:532
`define BW_WUI_NUM_VERTEX     566:556
`define BW_WUI_END_VERTEX     590:567
`define BW_WUI_IV_BASE        614:591
`define BW_WUI_FIRST_EDGE     646:615
`define BW_WUI_NUM_EDGE       659:647
`define BW_WUI_HUB            660
`define BW_WUI_HUB_FIRST      661
`define BW_WUI_HUB_LAST       662
`define BW_WUI_IV_FIRST       663
`define BW_WUI_IV_CLOSE       664
`define BW_WUI_LAYER_LAST     665
`define BW_WUI_AGG_EST        685:666
`define BW_WUI_AGG_BOUND      686
`define BW_WUI_LAYER_SEQ      694:687
`define BW_WUI_DESC2          1206:695
`define BW_WUI_CHARGE         1226:1207
`define BW_WUI_RD_BEATS       1246:1227
`define BW_WUI_W           1247

`endif
