# Register map and codes

NUM_CONTEXTS = 8

# Global registers
ID = 0x0000
QUIESCE = 0x0004
QSTATUS = 0x0008
QUANTUM = 0x000C
WU_CAP = 0x0010
PORT_MASK = 0x0014
BANK_MASK0 = 0x0018
BANK_MASK1 = 0x001C
AGING = 0x0020
IRQ_STATUS = 0x0028

ID_VALUE = 0x42570100

# Context registers, offsets within a context block
CTX_BASE = 0x1000
CTX_STRIDE = 0x100
CTRL = 0x00
STATUS = 0x04
DONE_COUNT = 0x08
FAULT = 0x0C
FAULT_ADDR_LO = 0x10
FAULT_ADDR_HI = 0x14
SCHED = 0x18
STREAM = 0x1C
WIN_BASE_LO = 0x20
WIN_BASE_HI = 0x24
WIN_LEN = 0x28
WIN_STRIDE = 0x10
RD_TB = 0x60
WR_TB = 0x64
RING_BASE = 0x68
RING_SIZE = 0x6C
RING_TAIL = 0x70
RING_HEAD = 0x74
CQ_BASE = 0x78
CQ_SIZE = 0x7C
IRQ = 0x80
IRQ_EN = 0x84

CTRL_ENABLE = 1 << 0
CTRL_ABORT = 1 << 1

STATUS_OPEN = 1 << 0
STATUS_KILLED = 1 << 1
STATUS_QUIESCED = 1 << 2
STATUS_BUSY = 1 << 3

QSTATUS_ALL_IDLE = 1 << 8

# Windows
WIN_GRAPH = 0
WIN_FEAT_IN = 1
WIN_WEIGHTS = 2
WIN_FEAT_OUT = 3
WINDOW_NAMES = ("graph", "feat_in", "weights", "feat_out")
GRANULE = 64


def ctx_reg(ctx, offset):
    return CTX_BASE + CTX_STRIDE * ctx + offset


def win_reg(window, offset):
    return offset + WIN_STRIDE * window


# Reset values and access kinds
GLOBAL_REGS = {
    ID: ("RO", ID_VALUE),
    QUIESCE: ("RW", 0),
    # ALL_IDLE is set after reset because every context is closed
    QSTATUS: ("RO", 0x000001FF),
    QUANTUM: ("RW", 1024),
    WU_CAP: ("RW", 4096),
    PORT_MASK: ("RW", 0x00000001),
    BANK_MASK0: ("RW", 0x00000002),
    BANK_MASK1: ("RW", 0x00000004),
    AGING: ("RW", 512),
    IRQ_STATUS: ("RO", 0),
}

CONTEXT_REGS = {
    CTRL: ("RW", 0),
    STATUS: ("RO", 0x4),
    DONE_COUNT: ("RO", 0),
    FAULT: ("RO", 0),
    FAULT_ADDR_LO: ("RO", 0),
    FAULT_ADDR_HI: ("RO", 0),
    SCHED: ("config", 0x00000001),
    STREAM: ("config", 0),
    RD_TB: ("config", 0x02000010),
    WR_TB: ("config", 0x02000010),
    RING_BASE: ("config", 0),
    RING_SIZE: ("config", 1),
    RING_TAIL: ("RW", 0),
    RING_HEAD: ("RO", 0),
    CQ_BASE: ("config", 0),
    CQ_SIZE: ("config", 1),
    IRQ: ("W1C", 0),
    IRQ_EN: ("RW", 1),
}
for _window in range(4):
    CONTEXT_REGS[win_reg(_window, WIN_BASE_LO)] = ("config", 0)
    CONTEXT_REGS[win_reg(_window, WIN_BASE_HI)] = ("config", 0)
    CONTEXT_REGS[win_reg(_window, WIN_LEN)] = ("config", 0)

# Writable bits of each config register, as the field tables give them
CONFIG_MASKS = {
    SCHED: 0x00000FFF,
    STREAM: 0x0000FFFF,
    RD_TB: 0xFFFF003F,
    WR_TB: 0xFFFF003F,
    RING_BASE: 0xFFFFFFC0,
    RING_SIZE: 0x0000FFFF,
    CQ_BASE: 0xFFFFFFC0,
    CQ_SIZE: 0x0000FFFF,
}
for _window in range(4):
    CONFIG_MASKS[win_reg(_window, WIN_BASE_LO)] = 0xFFFFFFC0
    CONFIG_MASKS[win_reg(_window, WIN_BASE_HI)] = 0x000003FF
    CONFIG_MASKS[win_reg(_window, WIN_LEN)] = 0xFFFFFFFF

GLOBAL_RW_MASKS = {
    QUIESCE: 0x00000001,
    QUANTUM: 0x0000FFFF,
    PORT_MASK: 0xFFFFFFFF,
    BANK_MASK0: 0xFFFFFFFF,
    BANK_MASK1: 0xFFFFFFFF,
    AGING: 0x0000FFFF,
}

# Descriptor codes
AGG_SUM = 0
AGG_SUM_COEF = 1
AGG_MEAN = 2
AGG_MAX = 3
AGG_MIN = 4

FMT_INT8 = 0
FMT_BF16 = 1

RO_NONE = 0
RO_SUM = 1
RO_MEAN = 2
RO_MAX = 3

ACT_NONE = 0
ACT_RELU = 1

SIDX_EMPTY = 0xFFFFFFFF

# Fault codes
FAULT_NONE = 0x00
FAULT_DESC_RSV = 0x01
FAULT_DESC_CODE = 0x02
FAULT_DESC_ALIGN = 0x03
FAULT_DESC_RANGE = 0x04
FAULT_DESC_CHAIN = 0x05
FAULT_RING_TAIL = 0x06
FAULT_COLPTR = 0x07
FAULT_ROW_RANGE = 0x08
FAULT_ROW_ORDER = 0x09
FAULT_SLICE = 0x0A
FAULT_WINDOW = 0x0B
FAULT_RD_ERR = 0x0C
FAULT_WR_ERR = 0x0D
FAULT_ABORT = 0x0E
FAULT_CQ_ERR = 0x0F

FAULT_NAMES = {
    FAULT_DESC_RSV: "DESC_RSV",
    FAULT_DESC_CODE: "DESC_CODE",
    FAULT_DESC_ALIGN: "DESC_ALIGN",
    FAULT_DESC_RANGE: "DESC_RANGE",
    FAULT_DESC_CHAIN: "DESC_CHAIN",
    FAULT_RING_TAIL: "RING_TAIL",
    FAULT_COLPTR: "COLPTR",
    FAULT_ROW_RANGE: "ROW_RANGE",
    FAULT_ROW_ORDER: "ROW_ORDER",
    FAULT_SLICE: "SLICE",
    FAULT_WINDOW: "WINDOW",
    FAULT_RD_ERR: "RD_ERR",
    FAULT_WR_ERR: "WR_ERR",
    FAULT_ABORT: "ABORT",
    FAULT_CQ_ERR: "CQ_ERR",
}

# Completion record
CQ_RECORD_BYTES = 64
CQ_MAGIC = 0x4357

# Limits
QUIESCE_CYCLES = 1500
WU_CAP_MIN = 16
WU_CAP_MAX = 4096
QUANTUM_MIN = 1
RD_TB_DEPTH_MIN = 32


def stored_quantum(value):
    """QUANTUM as it reads back after a write: a quantum of 0 is stored as 1."""
    return max(value & 0xFFFF, QUANTUM_MIN)


def stored_rd_tb(value):
    """RD_TB as it reads back after a write: a depth below 32 is stored as 32."""
    depth = max(value >> 16 & 0xFFFF, RD_TB_DEPTH_MIN)
    return value & CONFIG_MASKS[RD_TB] & 0xFFFF | depth << 16
