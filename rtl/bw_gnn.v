// Butwal-GNN top level
`include "bw_defs.vh"

module bw_gnn (
    input  wire                                   clk,
    input  wire                                   rst_n,

    // Register port
    input  wire [`BW_AXIL_ADDR_W-1:0]             s_axil_awaddr,
    input  wire [2:0]                             s_axil_awprot,
    input  wire                                   s_axil_awvalid,
    output wire                                   s_axil_awready,
    input  wire [`BW_AXIL_DATA_W-1:0]             s_axil_wdata,
    input  wire [`BW_AXIL_DATA_W/8-1:0]           s_axil_wstrb,
    input  wire                                   s_axil_wvalid,
    output wire                                   s_axil_wready,
    output wire [1:0]                             s_axil_bresp,
    output wire                                   s_axil_bvalid,
    input  wire                                   s_axil_bready,
    input  wire [`BW_AXIL_ADDR_W-1:0]             s_axil_araddr,
    input  wire [2:0]                             s_axil_arprot,
    input  wire                                   s_axil_arvalid,
    output wire                                   s_axil_arready,
    output wire [`BW_AXIL_DATA_W-1:0]             s_axil_rdata,
    output wire [1:0]                             s_axil_rresp,
    output wire                                   s_axil_rvalid,
    input  wire                                   s_axil_rready,

    // Memory port 0
    output wire [`BW_ID_W-1:0]                    m_axi0_awid,
    output wire [`BW_ADDR_W-1:0]                  m_axi0_awaddr,
    output wire [7:0]                             m_axi0_awlen,
    output wire [2:0]                             m_axi0_awsize,
    output wire [1:0]                             m_axi0_awburst,
    output wire [3:0]                             m_axi0_awcache,
    output wire [2:0]                             m_axi0_awprot,
    output wire [`BW_QOS_W-1:0]                   m_axi0_awqos,
    output wire [`BW_USER_W-1:0]                  m_axi0_awuser,
    output wire                                   m_axi0_awvalid,
    input  wire                                   m_axi0_awready,
    output wire [`BW_DATA_W-1:0]                  m_axi0_wdata,
    output wire [`BW_STRB_W-1:0]                  m_axi0_wstrb,
    output wire                                   m_axi0_wlast,
    output wire                                   m_axi0_wvalid,
    input  wire                                   m_axi0_wready,
    input  wire [`BW_ID_W-1:0]                    m_axi0_bid,
    input  wire [1:0]                             m_axi0_bresp,
    input  wire                                   m_axi0_bvalid,
    output wire                                   m_axi0_bready,
    output wire [`BW_ID_W-1:0]                    m_axi0_arid,
    output wire [`BW_ADDR_W-1:0]                  m_axi0_araddr,
    output wire [7:0]                             m_axi0_arlen,
    output wire [2:0]                             m_axi0_arsize,
    output wire [1:0]                             m_axi0_arburst,
    output wire [3:0]                             m_axi0_arcache,
    output wire [2:0]                             m_axi0_arprot,
    output wire [`BW_QOS_W-1:0]                   m_axi0_arqos,
    output wire [`BW_USER_W-1:0]                  m_axi0_aruser,
    output wire                                   m_axi0_arvalid,
    input  wire                                   m_axi0_arready,
    input  wire [`BW_ID_W-1:0]                    m_axi0_rid,
    input  wire [`BW_DATA_W-1:0]                  m_axi0_rdata,
    input  wire [1:0]                             m_axi0_rresp,
    input  wire                                   m_axi0_rlast,
    input  wire                                   m_axi0_rvalid,
    output wire                                   m_axi0_rready,

    // Memory port 1
    output wire [`BW_ID_W-1:0]                    m_axi1_awid,
    output wire [`BW_ADDR_W-1:0]                  m_axi1_awaddr,
    output wire [7:0]                             m_axi1_awlen,
    output wire [2:0]                             m_axi1_awsize,
    output wire [1:0]                             m_axi1_awburst,
    output wire [3:0]                             m_axi1_awcache,
    output wire [2:0]                             m_axi1_awprot,
    output wire [`BW_QOS_W-1:0]                   m_axi1_awqos,
    output wire [`BW_USER_W-1:0]                  m_axi1_awuser,
    output wire                                   m_axi1_awvalid,
    input  wire                                   m_axi1_awready,
    output wire [`BW_DATA_W-1:0]                  m_axi1_wdata,
    output wire [`BW_STRB_W-1:0]                  m_axi1_wstrb,
    output wire                                   m_axi1_wlast,
    output wire                                   m_axi1_wvalid,
    input  wire                                   m_axi1_wready,
    input  wire [`BW_ID_W-1:0]                    m_axi1_bid,
    input  wire [1:0]                             m_axi1_bresp,
    input  wire                                   m_axi1_bvalid,
    output wire                                   m_axi1_bready,
    output wire [`BW_ID_W-1:0]                    m_axi1_arid,
    output wire [`BW_ADDR_W-1:0]                  m_axi1_araddr,
    output wire [7:0]                             m_axi1_arlen,
    output wire [2:0]                             m_axi1_arsize,
    output wire [1:0]                             m_axi1_arburst,
    output wire [3:0]                             m_axi1_arcache,
    output wire [2:0]                             m_axi1_arprot,
    output wire [`BW_QOS_W-1:0]                   m_axi1_arqos,
    output wire [`BW_USER_W-1:0]                  m_axi1_aruser,
    output wire                                   m_axi1_arvalid,
    input  wire                                   m_axi1_arready,
    input  wire [`BW_ID_W-1:0]                    m_axi1_rid,
    input  wire [`BW_DATA_W-1:0]                  m_axi1_rdata,
    input  wire [1:0]                             m_axi1_rresp,
    input  wire                                   m_axi1_rlast,
    input  wire                                   m_axi1_rvalid,
    output wire                                   m_axi1_rready,

    output wire [`BW_NCTX-1:0]                    irq
);

    // Kill and window-base copies, one per consumer, because the units lie far apart
    localparam KILL_COPIES = 11;
    localparam WIN_COPIES  = 3;

    localparam KILL_CMD    = 0;
    localparam KILL_EDGE   = 1;
    localparam KILL_GATHER = 2;
    localparam KILL_AGG    = 3;
    localparam KILL_PIPE   = 4;
    localparam KILL_COMB   = 5;
    localparam KILL_POST   = 6;
    localparam KILL_MPU    = 7;
    localparam KILL_MARB   = 8;
    localparam KILL_ROB0   = 9;
    localparam KILL_ROB1   = 10;

    localparam WIN_MPU     = 0;
    localparam WIN_CMD     = 1;
    localparam WIN_EDGE    = 2;

    localparam WIN_BITS    = `BW_NCTX * `BW_NWIN * `BW_GRAN_W;

    // Context configuration
    wire [`BW_NCTX-1:0]                    cfg_open;
    wire [KILL_COPIES*`BW_NCTX-1:0]        ctx_kill;
    wire [`BW_NCTX*8-1:0]                  cfg_weight;
    wire [`BW_NCTX*`BW_QOS_W-1:0]          cfg_qos;
    wire [`BW_NCTX*`BW_USER_W-1:0]         cfg_stream;
    wire [WIN_COPIES*`BW_NCTX*`BW_NWIN*`BW_GRAN_W-1:0] cfg_win_base;
    wire [`BW_NCTX*`BW_NWIN*`BW_WLEN_W-1:0] cfg_win_len;
    wire [`BW_NCTX*6-1:0]                  cfg_rd_rate;
    wire [`BW_NCTX*16-1:0]                 cfg_rd_depth;
    wire [`BW_NCTX*6-1:0]                  cfg_wr_rate;
    wire [`BW_NCTX*16-1:0]                 cfg_wr_depth;
    wire [`BW_NCTX*`BW_PTR_W-1:0]          cfg_ring_base;
    wire [`BW_NCTX*`BW_RING_W-1:0]         cfg_ring_size;
    wire [15:0]                            cfg_quantum;
    wire [`BW_WU_CAP_W-1:0]                cfg_wu_cap;
    wire [31:0]                            cfg_port_mask;
    wire [31:0]                            cfg_bank_mask0;
    wire [31:0]                            cfg_bank_mask1;
    wire [15:0]                            cfg_aging;

    // Doorbells, completions, token buckets
    wire                                   db_valid;
    wire [`BW_CTX_W-1:0]                   db_ctx;
    wire [`BW_RING_W-1:0]                  db_tail;
    wire [`BW_NCTX*`BW_RING_W-1:0]         ring_head;
    wire [`BW_NCTX-1:0]                    ctx_busy;
    wire                                   done_valid;
    wire [`BW_NCTX-1:0]                    cq_room;
    wire [`BW_CTX_W-1:0]                   done_ctx;
    wire [`BW_RING_W-1:0]                  done_ring_idx;
    wire [`BW_NCTX-1:0]                    wr_debt;
    wire [`BW_NCTX*`BW_CHARGE_W-1:0]       rd_avail;
    wire                                   resv_valid;
    wire [`BW_CTX_W-1:0]                   resv_ctx;
    wire [`BW_CHARGE_W-1:0]                resv_beats;
    wire                                   refund_valid;
    wire [`BW_CTX_W-1:0]                   refund_ctx;
    wire [`BW_CHARGE_W-1:0]                refund_left;

    // Faults
    wire                                   cmd_fault_valid;
    wire [`BW_CTX_W-1:0]                   cmd_fault_ctx;
    wire [`BW_FAULT_W-1:0]                 cmd_fault_code;
    wire [`BW_ADDR_W-1:0]                  cmd_fault_addr;
    wire [`BW_LAYER_W-1:0]                 cmd_fault_layer;
    wire [`BW_NCTX*`BW_LAYER_W-1:0]        ring_layer;
    wire [`BW_NCTX*`BW_LAYER_W-1:0]        plan_layer;
    wire                                   edge_fault_valid;
    wire [`BW_CTX_W-1:0]                   edge_fault_ctx;
    wire [`BW_FAULT_W-1:0]                 edge_fault_code;
    wire [`BW_ADDR_W-1:0]                  edge_fault_addr;
    wire                                   mpu_fault_valid;
    wire [`BW_CTX_W-1:0]                   mpu_fault_ctx;
    wire [`BW_FAULT_W-1:0]                 mpu_fault_code;
    wire [`BW_ADDR_W-1:0]                  mpu_fault_addr;
    wire [`BW_LANE_W-1:0]                  mpu_fault_lane;
    wire                                   rob0_fault_valid;
    wire [`BW_CTX_W-1:0]                   rob0_fault_ctx;
    wire [`BW_FAULT_W-1:0]                 rob0_fault_code;
    wire [`BW_ADDR_W-1:0]                  rob0_fault_addr;
    wire [`BW_REQ_W-1:0]                   rob0_fault_req;
    wire                                   rob1_fault_valid;
    wire [`BW_CTX_W-1:0]                   rob1_fault_ctx;
    wire [`BW_FAULT_W-1:0]                 rob1_fault_code;
    wire [`BW_ADDR_W-1:0]                  rob1_fault_addr;
    wire [`BW_REQ_W-1:0]                   rob1_fault_req;

    // Idle flags
    wire [`BW_NCTX-1:0]                    cmd_idle;
    wire [`BW_NCTX-1:0]                    edge_idle;
    wire [`BW_NCTX-1:0]                    gather_idle;
    wire [`BW_NCTX-1:0]                    agg_idle;
    wire [`BW_NCTX-1:0]                    pipe_idle;
    wire [`BW_NCTX-1:0]                    comb_idle;
    wire [`BW_NCTX-1:0]                    post_idle;
    wire [`BW_NCTX-1:0]                    mpu_idle;
    wire [`BW_NCTX-1:0]                    marb_idle;
    wire [`BW_NCTX-1:0]                    rob0_idle;
    wire [`BW_NCTX-1:0]                    rob1_idle;

    // Read requester lanes into bw_mpu
    wire [`BW_NRD-1:0]                     req_rd_valid;
    wire [`BW_NRD-1:0]                     req_rd_ready;
    wire [`BW_NRD*`BW_CTX_W-1:0]           req_rd_ctx;
    wire [`BW_NRD*2-1:0]                   req_rd_win;
    wire [`BW_NRD*`BW_OFF_W-1:0]           req_rd_offset;
    wire [`BW_NRD-1:0]                     req_rd_two;
    wire [`BW_NRD*`BW_TAG_W-1:0]           req_rd_tag;

    // Write requester lanes into bw_mpu
    wire [`BW_NWR-1:0]                     req_wr_valid;
    wire [`BW_NWR-1:0]                     req_wr_ready;
    wire [`BW_NWR*`BW_CTX_W-1:0]           req_wr_ctx;
    wire [`BW_NWR*`BW_OFF_W-1:0]           req_wr_offset;
    wire [`BW_NWR*`BW_WRLEN_W-1:0]         req_wr_len;
    wire [`BW_NWR*`BW_TAG_W-1:0]           req_wr_tag;
    wire [`BW_NWR-1:0]                     req_wd_valid;
    wire [`BW_NWR-1:0]                     req_wd_ready;
    wire [`BW_NWR*`BW_DATA_W-1:0]          req_wd_data;
    wire [`BW_NWR*`BW_STRB_W-1:0]          req_wd_strb;
    wire [`BW_NWR-1:0]                     req_wd_last;

    // Checked lanes from bw_mpu to bw_marb
    wire [`BW_NRD-1:0]                     chk_rd_valid;
    wire [`BW_NRD-1:0]                     chk_rd_ready;
    wire [`BW_NRD*`BW_CTX_W-1:0]           chk_rd_ctx;
    wire [`BW_NRD*`BW_ADDR_W-1:0]          chk_rd_addr;
    wire [`BW_NRD-1:0]                     chk_rd_two;
    wire [`BW_NRD*`BW_TAG_W-1:0]           chk_rd_tag;
    wire [`BW_NRD*`BW_QOS_W-1:0]           chk_rd_qos;
    wire [`BW_NRD*`BW_USER_W-1:0]          chk_rd_stream;
    wire [`BW_NWR-1:0]                     chk_wr_valid;
    wire [`BW_NWR-1:0]                     chk_wr_ready;
    wire [`BW_NWR*`BW_CTX_W-1:0]           chk_wr_ctx;
    wire [`BW_NWR*`BW_ADDR_W-1:0]          chk_wr_addr;
    wire [`BW_NWR*`BW_WRLEN_W-1:0]         chk_wr_len;
    wire [`BW_NWR*`BW_TAG_W-1:0]           chk_wr_tag;
    wire [`BW_NWR*`BW_QOS_W-1:0]           chk_wr_qos;
    wire [`BW_NWR*`BW_USER_W-1:0]          chk_wr_stream;
    wire [`BW_NWR-1:0]                     chk_wd_valid;
    wire [`BW_NWR-1:0]                     chk_wd_ready;
    wire [`BW_NWR*`BW_DATA_W-1:0]          chk_wd_data;
    wire [`BW_NWR*`BW_STRB_W-1:0]          chk_wd_strb;
    wire [`BW_NWR-1:0]                     chk_wd_last;

    // Port requests from bw_marb to the trackers
    wire                                   ar0_valid;
    wire                                   ar0_ready;
    wire [`BW_ADDR_W-1:0]                  ar0_addr;
    wire                                   ar0_two;
    wire [`BW_CTX_W-1:0]                   ar0_ctx;
    wire [`BW_REQ_W-1:0]                   ar0_req;
    wire [`BW_TAG_W-1:0]                   ar0_tag;
    wire [`BW_QOS_W-1:0]                   ar0_qos;
    wire [`BW_USER_W-1:0]                  ar0_stream;
    wire                                   aw0_valid;
    wire                                   aw0_ready;
    wire [`BW_ADDR_W-1:0]                  aw0_addr;
    wire [`BW_WRLEN_W-1:0]                 aw0_len;
    wire [`BW_CTX_W-1:0]                   aw0_ctx;
    wire [`BW_REQ_W-1:0]                   aw0_req;
    wire [`BW_TAG_W-1:0]                   aw0_tag;
    wire [`BW_QOS_W-1:0]                   aw0_qos;
    wire [`BW_USER_W-1:0]                  aw0_stream;
    wire                                   w0_valid;
    wire                                   w0_ready;
    wire [`BW_DATA_W-1:0]                  w0_data;
    wire [`BW_STRB_W-1:0]                  w0_strb;
    wire                                   w0_last;
    wire                                   ar1_valid;
    wire                                   ar1_ready;
    wire [`BW_ADDR_W-1:0]                  ar1_addr;
    wire                                   ar1_two;
    wire [`BW_CTX_W-1:0]                   ar1_ctx;
    wire [`BW_REQ_W-1:0]                   ar1_req;
    wire [`BW_TAG_W-1:0]                   ar1_tag;
    wire [`BW_QOS_W-1:0]                   ar1_qos;
    wire [`BW_USER_W-1:0]                  ar1_stream;
    wire                                   aw1_valid;
    wire                                   aw1_ready;
    wire [`BW_ADDR_W-1:0]                  aw1_addr;
    wire [`BW_WRLEN_W-1:0]                 aw1_len;
    wire [`BW_CTX_W-1:0]                   aw1_ctx;
    wire [`BW_REQ_W-1:0]                   aw1_req;
    wire [`BW_TAG_W-1:0]                   aw1_tag;
    wire [`BW_QOS_W-1:0]                   aw1_qos;
    wire [`BW_USER_W-1:0]                  aw1_stream;
    wire                                   w1_valid;
    wire                                   w1_ready;
    wire [`BW_DATA_W-1:0]                  w1_data;
    wire [`BW_STRB_W-1:0]                  w1_strb;
    wire                                   w1_last;

    // Routed read beats and write acknowledgements
    wire                                   rsp0_valid;
    wire [`BW_REQ_W-1:0]                   rsp0_req;
    wire [`BW_CTX_W-1:0]                   rsp0_ctx;
    wire [`BW_TAG_W-1:0]                   rsp0_tag;
    wire                                   rsp0_beat;
    wire                                   rsp0_err;
    wire [`BW_DATA_W-1:0]                  rsp0_data;
    wire                                   rsp1_valid;
    wire [`BW_REQ_W-1:0]                   rsp1_req;
    wire [`BW_CTX_W-1:0]                   rsp1_ctx;
    wire [`BW_TAG_W-1:0]                   rsp1_tag;
    wire                                   rsp1_beat;
    wire                                   rsp1_err;
    wire [`BW_DATA_W-1:0]                  rsp1_data;
    wire                                   wb0_valid;
    wire [`BW_REQ_W-1:0]                   wb0_req;
    wire [`BW_CTX_W-1:0]                   wb0_ctx;
    wire [`BW_TAG_W-1:0]                   wb0_tag;
    wire                                   wb0_err;
    wire                                   wb1_valid;
    wire [`BW_REQ_W-1:0]                   wb1_req;
    wire [`BW_CTX_W-1:0]                   wb1_ctx;
    wire [`BW_TAG_W-1:0]                   wb1_tag;
    wire                                   wb1_err;

    // Per-requester beat strobes
    wire [`BW_NRD-1:0]                     rsp0_hit;
    wire [`BW_NRD-1:0]                     rsp1_hit;
    wire [`BW_NWR-1:0]                     wb0_hit;
    wire [`BW_NWR-1:0]                     wb1_hit;

    // Work units and intervals
    wire                                   wu_valid;
    wire                                   wu_ready;
    wire [`BW_WUI_W-1:0]                   wu_info;
    wire [1:0]                             half_free;
    wire                                   ivopen_valid;
    wire                                   ivopen_half;
    wire [`BW_WUI_W-1:0]                   ivopen_info;
    wire                                   retire_valid;
    wire [`BW_CTX_W-1:0]                   retire_ctx;
    wire [`BW_CHARGE_W-1:0]                retire_est;
    wire                                   retire_bound;
    wire [`BW_CHARGE_W-1:0]                retire_cycles;
    wire [`BW_CTX_W-1:0]                   progress_ctx;
    wire [`BW_CHARGE_W-1:0]                progress_done;
    wire                                   rows_valid;
    wire [`BW_WUI_W-1:0]                   rows_info;

    // Edge unit to gather unit
    wire                                   row_valid;
    wire                                   row_ready;
    wire [2:0]                             row_count;
    wire [`BW_ROW_LANES*`BW_VTX_W-1:0]     row_index;
    wire                                   row_win_last;
    wire [`BW_WUI_W-1:0]                   row_info;
    wire                                   edge_valid;
    wire                                   edge_ready;
    wire                                   edge_marker;
    wire                                   edge_drop;
    wire [12:0]                            edge_windows;
    wire [2:0]                             edge_count;
    wire [`BW_EDGE_LANES*`BW_VTX_W-1:0]    edge_src;
    wire [`BW_EDGE_LANES*`BW_VOFF_W-1:0]   edge_dst;
    wire [`BW_EDGE_LANES*16-1:0]           edge_coef;
    wire [`BW_EDGE_LANES-1:0]              edge_self;
    wire [`BW_EDGE_LANES-1:0]              edge_run_first;
    wire [`BW_EDGE_LANES-1:0]              edge_run_last;
    wire [`BW_EDGE_LANES-1:0]              edge_dst_first;
    wire [`BW_EDGE_LANES-1:0]              edge_dst_last;
    wire                                   edge_win_last;
    wire [`BW_WUI_W-1:0]                   edge_info;

    // Gather unit to aggregation engine
    wire                                   feat_valid;
    wire                                   feat_ready;
    wire                                   feat_marker;
    wire [`BW_BEAT_BYTES*8-1:0]            feat_data;
    wire [2:0]                             feat_terms;
    wire [`BW_AGG_CHUNK_W-1:0]             feat_chunk;
    wire                                   feat_chunk_last;
    wire [`BW_BEAT_TERMS*`BW_VTX_W-1:0]    feat_src;
    wire [`BW_VOFF_W-1:0]                  feat_dst;
    wire [`BW_BEAT_TERMS*16-1:0]           feat_coef;
    wire [`BW_BEAT_TERMS-1:0]              feat_self;
    wire                                   feat_run_first;
    wire                                   feat_run_last;
    wire                                   feat_dst_first;
    wire                                   feat_dst_last;
    wire [`BW_WUI_W-1:0]                   feat_info;
    wire                                   feat_pair;
    wire [`BW_VOFF_W-1:0]                  feat_pair_dst;
    wire [1:0]                             feat_pair_terms;
    wire                                   feat_pair_dst_first;
    wire                                   feat_pair_dst_last;
    wire                                   feat_pair_run_last;

    // Aggregation engine to hand-off buffer
    wire                                   pw_valid;
    wire                                   pw_ready;
    wire                                   pw_half;
    wire [`BW_CTX_W-1:0]                   pw_ctx;
    wire [`BW_VOFF_W-1:0]                  pw_vertex;
    wire [`BW_VOFF_W-1:0]                  pw_first;
    wire [`BW_LANES/16-1:0]                pw_mask;
    wire [`BW_LANES*`BW_ACC_W-1:0]         pw_data;
    wire                                   pw_final;
    wire [`BW_VTX_W-1:0]                   pw_count;
    wire                                   pw_pair;
    wire [`BW_VOFF_W-1:0]                  pw_pair_vertex;
    wire                                   pw_pair_final;
    wire [`BW_VTX_W-1:0]                   pw_pair_count;
    wire                                   pr_valid;
    wire                                   pr_ready;
    wire                                   pr_half;
    wire [`BW_CTX_W-1:0]                   pr_ctx;
    wire [`BW_VOFF_W-1:0]                  pr_vertex;
    wire [`BW_VOFF_W-1:0]                  pr_first;
    wire                                   pr_pair;
    wire [`BW_VOFF_W-1:0]                  pr_pair_vertex;
    wire                                   pr_rvalid;
    wire [`BW_LANES*`BW_ACC_W-1:0]         pr_rdata;
    wire                                   wudone_valid;
    wire [`BW_WUI_W-1:0]                   wudone_info;

    // Hand-off buffer to combination engine
    wire                                   iv_valid;
    wire                                   iv_ready;
    wire                                   iv_half;
    wire [`BW_WUI_W-1:0]                   iv_info;
    wire [1:0]                             cr_valid;
    wire [1:0]                             cr_ready;
    wire [1:0]                             cr_half;
    wire [2*`BW_VOFF_W-1:0]                cr_vertex;
    wire [2*`BW_PIPE_GROUP_W-1:0]          cr_group;
    wire [1:0]                             cr_rvalid;
    wire [2*`BW_PIPE_ELEMS*`BW_ACC_W-1:0]  cr_rdata;
    wire [2*`BW_PIPE_ELEMS*`BW_ACC_W-1:0]  cr_rdata_upper;
    wire [2*`BW_VTX_W-1:0]                 cr_count;
    wire                                   release_valid;
    wire                                   release_half;

    // Combination engine to post unit
    wire [1:0]                             tile_valid;
    wire [1:0]                             tile_ready;
    wire [2*`BW_WUI_W-1:0]                 tile_info;
    wire [2*`BW_VTX_W-1:0]                 tile_vertex;
    wire [2*`BW_FLEN_W-1:0]                tile_col;
    wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    tile_data;
    wire [2*`BW_TILE_OUT*`BW_ACC_W-1:0]    tile_bias;
    wire [1:0]                             tile_iv_last;

    // Sink unused protection bits
    wire unused_axil_prot;
    assign unused_axil_prot = ^{s_axil_awprot, s_axil_arprot};

    // Route read beats and write acknowledgements by requester
    genvar requester;
    generate
        for (requester = 0; requester < `BW_NRD; requester = requester + 1) begin : g_rsp_hit
            assign rsp0_hit[requester] = rsp0_valid && (rsp0_req == requester);
            assign rsp1_hit[requester] = rsp1_valid && (rsp1_req == requester);
        end
        for (requester = 0; requester < `BW_NWR; requester = requester + 1) begin : g_wb_hit
            assign wb0_hit[requester] = wb0_valid && (wb0_req == requester);
            assign wb1_hit[requester] = wb1_valid && (wb1_req == requester);
        end
    endgenerate

    bw_host #(
        .KILL_COPIES (KILL_COPIES),
        .WIN_COPIES  (WIN_COPIES)
    ) u_host (
        .clk              (clk),
        .rst_n            (rst_n),
        .s_axil_awaddr    (s_axil_awaddr),
        .s_axil_awvalid   (s_axil_awvalid),
        .s_axil_awready   (s_axil_awready),
        .s_axil_wdata     (s_axil_wdata),
        .s_axil_wstrb     (s_axil_wstrb),
        .s_axil_wvalid    (s_axil_wvalid),
        .s_axil_wready    (s_axil_wready),
        .s_axil_bresp     (s_axil_bresp),
        .s_axil_bvalid    (s_axil_bvalid),
        .s_axil_bready    (s_axil_bready),
        .s_axil_araddr    (s_axil_araddr),
        .s_axil_arvalid   (s_axil_arvalid),
        .s_axil_arready   (s_axil_arready),
        .s_axil_rdata     (s_axil_rdata),
        .s_axil_rresp     (s_axil_rresp),
        .s_axil_rvalid    (s_axil_rvalid),
        .s_axil_rready    (s_axil_rready),
        .irq              (irq),
        .cfg_open         (cfg_open),
        .ctx_kill         (ctx_kill),
        .cfg_weight       (cfg_weight),
        .cfg_qos          (cfg_qos),
        .cfg_stream       (cfg_stream),
        .cfg_win_base     (cfg_win_base),
        .cfg_win_len      (cfg_win_len),
        .cfg_rd_rate      (cfg_rd_rate),
        .cfg_rd_depth     (cfg_rd_depth),
        .cfg_wr_rate      (cfg_wr_rate),
        .cfg_wr_depth     (cfg_wr_depth),
        .cfg_ring_base    (cfg_ring_base),
        .cfg_ring_size    (cfg_ring_size),
        .cfg_quantum      (cfg_quantum),
        .cfg_wu_cap       (cfg_wu_cap),
        .cfg_port_mask    (cfg_port_mask),
        .cfg_bank_mask0   (cfg_bank_mask0),
        .cfg_bank_mask1   (cfg_bank_mask1),
        .cfg_aging        (cfg_aging),
        .db_valid         (db_valid),
        .db_ctx           (db_ctx),
        .db_tail          (db_tail),
        .ring_head        (ring_head),
        .ctx_busy         (ctx_busy),
        .done_valid       (done_valid),
        .done_ctx         (done_ctx),
        .cq_room          (cq_room),
        .done_ring_idx    (done_ring_idx),
        .cmd_fault_valid  (cmd_fault_valid),
        .cmd_fault_ctx    (cmd_fault_ctx),
        .cmd_fault_code   (cmd_fault_code),
        .cmd_fault_addr   (cmd_fault_addr),
        .cmd_fault_layer  (cmd_fault_layer),
        .edge_fault_valid (edge_fault_valid),
        .edge_fault_ctx   (edge_fault_ctx),
        .edge_fault_code  (edge_fault_code),
        .edge_fault_addr  (edge_fault_addr),
        .mpu_fault_valid  (mpu_fault_valid),
        .mpu_fault_ctx    (mpu_fault_ctx),
        .mpu_fault_code   (mpu_fault_code),
        .mpu_fault_addr   (mpu_fault_addr),
        .mpu_fault_lane   (mpu_fault_lane),
        .rob0_fault_valid (rob0_fault_valid),
        .rob0_fault_ctx   (rob0_fault_ctx),
        .rob0_fault_code  (rob0_fault_code),
        .rob0_fault_addr  (rob0_fault_addr),
        .rob0_fault_req   (rob0_fault_req),
        .rob1_fault_valid (rob1_fault_valid),
        .rob1_fault_ctx   (rob1_fault_ctx),
        .rob1_fault_code  (rob1_fault_code),
        .rob1_fault_addr  (rob1_fault_addr),
        .rob1_fault_req   (rob1_fault_req),
        .ring_layer       (ring_layer),
        .plan_layer       (plan_layer),
        .cmd_idle         (cmd_idle),
        .edge_idle        (edge_idle),
        .gather_idle      (gather_idle),
        .agg_idle         (agg_idle),
        .pipe_idle        (pipe_idle),
        .comb_idle        (comb_idle),
        .post_idle        (post_idle),
        .mpu_idle         (mpu_idle),
        .marb_idle        (marb_idle),
        .rob0_idle        (rob0_idle),
        .rob1_idle        (rob1_idle),
        .m_wr_valid       (req_wr_valid[`BW_WR_HOST]),
        .m_wr_ready       (req_wr_ready[`BW_WR_HOST]),
        .m_wr_ctx         (req_wr_ctx[`BW_WR_HOST*`BW_CTX_W +: `BW_CTX_W]),
        .m_wr_offset      (req_wr_offset[`BW_WR_HOST*`BW_OFF_W +: `BW_OFF_W]),
        .m_wr_len         (req_wr_len[`BW_WR_HOST*`BW_WRLEN_W +: `BW_WRLEN_W]),
        .m_wr_tag         (req_wr_tag[`BW_WR_HOST*`BW_TAG_W +: `BW_TAG_W]),
        .m_wd_valid       (req_wd_valid[`BW_WR_HOST]),
        .m_wd_ready       (req_wd_ready[`BW_WR_HOST]),
        .m_wd_data        (req_wd_data[`BW_WR_HOST*`BW_DATA_W +: `BW_DATA_W]),
        .m_wd_strb        (req_wd_strb[`BW_WR_HOST*`BW_STRB_W +: `BW_STRB_W]),
        .m_wd_last        (req_wd_last[`BW_WR_HOST]),
        .s_wb0_valid      (wb0_hit[`BW_WR_HOST]),
        .s_wb0_ctx        (wb0_ctx),
        .s_wb0_tag        (wb0_tag),
        .s_wb0_err        (wb0_err),
        .s_wb1_valid      (wb1_hit[`BW_WR_HOST]),
        .s_wb1_ctx        (wb1_ctx),
        .s_wb1_tag        (wb1_tag),
        .s_wb1_err        (wb1_err)
    );

    bw_cmd u_cmd (
        .clk               (clk),
        .rst_n             (rst_n),
        .cfg_open          (cfg_open),
        .ctx_kill          (ctx_kill[KILL_CMD*`BW_NCTX+:`BW_NCTX]),
        .cfg_weight        (cfg_weight),
        .cfg_ring_base     (cfg_ring_base),
        .cfg_ring_size     (cfg_ring_size),
        .cfg_win_base      (cfg_win_base[WIN_CMD*WIN_BITS+:WIN_BITS]),
        .cfg_quantum       (cfg_quantum),
        .cfg_wu_cap        (cfg_wu_cap),
        .cfg_rd_rate       (cfg_rd_rate),
        .cfg_rd_depth      (cfg_rd_depth),
        .cfg_wr_rate       (cfg_wr_rate),
        .db_valid          (db_valid),
        .db_ctx            (db_ctx),
        .db_tail           (db_tail),
        .ring_head         (ring_head),
        .ctx_busy          (ctx_busy),
        .m_ring_rd_valid   (req_rd_valid[`BW_RD_RING]),
        .m_ring_rd_ready   (req_rd_ready[`BW_RD_RING]),
        .m_ring_rd_ctx     (req_rd_ctx[`BW_RD_RING*`BW_CTX_W +: `BW_CTX_W]),
        .m_ring_rd_win     (req_rd_win[`BW_RD_RING*2 +: 2]),
        .m_ring_rd_offset  (req_rd_offset[`BW_RD_RING*`BW_OFF_W +: `BW_OFF_W]),
        .m_ring_rd_two     (req_rd_two[`BW_RD_RING]),
        .m_ring_rd_tag     (req_rd_tag[`BW_RD_RING*`BW_TAG_W +: `BW_TAG_W]),
        .s_ring_rsp0_valid (rsp0_hit[`BW_RD_RING]),
        .s_ring_rsp0_ctx   (rsp0_ctx),
        .s_ring_rsp0_tag   (rsp0_tag),
        .s_ring_rsp0_beat  (rsp0_beat),
        .s_ring_rsp0_err   (rsp0_err),
        .s_ring_rsp0_data  (rsp0_data),
        .s_ring_rsp1_valid (rsp1_hit[`BW_RD_RING]),
        .s_ring_rsp1_ctx   (rsp1_ctx),
        .s_ring_rsp1_tag   (rsp1_tag),
        .s_ring_rsp1_beat  (rsp1_beat),
        .s_ring_rsp1_err   (rsp1_err),
        .s_ring_rsp1_data  (rsp1_data),
        .m_plan_rd_valid   (req_rd_valid[`BW_RD_PLAN]),
        .m_plan_rd_ready   (req_rd_ready[`BW_RD_PLAN]),
        .m_plan_rd_ctx     (req_rd_ctx[`BW_RD_PLAN*`BW_CTX_W +: `BW_CTX_W]),
        .m_plan_rd_win     (req_rd_win[`BW_RD_PLAN*2 +: 2]),
        .m_plan_rd_offset  (req_rd_offset[`BW_RD_PLAN*`BW_OFF_W +: `BW_OFF_W]),
        .m_plan_rd_two     (req_rd_two[`BW_RD_PLAN]),
        .m_plan_rd_tag     (req_rd_tag[`BW_RD_PLAN*`BW_TAG_W +: `BW_TAG_W]),
        .s_plan_rsp0_valid (rsp0_hit[`BW_RD_PLAN]),
        .s_plan_rsp0_ctx   (rsp0_ctx),
        .s_plan_rsp0_tag   (rsp0_tag),
        .s_plan_rsp0_beat  (rsp0_beat),
        .s_plan_rsp0_err   (rsp0_err),
        .s_plan_rsp0_data  (rsp0_data),
        .s_plan_rsp1_valid (rsp1_hit[`BW_RD_PLAN]),
        .s_plan_rsp1_ctx   (rsp1_ctx),
        .s_plan_rsp1_tag   (rsp1_tag),
        .s_plan_rsp1_beat  (rsp1_beat),
        .s_plan_rsp1_err   (rsp1_err),
        .s_plan_rsp1_data  (rsp1_data),
        .m_wu_valid        (wu_valid),
        .m_wu_ready        (wu_ready),
        .m_wu_info         (wu_info),
        .half_free         (half_free),
        .m_ivopen_valid    (ivopen_valid),
        .m_ivopen_half     (ivopen_half),
        .m_ivopen_info     (ivopen_info),
        .s_retire_valid    (retire_valid),
        .s_retire_ctx      (retire_ctx),
        .s_retire_est      (retire_est),
        .s_retire_bound    (retire_bound),
        .s_retire_cycles   (retire_cycles),
        .s_retire_charge   (wudone_info[`BW_WUI_CHARGE]),
        .s_retire_beats    (wudone_info[`BW_WUI_RD_BEATS]),
        .s_progress_ctx    (progress_ctx),
        .s_progress_done   (progress_done),
        .s_rows_valid      (rows_valid),
        .s_rows_info       (rows_info),
        .done_valid        (done_valid),
        .done_ctx          (done_ctx),
        .cq_room           (cq_room),
        .wr_debt           (wr_debt),
        .rd_avail          (rd_avail),
        .m_resv_valid      (resv_valid),
        .m_resv_ctx        (resv_ctx),
        .m_resv_beats      (resv_beats),
        .m_refund_valid    (refund_valid),
        .m_refund_ctx      (refund_ctx),
        .m_refund_left     (refund_left),
        .fault_valid       (cmd_fault_valid),
        .fault_ctx         (cmd_fault_ctx),
        .fault_code        (cmd_fault_code),
        .fault_addr        (cmd_fault_addr),
        .fault_layer       (cmd_fault_layer),
        .ring_layer        (ring_layer),
        .plan_layer        (plan_layer),
        .idle              (cmd_idle)
    );

    bw_edge u_edge (
        .clk              (clk),
        .rst_n            (rst_n),
        .ctx_kill         (ctx_kill[KILL_EDGE*`BW_NCTX+:`BW_NCTX]),
        .cfg_win_base     (cfg_win_base[WIN_EDGE*WIN_BITS+:WIN_BITS]),
        .s_wu_valid       (wu_valid),
        .s_wu_ready       (wu_ready),
        .s_wu_info        (wu_info),
        .m_rd_valid       (req_rd_valid[`BW_RD_EDGE]),
        .m_rd_ready       (req_rd_ready[`BW_RD_EDGE]),
        .m_rd_ctx         (req_rd_ctx[`BW_RD_EDGE*`BW_CTX_W +: `BW_CTX_W]),
        .m_rd_win         (req_rd_win[`BW_RD_EDGE*2 +: 2]),
        .m_rd_offset      (req_rd_offset[`BW_RD_EDGE*`BW_OFF_W +: `BW_OFF_W]),
        .m_rd_two         (req_rd_two[`BW_RD_EDGE]),
        .m_rd_tag         (req_rd_tag[`BW_RD_EDGE*`BW_TAG_W +: `BW_TAG_W]),
        .s_rsp0_valid     (rsp0_hit[`BW_RD_EDGE]),
        .s_rsp0_ctx       (rsp0_ctx),
        .s_rsp0_tag       (rsp0_tag),
        .s_rsp0_beat      (rsp0_beat),
        .s_rsp0_err       (rsp0_err),
        .s_rsp0_data      (rsp0_data),
        .s_rsp1_valid     (rsp1_hit[`BW_RD_EDGE]),
        .s_rsp1_ctx       (rsp1_ctx),
        .s_rsp1_tag       (rsp1_tag),
        .s_rsp1_beat      (rsp1_beat),
        .s_rsp1_err       (rsp1_err),
        .s_rsp1_data      (rsp1_data),
        .m_row_valid      (row_valid),
        .m_row_ready      (row_ready),
        .m_row_count      (row_count),
        .m_row_index      (row_index),
        .m_row_win_last   (row_win_last),
        .m_row_info       (row_info),
        .m_edge_valid     (edge_valid),
        .m_edge_ready     (edge_ready),
        .m_edge_marker    (edge_marker),
        .m_edge_drop      (edge_drop),
        .m_edge_windows   (edge_windows),
        .m_edge_count     (edge_count),
        .m_edge_src       (edge_src),
        .m_edge_dst       (edge_dst),
        .m_edge_coef      (edge_coef),
        .m_edge_self      (edge_self),
        .m_edge_run_first (edge_run_first),
        .m_edge_run_last  (edge_run_last),
        .m_edge_dst_first (edge_dst_first),
        .m_edge_dst_last  (edge_dst_last),
        .m_edge_win_last  (edge_win_last),
        .m_edge_info      (edge_info),
        .m_rows_valid     (rows_valid),
        .m_rows_info      (rows_info),
        .fault_valid      (edge_fault_valid),
        .fault_ctx        (edge_fault_ctx),
        .fault_code       (edge_fault_code),
        .fault_addr       (edge_fault_addr),
        .idle             (edge_idle)
    );

    bw_gather u_gather (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctx_kill          (ctx_kill[KILL_GATHER*`BW_NCTX+:`BW_NCTX]),
        .s_row_valid       (row_valid),
        .s_row_ready       (row_ready),
        .s_row_count       (row_count),
        .s_row_index       (row_index),
        .s_row_win_last    (row_win_last),
        .s_row_info        (row_info),
        .s_edge_valid      (edge_valid),
        .s_edge_ready      (edge_ready),
        .s_edge_marker     (edge_marker),
        .s_edge_drop       (edge_drop),
        .s_edge_windows    (edge_windows),
        .s_edge_count      (edge_count),
        .s_edge_src        (edge_src),
        .s_edge_dst        (edge_dst),
        .s_edge_coef       (edge_coef),
        .s_edge_self       (edge_self),
        .s_edge_run_first  (edge_run_first),
        .s_edge_run_last   (edge_run_last),
        .s_edge_dst_first  (edge_dst_first),
        .s_edge_dst_last   (edge_dst_last),
        .s_edge_win_last   (edge_win_last),
        .s_edge_info       (edge_info),
        .m_rd_valid        (req_rd_valid[`BW_RD_GATHER]),
        .m_rd_ready        (req_rd_ready[`BW_RD_GATHER]),
        .m_rd_ctx          (req_rd_ctx[`BW_RD_GATHER*`BW_CTX_W +: `BW_CTX_W]),
        .m_rd_win          (req_rd_win[`BW_RD_GATHER*2 +: 2]),
        .m_rd_offset       (req_rd_offset[`BW_RD_GATHER*`BW_OFF_W +: `BW_OFF_W]),
        .m_rd_two          (req_rd_two[`BW_RD_GATHER]),
        .m_rd_tag          (req_rd_tag[`BW_RD_GATHER*`BW_TAG_W +: `BW_TAG_W]),
        .s_rsp0_valid      (rsp0_hit[`BW_RD_GATHER]),
        .s_rsp0_ctx        (rsp0_ctx),
        .s_rsp0_tag        (rsp0_tag),
        .s_rsp0_beat       (rsp0_beat),
        .s_rsp0_err        (rsp0_err),
        .s_rsp0_data       (rsp0_data),
        .s_rsp1_valid      (rsp1_hit[`BW_RD_GATHER]),
        .s_rsp1_ctx        (rsp1_ctx),
        .s_rsp1_tag        (rsp1_tag),
        .s_rsp1_beat       (rsp1_beat),
        .s_rsp1_err        (rsp1_err),
        .s_rsp1_data       (rsp1_data),
        .m_feat_valid      (feat_valid),
        .m_feat_ready      (feat_ready),
        .m_feat_marker     (feat_marker),
        .m_feat_data       (feat_data),
        .m_feat_terms      (feat_terms),
        .m_feat_chunk      (feat_chunk),
        .m_feat_chunk_last (feat_chunk_last),
        .m_feat_src        (feat_src),
        .m_feat_dst        (feat_dst),
        .m_feat_coef       (feat_coef),
        .m_feat_self       (feat_self),
        .m_feat_run_first  (feat_run_first),
        .m_feat_run_last   (feat_run_last),
        .m_feat_dst_first  (feat_dst_first),
        .m_feat_dst_last   (feat_dst_last),
        .m_feat_info       (feat_info),
        .m_feat_pair       (feat_pair),
        .m_feat_pair_dst   (feat_pair_dst),
        .m_feat_pair_terms (feat_pair_terms),
        .m_feat_pair_dst_first(feat_pair_dst_first),
        .m_feat_pair_dst_last(feat_pair_dst_last),
        .m_feat_pair_run_last(feat_pair_run_last),
        .idle              (gather_idle)
    );

    bw_agg u_agg (
        .clk               (clk),
        .rst_n             (rst_n),
        .ctx_kill          (ctx_kill[KILL_AGG*`BW_NCTX+:`BW_NCTX]),
        .s_feat_valid      (feat_valid),
        .s_feat_ready      (feat_ready),
        .s_feat_marker     (feat_marker),
        .s_feat_data       (feat_data),
        .s_feat_terms      (feat_terms),
        .s_feat_chunk      (feat_chunk),
        .s_feat_chunk_last (feat_chunk_last),
        .s_feat_src        (feat_src),
        .s_feat_dst        (feat_dst),
        .s_feat_coef       (feat_coef),
        .s_feat_self       (feat_self),
        .s_feat_run_first  (feat_run_first),
        .s_feat_run_last   (feat_run_last),
        .s_feat_dst_first  (feat_dst_first),
        .s_feat_dst_last   (feat_dst_last),
        .s_feat_info       (feat_info),
        .s_feat_pair       (feat_pair),
        .s_feat_pair_dst   (feat_pair_dst),
        .s_feat_pair_terms (feat_pair_terms),
        .s_feat_pair_dst_first(feat_pair_dst_first),
        .s_feat_pair_dst_last(feat_pair_dst_last),
        .s_feat_pair_run_last(feat_pair_run_last),
        .m_pw_valid        (pw_valid),
        .m_pw_ready        (pw_ready),
        .m_pw_half         (pw_half),
        .m_pw_ctx          (pw_ctx),
        .m_pw_vertex       (pw_vertex),
        .m_pw_first        (pw_first),
        .m_pw_mask         (pw_mask),
        .m_pw_data         (pw_data),
        .m_pw_final        (pw_final),
        .m_pw_count        (pw_count),
        .m_pw_pair         (pw_pair),
        .m_pw_pair_vertex  (pw_pair_vertex),
        .m_pw_pair_final   (pw_pair_final),
        .m_pw_pair_count   (pw_pair_count),
        .m_pr_valid        (pr_valid),
        .m_pr_ready        (pr_ready),
        .m_pr_half         (pr_half),
        .m_pr_ctx          (pr_ctx),
        .m_pr_vertex       (pr_vertex),
        .m_pr_first        (pr_first),
        .m_pr_pair         (pr_pair),
        .m_pr_pair_vertex  (pr_pair_vertex),
        .s_pr_valid        (pr_rvalid),
        .s_pr_data         (pr_rdata),
        .m_wudone_valid    (wudone_valid),
        .m_wudone_info     (wudone_info),
        .m_retire_valid    (retire_valid),
        .m_retire_ctx      (retire_ctx),
        .m_retire_est      (retire_est),
        .m_retire_bound    (retire_bound),
        .m_retire_cycles   (retire_cycles),
        .m_progress_ctx    (progress_ctx),
        .m_progress_done   (progress_done),
        .idle              (agg_idle)
    );

    // Chained layers: hidden rows from bw_post into the half, then the second pass
    wire [1:0]                        cr_hidden;
    wire [1:0]                        tile_pass;
    wire                              hw_valid;
    wire                              hw_ready;
    wire                              hw_half;
    wire [`BW_CTX_W-1:0]              hw_ctx;
    wire [`BW_VOFF_W-1:0]             hw_vertex;
    wire [`BW_VOFF_W-1:0]             hw_first;
    wire [`BW_TILE_OUT/16-1:0]        hw_mask;
    wire [`BW_TILE_OUT*`BW_ACC_W-1:0] hw_data;
    wire                              hdone_valid;
    wire                              hdone_half;

    bw_pipe u_pipe (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctx_kill        (ctx_kill[KILL_PIPE*`BW_NCTX+:`BW_NCTX]),
        .half_free       (half_free),
        .s_ivopen_valid  (ivopen_valid),
        .s_ivopen_half   (ivopen_half),
        .s_ivopen_info   (ivopen_info),
        .s_pw_valid      (pw_valid),
        .s_pw_ready      (pw_ready),
        .s_pw_half       (pw_half),
        .s_pw_ctx        (pw_ctx),
        .s_pw_vertex     (pw_vertex),
        .s_pw_first      (pw_first),
        .s_pw_mask       (pw_mask),
        .s_pw_data       (pw_data),
        .s_pw_final      (pw_final),
        .s_pw_count      (pw_count),
        .s_pw_pair       (pw_pair),
        .s_pw_pair_vertex(pw_pair_vertex),
        .s_pw_pair_final (pw_pair_final),
        .s_pw_pair_count (pw_pair_count),
        .s_pr_valid      (pr_valid),
        .s_pr_ready      (pr_ready),
        .s_pr_half       (pr_half),
        .s_pr_ctx        (pr_ctx),
        .s_pr_vertex     (pr_vertex),
        .s_pr_first      (pr_first),
        .s_pr_pair       (pr_pair),
        .s_pr_pair_vertex(pr_pair_vertex),
        .m_pr_valid      (pr_rvalid),
        .m_pr_data       (pr_rdata),
        .s_wudone_valid  (wudone_valid),
        .s_wudone_info   (wudone_info),
        .m_iv_valid      (iv_valid),
        .m_iv_ready      (iv_ready),
        .m_iv_half       (iv_half),
        .m_iv_info       (iv_info),
        .s_cr_valid      (cr_valid),
        .s_cr_ready      (cr_ready),
        .s_cr_half       (cr_half),
        .s_cr_vertex     (cr_vertex),
        .s_cr_group      (cr_group),
        .s_cr_hidden     (cr_hidden),
        .m_cr_valid      (cr_rvalid),
        .m_cr_data       (cr_rdata),
        .m_cr_data_upper (cr_rdata_upper),
        .m_cr_count      (cr_count),
        .s_release_valid (release_valid),
        .s_release_half  (release_half),
        .s_hw_valid      (hw_valid),
        .s_hw_ready      (hw_ready),
        .s_hw_half       (hw_half),
        .s_hw_ctx        (hw_ctx),
        .s_hw_vertex     (hw_vertex),
        .s_hw_first      (hw_first),
        .s_hw_mask       (hw_mask),
        .s_hw_data       (hw_data),
        .idle            (pipe_idle)
    );

    bw_comb u_comb (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctx_kill        (ctx_kill[KILL_COMB*`BW_NCTX+:`BW_NCTX]),
        .s_ivopen_valid  (ivopen_valid),
        .s_ivopen_half   (ivopen_half),
        .s_ivopen_info   (ivopen_info),
        .s_iv_valid      (iv_valid),
        .s_iv_ready      (iv_ready),
        .s_iv_half       (iv_half),
        .s_iv_info       (iv_info),
        .m_cr_valid      (cr_valid),
        .m_cr_ready      (cr_ready),
        .m_cr_half       (cr_half),
        .m_cr_vertex     (cr_vertex),
        .m_cr_group      (cr_group),
        .m_cr_hidden     (cr_hidden),
        .s_cr_valid      (cr_rvalid),
        .s_cr_data       (cr_rdata),
        .s_cr_data_upper (cr_rdata_upper),
        .s_cr_count      (cr_count),
        .m_release_valid (release_valid),
        .m_release_half  (release_half),
        .s_hdone_valid   (hdone_valid),
        .s_hdone_half    (hdone_half),
        .rd_avail        (rd_avail),
        .m_rd_valid      (req_rd_valid[`BW_RD_COMB]),
        .m_rd_ready      (req_rd_ready[`BW_RD_COMB]),
        .m_rd_ctx        (req_rd_ctx[`BW_RD_COMB*`BW_CTX_W +: `BW_CTX_W]),
        .m_rd_win        (req_rd_win[`BW_RD_COMB*2 +: 2]),
        .m_rd_offset     (req_rd_offset[`BW_RD_COMB*`BW_OFF_W +: `BW_OFF_W]),
        .m_rd_two        (req_rd_two[`BW_RD_COMB]),
        .m_rd_tag        (req_rd_tag[`BW_RD_COMB*`BW_TAG_W +: `BW_TAG_W]),
        .s_rsp0_valid    (rsp0_hit[`BW_RD_COMB]),
        .s_rsp0_ctx      (rsp0_ctx),
        .s_rsp0_tag      (rsp0_tag),
        .s_rsp0_beat     (rsp0_beat),
        .s_rsp0_err      (rsp0_err),
        .s_rsp0_data     (rsp0_data),
        .s_rsp1_valid    (rsp1_hit[`BW_RD_COMB]),
        .s_rsp1_ctx      (rsp1_ctx),
        .s_rsp1_tag      (rsp1_tag),
        .s_rsp1_beat     (rsp1_beat),
        .s_rsp1_err      (rsp1_err),
        .s_rsp1_data     (rsp1_data),
        .m_tile_valid    (tile_valid),
        .m_tile_ready    (tile_ready),
        .m_tile_info     (tile_info),
        .m_tile_vertex   (tile_vertex),
        .m_tile_col      (tile_col),
        .m_tile_data     (tile_data),
        .m_tile_bias     (tile_bias),
        .m_tile_iv_last  (tile_iv_last),
        .m_tile_pass     (tile_pass),
        .idle            (comb_idle)
    );

    bw_post u_post (
        .clk             (clk),
        .rst_n           (rst_n),
        .ctx_kill        (ctx_kill[KILL_POST*`BW_NCTX+:`BW_NCTX]),
        .wr_debt         (wr_debt),
        .s_tile_valid    (tile_valid),
        .s_tile_ready    (tile_ready),
        .s_tile_info     (tile_info),
        .s_tile_vertex   (tile_vertex),
        .s_tile_col      (tile_col),
        .s_tile_data     (tile_data),
        .s_tile_bias     (tile_bias),
        .s_tile_iv_last  (tile_iv_last),
        .s_tile_pass     (tile_pass),
        .m_wr_valid      (req_wr_valid[`BW_WR_POST]),
        .m_wr_ready      (req_wr_ready[`BW_WR_POST]),
        .m_wr_ctx        (req_wr_ctx[`BW_WR_POST*`BW_CTX_W +: `BW_CTX_W]),
        .m_wr_offset     (req_wr_offset[`BW_WR_POST*`BW_OFF_W +: `BW_OFF_W]),
        .m_wr_len        (req_wr_len[`BW_WR_POST*`BW_WRLEN_W +: `BW_WRLEN_W]),
        .m_wr_tag        (req_wr_tag[`BW_WR_POST*`BW_TAG_W +: `BW_TAG_W]),
        .m_wd_valid      (req_wd_valid[`BW_WR_POST]),
        .m_wd_ready      (req_wd_ready[`BW_WR_POST]),
        .m_wd_data       (req_wd_data[`BW_WR_POST*`BW_DATA_W +: `BW_DATA_W]),
        .m_wd_strb       (req_wd_strb[`BW_WR_POST*`BW_STRB_W +: `BW_STRB_W]),
        .m_wd_last       (req_wd_last[`BW_WR_POST]),
        .s_wb0_valid     (wb0_hit[`BW_WR_POST]),
        .s_wb0_ctx       (wb0_ctx),
        .s_wb0_tag       (wb0_tag),
        .s_wb0_err       (wb0_err),
        .s_wb1_valid     (wb1_hit[`BW_WR_POST]),
        .s_wb1_ctx       (wb1_ctx),
        .s_wb1_tag       (wb1_tag),
        .s_wb1_err       (wb1_err),
        .m_hw_valid      (hw_valid),
        .m_hw_ready      (hw_ready),
        .m_hw_half       (hw_half),
        .m_hw_ctx        (hw_ctx),
        .m_hw_vertex     (hw_vertex),
        .m_hw_first      (hw_first),
        .m_hw_mask       (hw_mask),
        .m_hw_data       (hw_data),
        .m_hdone_valid   (hdone_valid),
        .m_hdone_half    (hdone_half),
        .m_done_valid    (done_valid),
        .m_done_ctx      (done_ctx),
        .m_done_ring_idx (done_ring_idx),
        .idle            (post_idle)
    );

    bw_mpu u_mpu (
        .clk          (clk),
        .rst_n        (rst_n),
        .ctx_kill     (ctx_kill[KILL_MPU*`BW_NCTX+:`BW_NCTX]),
        .cfg_qos      (cfg_qos),
        .cfg_stream   (cfg_stream),
        .cfg_win_base (cfg_win_base[WIN_MPU*WIN_BITS+:WIN_BITS]),
        .cfg_win_len  (cfg_win_len),
        .s_rd_valid   (req_rd_valid),
        .s_rd_ready   (req_rd_ready),
        .s_rd_ctx     (req_rd_ctx),
        .s_rd_win     (req_rd_win),
        .s_rd_offset  (req_rd_offset),
        .s_rd_two     (req_rd_two),
        .s_rd_tag     (req_rd_tag),
        .s_wr_valid   (req_wr_valid),
        .s_wr_ready   (req_wr_ready),
        .s_wr_ctx     (req_wr_ctx),
        .s_wr_offset  (req_wr_offset),
        .s_wr_len     (req_wr_len),
        .s_wr_tag     (req_wr_tag),
        .s_wd_valid   (req_wd_valid),
        .s_wd_ready   (req_wd_ready),
        .s_wd_data    (req_wd_data),
        .s_wd_strb    (req_wd_strb),
        .s_wd_last    (req_wd_last),
        .m_rd_valid   (chk_rd_valid),
        .m_rd_ready   (chk_rd_ready),
        .m_rd_ctx     (chk_rd_ctx),
        .m_rd_addr    (chk_rd_addr),
        .m_rd_two     (chk_rd_two),
        .m_rd_tag     (chk_rd_tag),
        .m_rd_qos     (chk_rd_qos),
        .m_rd_stream  (chk_rd_stream),
        .m_wr_valid   (chk_wr_valid),
        .m_wr_ready   (chk_wr_ready),
        .m_wr_ctx     (chk_wr_ctx),
        .m_wr_addr    (chk_wr_addr),
        .m_wr_len     (chk_wr_len),
        .m_wr_tag     (chk_wr_tag),
        .m_wr_qos     (chk_wr_qos),
        .m_wr_stream  (chk_wr_stream),
        .m_wd_valid   (chk_wd_valid),
        .m_wd_ready   (chk_wd_ready),
        .m_wd_data    (chk_wd_data),
        .m_wd_strb    (chk_wd_strb),
        .m_wd_last    (chk_wd_last),
        .fault_valid  (mpu_fault_valid),
        .fault_ctx    (mpu_fault_ctx),
        .fault_code   (mpu_fault_code),
        .fault_addr   (mpu_fault_addr),
        .fault_lane   (mpu_fault_lane),
        .idle         (mpu_idle)
    );

    bw_marb u_marb (
        .clk            (clk),
        .rst_n          (rst_n),
        .ctx_kill       (ctx_kill[KILL_MARB*`BW_NCTX+:`BW_NCTX]),
        .cfg_open       (cfg_open),
        .cfg_rd_rate    (cfg_rd_rate),
        .cfg_rd_depth   (cfg_rd_depth),
        .cfg_wr_rate    (cfg_wr_rate),
        .cfg_wr_depth   (cfg_wr_depth),
        .cfg_port_mask  (cfg_port_mask),
        .cfg_bank_mask0 (cfg_bank_mask0),
        .cfg_bank_mask1 (cfg_bank_mask1),
        .cfg_aging      (cfg_aging),
        .s_resv_valid   (resv_valid),
        .s_resv_ctx     (resv_ctx),
        .s_resv_beats   (resv_beats),
        .s_refund_valid (refund_valid),
        .s_refund_ctx   (refund_ctx),
        .s_refund_left  (refund_left),
        .s_rd_valid     (chk_rd_valid),
        .s_rd_ready     (chk_rd_ready),
        .s_rd_ctx       (chk_rd_ctx),
        .s_rd_addr      (chk_rd_addr),
        .s_rd_two       (chk_rd_two),
        .s_rd_tag       (chk_rd_tag),
        .s_rd_qos       (chk_rd_qos),
        .s_rd_stream    (chk_rd_stream),
        .s_wr_valid     (chk_wr_valid),
        .s_wr_ready     (chk_wr_ready),
        .s_wr_ctx       (chk_wr_ctx),
        .s_wr_addr      (chk_wr_addr),
        .s_wr_len       (chk_wr_len),
        .s_wr_tag       (chk_wr_tag),
        .s_wr_qos       (chk_wr_qos),
        .s_wr_stream    (chk_wr_stream),
        .s_wd_valid     (chk_wd_valid),
        .s_wd_ready     (chk_wd_ready),
        .s_wd_data      (chk_wd_data),
        .s_wd_strb      (chk_wd_strb),
        .s_wd_last      (chk_wd_last),
        .m_ar0_valid    (ar0_valid),
        .m_ar0_ready    (ar0_ready),
        .m_ar0_addr     (ar0_addr),
        .m_ar0_two      (ar0_two),
        .m_ar0_ctx      (ar0_ctx),
        .m_ar0_req      (ar0_req),
        .m_ar0_tag      (ar0_tag),
        .m_ar0_qos      (ar0_qos),
        .m_ar0_stream   (ar0_stream),
        .m_aw0_valid    (aw0_valid),
        .m_aw0_ready    (aw0_ready),
        .m_aw0_addr     (aw0_addr),
        .m_aw0_len      (aw0_len),
        .m_aw0_ctx      (aw0_ctx),
        .m_aw0_req      (aw0_req),
        .m_aw0_tag      (aw0_tag),
        .m_aw0_qos      (aw0_qos),
        .m_aw0_stream   (aw0_stream),
        .m_w0_valid     (w0_valid),
        .m_w0_ready     (w0_ready),
        .m_w0_data      (w0_data),
        .m_w0_strb      (w0_strb),
        .m_w0_last      (w0_last),
        .m_ar1_valid    (ar1_valid),
        .m_ar1_ready    (ar1_ready),
        .m_ar1_addr     (ar1_addr),
        .m_ar1_two      (ar1_two),
        .m_ar1_ctx      (ar1_ctx),
        .m_ar1_req      (ar1_req),
        .m_ar1_tag      (ar1_tag),
        .m_ar1_qos      (ar1_qos),
        .m_ar1_stream   (ar1_stream),
        .m_aw1_valid    (aw1_valid),
        .m_aw1_ready    (aw1_ready),
        .m_aw1_addr     (aw1_addr),
        .m_aw1_len      (aw1_len),
        .m_aw1_ctx      (aw1_ctx),
        .m_aw1_req      (aw1_req),
        .m_aw1_tag      (aw1_tag),
        .m_aw1_qos      (aw1_qos),
        .m_aw1_stream   (aw1_stream),
        .m_w1_valid     (w1_valid),
        .m_w1_ready     (w1_ready),
        .m_w1_data      (w1_data),
        .m_w1_strb      (w1_strb),
        .m_w1_last      (w1_last),
        .rd_avail       (rd_avail),
        .wr_debt        (wr_debt),
        .idle           (marb_idle)
    );

    bw_rob u_rob0 (
        .clk           (clk),
        .rst_n         (rst_n),
        .ctx_kill      (ctx_kill[KILL_ROB0*`BW_NCTX+:`BW_NCTX]),
        .s_ar_valid    (ar0_valid),
        .s_ar_ready    (ar0_ready),
        .s_ar_addr     (ar0_addr),
        .s_ar_two      (ar0_two),
        .s_ar_ctx      (ar0_ctx),
        .s_ar_req      (ar0_req),
        .s_ar_tag      (ar0_tag),
        .s_ar_qos      (ar0_qos),
        .s_ar_stream   (ar0_stream),
        .s_aw_valid    (aw0_valid),
        .s_aw_ready    (aw0_ready),
        .s_aw_addr     (aw0_addr),
        .s_aw_len      (aw0_len),
        .s_aw_ctx      (aw0_ctx),
        .s_aw_req      (aw0_req),
        .s_aw_tag      (aw0_tag),
        .s_aw_qos      (aw0_qos),
        .s_aw_stream   (aw0_stream),
        .s_w_valid     (w0_valid),
        .s_w_ready     (w0_ready),
        .s_w_data      (w0_data),
        .s_w_strb      (w0_strb),
        .s_w_last      (w0_last),
        .m_axi_awid    (m_axi0_awid),
        .m_axi_awaddr  (m_axi0_awaddr),
        .m_axi_awlen   (m_axi0_awlen),
        .m_axi_awsize  (m_axi0_awsize),
        .m_axi_awburst (m_axi0_awburst),
        .m_axi_awcache (m_axi0_awcache),
        .m_axi_awprot  (m_axi0_awprot),
        .m_axi_awqos   (m_axi0_awqos),
        .m_axi_awuser  (m_axi0_awuser),
        .m_axi_awvalid (m_axi0_awvalid),
        .m_axi_awready (m_axi0_awready),
        .m_axi_wdata   (m_axi0_wdata),
        .m_axi_wstrb   (m_axi0_wstrb),
        .m_axi_wlast   (m_axi0_wlast),
        .m_axi_wvalid  (m_axi0_wvalid),
        .m_axi_wready  (m_axi0_wready),
        .m_axi_bid     (m_axi0_bid),
        .m_axi_bresp   (m_axi0_bresp),
        .m_axi_bvalid  (m_axi0_bvalid),
        .m_axi_bready  (m_axi0_bready),
        .m_axi_arid    (m_axi0_arid),
        .m_axi_araddr  (m_axi0_araddr),
        .m_axi_arlen   (m_axi0_arlen),
        .m_axi_arsize  (m_axi0_arsize),
        .m_axi_arburst (m_axi0_arburst),
        .m_axi_arcache (m_axi0_arcache),
        .m_axi_arprot  (m_axi0_arprot),
        .m_axi_arqos   (m_axi0_arqos),
        .m_axi_aruser  (m_axi0_aruser),
        .m_axi_arvalid (m_axi0_arvalid),
        .m_axi_arready (m_axi0_arready),
        .m_axi_rid     (m_axi0_rid),
        .m_axi_rdata   (m_axi0_rdata),
        .m_axi_rresp   (m_axi0_rresp),
        .m_axi_rlast   (m_axi0_rlast),
        .m_axi_rvalid  (m_axi0_rvalid),
        .m_axi_rready  (m_axi0_rready),
        .m_rsp_valid   (rsp0_valid),
        .m_rsp_req     (rsp0_req),
        .m_rsp_ctx     (rsp0_ctx),
        .m_rsp_tag     (rsp0_tag),
        .m_rsp_beat    (rsp0_beat),
        .m_rsp_err     (rsp0_err),
        .m_rsp_data    (rsp0_data),
        .m_wb_valid    (wb0_valid),
        .m_wb_req      (wb0_req),
        .m_wb_ctx      (wb0_ctx),
        .m_wb_tag      (wb0_tag),
        .m_wb_err      (wb0_err),
        .fault_valid   (rob0_fault_valid),
        .fault_ctx     (rob0_fault_ctx),
        .fault_code    (rob0_fault_code),
        .fault_addr    (rob0_fault_addr),
        .fault_req     (rob0_fault_req),
        .idle          (rob0_idle)
    );

    bw_rob u_rob1 (
        .clk           (clk),
        .rst_n         (rst_n),
        .ctx_kill      (ctx_kill[KILL_ROB1*`BW_NCTX+:`BW_NCTX]),
        .s_ar_valid    (ar1_valid),
        .s_ar_ready    (ar1_ready),
        .s_ar_addr     (ar1_addr),
        .s_ar_two      (ar1_two),
        .s_ar_ctx      (ar1_ctx),
        .s_ar_req      (ar1_req),
        .s_ar_tag      (ar1_tag),
        .s_ar_qos      (ar1_qos),
        .s_ar_stream   (ar1_stream),
        .s_aw_valid    (aw1_valid),
        .s_aw_ready    (aw1_ready),
        .s_aw_addr     (aw1_addr),
        .s_aw_len      (aw1_len),
        .s_aw_ctx      (aw1_ctx),
        .s_aw_req      (aw1_req),
        .s_aw_tag      (aw1_tag),
        .s_aw_qos      (aw1_qos),
        .s_aw_stream   (aw1_stream),
        .s_w_valid     (w1_valid),
        .s_w_ready     (w1_ready),
        .s_w_data      (w1_data),
        .s_w_strb      (w1_strb),
        .s_w_last      (w1_last),
        .m_axi_awid    (m_axi1_awid),
        .m_axi_awaddr  (m_axi1_awaddr),
        .m_axi_awlen   (m_axi1_awlen),
        .m_axi_awsize  (m_axi1_awsize),
        .m_axi_awburst (m_axi1_awburst),
        .m_axi_awcache (m_axi1_awcache),
        .m_axi_awprot  (m_axi1_awprot),
        .m_axi_awqos   (m_axi1_awqos),
        .m_axi_awuser  (m_axi1_awuser),
        .m_axi_awvalid (m_axi1_awvalid),
        .m_axi_awready (m_axi1_awready),
        .m_axi_wdata   (m_axi1_wdata),
        .m_axi_wstrb   (m_axi1_wstrb),
        .m_axi_wlast   (m_axi1_wlast),
        .m_axi_wvalid  (m_axi1_wvalid),
        .m_axi_wready  (m_axi1_wready),
        .m_axi_bid     (m_axi1_bid),
        .m_axi_bresp   (m_axi1_bresp),
        .m_axi_bvalid  (m_axi1_bvalid),
        .m_axi_bready  (m_axi1_bready),
        .m_axi_arid    (m_axi1_arid),
        .m_axi_araddr  (m_axi1_araddr),
        .m_axi_arlen   (m_axi1_arlen),
        .m_axi_arsize  (m_axi1_arsize),
        .m_axi_arburst (m_axi1_arburst),
        .m_axi_arcache (m_axi1_arcache),
        .m_axi_arprot  (m_axi1_arprot),
        .m_axi_arqos   (m_axi1_arqos),
        .m_axi_aruser  (m_axi1_aruser),
        .m_axi_arvalid (m_axi1_arvalid),
        .m_axi_arready (m_axi1_arready),
        .m_axi_rid     (m_axi1_rid),
        .m_axi_rdata   (m_axi1_rdata),
        .m_axi_rresp   (m_axi1_rresp),
        .m_axi_rlast   (m_axi1_rlast),
        .m_axi_rvalid  (m_axi1_rvalid),
        .m_axi_rready  (m_axi1_rready),
        .m_rsp_valid   (rsp1_valid),
        .m_rsp_req     (rsp1_req),
        .m_rsp_ctx     (rsp1_ctx),
        .m_rsp_tag     (rsp1_tag),
        .m_rsp_beat    (rsp1_beat),
        .m_rsp_err     (rsp1_err),
        .m_rsp_data    (rsp1_data),
        .m_wb_valid    (wb1_valid),
        .m_wb_req      (wb1_req),
        .m_wb_ctx      (wb1_ctx),
        .m_wb_tag      (wb1_tag),
        .m_wb_err      (wb1_err),
        .fault_valid   (rob1_fault_valid),
        .fault_ctx     (rob1_fault_ctx),
        .fault_code    (rob1_fault_code),
        .fault_addr    (rob1_fault_addr),
        .fault_req     (rob1_fault_req),
        .idle          (rob1_idle)
    );

endmodule
