/* Butwal-GNN registers and descriptors */

#ifndef BW_REGS_H
#define BW_REGS_H

#include <stdint.h>

#define BW_NUM_CTX              8u
#define BW_ID_VALUE             0x42570100u

/* Global registers */
#define BW_REG_ID               0x0000u
#define BW_REG_QUIESCE          0x0004u
#define BW_REG_QSTATUS          0x0008u
#define BW_REG_QUANTUM          0x000Cu
#define BW_REG_WU_CAP           0x0010u
#define BW_REG_PORT_MASK        0x0014u
#define BW_REG_BANK_MASK0       0x0018u
#define BW_REG_BANK_MASK1       0x001Cu
#define BW_REG_AGING            0x0020u
#define BW_REG_IRQ_STATUS       0x0028u

#define BW_QUIESCE_REQ          (1u << 0)
#define BW_QSTATUS_CTX_MASK     0x000000FFu
#define BW_QSTATUS_ALL_IDLE     (1u << 8)
#define BW_QSTATUS_RESET        0x000001FFu
#define BW_QUANTUM_MASK         0x0000FFFFu
#define BW_QUANTUM_MIN          1u
#define BW_WU_CAP_MASK          0x00001FFFu
#define BW_WU_CAP_MIN           16u
#define BW_WU_CAP_MAX           4096u
#define BW_AGING_MASK           0x0000FFFFu
#define BW_IRQ_STATUS_MASK      0x000000FFu

/* Reset values */
#define BW_QUANTUM_RESET        1024u
#define BW_WU_CAP_RESET         4096u
#define BW_PORT_MASK_RESET      0x00000001u
#define BW_BANK_MASK0_RESET     0x00000002u
#define BW_BANK_MASK1_RESET     0x00000004u
#define BW_AGING_RESET          512u

/* Context register blocks */
#define BW_CTX_BASE             0x1000u
#define BW_CTX_STRIDE           0x0100u
#define BW_CTX_REG(ctx, offset) (BW_CTX_BASE + BW_CTX_STRIDE * (uint32_t)(ctx) + (uint32_t)(offset))

#define BW_CREG_CTRL            0x00u
#define BW_CREG_STATUS          0x04u
#define BW_CREG_DONE_COUNT      0x08u
#define BW_CREG_FAULT           0x0Cu
#define BW_CREG_FAULT_ADDR_LO   0x10u
#define BW_CREG_FAULT_ADDR_HI   0x14u
#define BW_CREG_SCHED           0x18u
#define BW_CREG_STREAM          0x1Cu
#define BW_CREG_WIN_BASE_LO(w)  (0x20u + 0x10u * (uint32_t)(w))
#define BW_CREG_WIN_BASE_HI(w)  (0x24u + 0x10u * (uint32_t)(w))
#define BW_CREG_WIN_LEN(w)      (0x28u + 0x10u * (uint32_t)(w))
#define BW_CREG_RD_TB           0x60u
#define BW_CREG_WR_TB           0x64u
#define BW_CREG_RING_BASE       0x68u
#define BW_CREG_RING_SIZE       0x6Cu
#define BW_CREG_RING_TAIL       0x70u
#define BW_CREG_RING_HEAD       0x74u
#define BW_CREG_CQ_BASE         0x78u
#define BW_CREG_CQ_SIZE         0x7Cu
#define BW_CREG_IRQ             0x80u
#define BW_CREG_IRQ_EN          0x84u

/* CTRL */
#define BW_CTRL_ENABLE          (1u << 0)
#define BW_CTRL_ABORT           (1u << 1)

/* STATUS */
#define BW_STATUS_OPEN          (1u << 0)
#define BW_STATUS_KILLED        (1u << 1)
#define BW_STATUS_QUIESCED      (1u << 2)
#define BW_STATUS_BUSY          (1u << 3)
#define BW_STATUS_FAULT_SHIFT   8u
#define BW_STATUS_FAULT_MASK    0x0000FF00u
#define BW_STATUS_RESET         0x00000004u

/* FAULT, FAULT_ADDR_HI */
#define BW_FAULT_CODE_MASK      0x000000FFu
#define BW_FAULT_ADDR_HI_MASK   0x0000FFFFu

/* SCHED */
#define BW_SCHED_WEIGHT_SHIFT   0u
#define BW_SCHED_WEIGHT_MASK    0x000000FFu
#define BW_SCHED_QOS_SHIFT      8u
#define BW_SCHED_QOS_MASK       0x00000F00u
#define BW_SCHED_RESET          0x00000001u

/* STREAM */
#define BW_STREAM_ID_MASK       0x0000FFFFu

/* Windows, in 64-byte granules */
#define BW_WIN_GRAPH            0u
#define BW_WIN_FEAT_IN          1u
#define BW_WIN_WEIGHTS          2u
#define BW_WIN_FEAT_OUT         3u
#define BW_NUM_WIN              4u
#define BW_GRANULE_BYTES        64u
#define BW_WIN_BASE_LO_MASK     0xFFFFFFC0u
#define BW_WIN_BASE_HI_MASK     0x000003FFu

/* RD_TB, WR_TB */
#define BW_TB_RATE_SHIFT        0u
#define BW_TB_RATE_MASK         0x0000003Fu
#define BW_TB_DEPTH_SHIFT       16u
#define BW_TB_DEPTH_MASK        0xFFFF0000u
#define BW_RD_TB_DEPTH_MIN      32u
#define BW_TB_RESET             0x02000010u

/* Ring and completion queue */
#define BW_RING_BASE_MASK       0xFFFFFFC0u
#define BW_RING_INDEX_MASK      0x0000FFFFu
#define BW_RING_SIZE_RESET      1u
#define BW_CQ_BASE_MASK         0xFFFFFFC0u
#define BW_CQ_SIZE_RESET        1u

/* IRQ, IRQ_EN */
#define BW_IRQ_PENDING          (1u << 0)
#define BW_IRQ_EN_ENABLE        (1u << 0)
#define BW_IRQ_EN_RESET         0x00000001u

/* Descriptor: sixteen little-endian words */
#define BW_DESC_BYTES           64u
#define BW_DESC_WORDS           16u

#define BW_D0_AGG_SHIFT         0u
#define BW_D0_AGG_MASK          0x00000007u
#define BW_D0_FMT               (1u << 4)
#define BW_D0_SELF_LOOP         (1u << 5)
#define BW_D0_MLP_NEXT          (1u << 6)
#define BW_D0_SAMPLED           (1u << 7)
#define BW_D0_READOUT_SHIFT     8u
#define BW_D0_READOUT_MASK      0x00000300u
#define BW_D0_ACT               (1u << 10)
#define BW_D0_CHAINED           (1u << 11)
#define BW_D0_SAMPLES_SHIFT     16u
#define BW_D0_SAMPLES_MASK      0x00FF0000u
#define BW_D0_RSV_MASK          0xFF00F008u

#define BW_D1_NV_SHIFT          0u
#define BW_D1_NV_MASK           0x00FFFFFFu
#define BW_D1_AGG_SHIFT_SHIFT   24u
#define BW_D1_AGG_SHIFT_MASK    0x3F000000u
#define BW_D1_RSV_MASK          0xC0000000u

#define BW_D2_FLEN_IN_SHIFT     0u
#define BW_D2_FLEN_IN_MASK      0x000007FFu
#define BW_D2_OUT_SHIFT_SHIFT   11u
#define BW_D2_OUT_SHIFT_MASK    0x0000F800u
#define BW_D2_FLEN_OUT_SHIFT    16u
#define BW_D2_FLEN_OUT_MASK     0x07FF0000u
#define BW_D2_RSV_MASK          0xF8000000u

#define BW_D3_HIDDEN_SHIFT      0u
#define BW_D3_HIDDEN_MASK       0x000007FFu
#define BW_D3_SELF_WEIGHT_SHIFT 16u
#define BW_D3_SELF_WEIGHT_MASK  0xFFFF0000u
#define BW_D3_RSV_MASK          0x0000F800u

#define BW_D4_AGG_MULT_SHIFT    0u
#define BW_D4_AGG_MULT_MASK     0x0000FFFFu
#define BW_D4_OUT_MULT_SHIFT    16u
#define BW_D4_OUT_MULT_MASK     0xFFFF0000u

#define BW_D5_RO_FIRST_MASK     0x00FFFFFFu
#define BW_D5_RSV_MASK          0xFF000000u
#define BW_D6_RO_LAST_MASK      0x00FFFFFFu
#define BW_D6_RSV_MASK          0xFF000000u

#define BW_DW_COLPTR            7u
#define BW_DW_ROWIDX            8u
#define BW_DW_COEF              9u
#define BW_DW_SIDX              9u
#define BW_DW_SELFCOEF          10u
#define BW_DW_X_IN              11u
#define BW_DW_W                 12u
#define BW_DW_BIAS              13u
#define BW_DW_X_OUT             14u
#define BW_DW_RO_PTR            15u

/* Descriptor limits and alignment */
#define BW_FLEN_MAX             1024u
#define BW_SAMPLES_MAX          64u
#define BW_AGG_SHIFT_MAX        47u
#define BW_ROW_ALIGN            128u
#define BW_SIDX_EMPTY           0xFFFFFFFFu

/* Aggregation codes */
#define BW_AGG_SUM              0u
#define BW_AGG_SUM_COEF         1u
#define BW_AGG_MEAN             2u
#define BW_AGG_MAX              3u
#define BW_AGG_MIN              4u

/* Formats */
#define BW_FMT_INT8             0u
#define BW_FMT_BF16             1u

/* Readout codes */
#define BW_RO_NONE              0u
#define BW_RO_SUM               1u
#define BW_RO_MEAN              2u
#define BW_RO_MAX               3u

/* Activation codes */
#define BW_ACT_NONE             0u
#define BW_ACT_RELU             1u

/* Completion record: sixteen words */
#define BW_CQ_RECORD_BYTES      64u
#define BW_CQ0_CTX_MASK         0x00000007u
#define BW_CQ0_STATUS_SHIFT     8u
#define BW_CQ0_STATUS_MASK      0x0000FF00u
#define BW_CQ0_MAGIC_SHIFT      16u
#define BW_CQ0_MAGIC            0x4357u
#define BW_CQ1_RING_INDEX_MASK  0x0000FFFFu
#define BW_CQW_DONE_COUNT       2u

/* Fault codes */
#define BW_FAULT_NONE           0x00u
#define BW_FAULT_DESC_RSV       0x01u
#define BW_FAULT_DESC_CODE      0x02u
#define BW_FAULT_DESC_ALIGN     0x03u
#define BW_FAULT_DESC_RANGE     0x04u
#define BW_FAULT_DESC_CHAIN     0x05u
#define BW_FAULT_RING_TAIL      0x06u
#define BW_FAULT_COLPTR         0x07u
#define BW_FAULT_ROW_RANGE      0x08u
#define BW_FAULT_ROW_ORDER      0x09u
#define BW_FAULT_SLICE          0x0Au
#define BW_FAULT_WINDOW         0x0Bu
#define BW_FAULT_RD_ERR         0x0Cu
#define BW_FAULT_WR_ERR         0x0Du
#define BW_FAULT_ABORT          0x0Eu
#define BW_FAULT_CQ_ERR         0x0Fu

#endif
