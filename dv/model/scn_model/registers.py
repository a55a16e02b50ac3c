# ============================================================================
# registers.py
# Host register map of the NPU
# ============================================================================

# ----------------------------------------------------------------------------
# Manager page
# ----------------------------------------------------------------------------
ID = 0x000
QUANTUM = 0x004
LP_TAGS = 0x008
HP_WINDOW = 0x00C
CTX_STATUS = 0x010

ID_VALUE = 0x5C10_0100


def ctx_block(ctx):
    return 0x100 + ctx * 0x80


CTX_CTRL = 0x00
GRANULE_MASK = 0x04
STREAM_ID = 0x08
WDOG_LIMIT = 0x0C
TB_RATE = 0x10
TB_DEPTH = 0x14
HP_BUDGET = 0x18
WIN_BASE_LO = 0x20
WIN_BASE_HI = 0x24
WIN_LIMIT_LO = 0x28
WIN_LIMIT_HI = 0x2C
WIN_STRIDE = 0x10

CTX_CTRL_ENABLE = 1 << 0
CTX_CTRL_HIGH_PRIO = 1 << 1
CTX_CTRL_WEIGHT_SHIFT = 8
CTX_CTRL_RESET = 1 << 16

WIN_READ = 1 << 0
WIN_WRITE = 1 << 1

# ----------------------------------------------------------------------------
# Context page
# ----------------------------------------------------------------------------
def ctx_page(ctx):
    return 0x1000 + ctx * 0x1000


DOORBELL = 0x000
TAIL = 0x004
HEAD = 0x008
RETIRE = 0x00C
RING_BASE_LO = 0x010
RING_BASE_HI = 0x014
RING_SIZE = 0x018
SAVE_BASE = 0x01C
STATUS = 0x020
CONTROL = 0x024
IRQ_STATUS = 0x028
IRQ_ENABLE = 0x02C
FAULT_CAUSE = 0x030
FAULT_ADDR_LO = 0x034
FAULT_ADDR_HI = 0x038
BUSY_LO = 0x040

IRQ_DONE = 1 << 0
IRQ_FAULT = 1 << 1

STATE_DISABLED = 0
STATE_SCRUBBING = 1
STATE_ACTIVE = 2
STATE_FAULTED = 3
STATE_RESETTING = 4
STATUS_BUSY = 1 << 3

# ----------------------------------------------------------------------------
# Faults
# ----------------------------------------------------------------------------
CAUSE_WINDOW = 1
CAUSE_PARTITION = 2
CAUSE_MALFORMED = 3
CAUSE_WATCHDOG = 4
CAUSE_SLVERR = 5
CAUSE_DECERR = 6

UNIT_CMD = 2
UNIT_SCHED = 3
UNIT_DMA = 4
UNIT_SPAD = 5

FAULT_UNIT_FIELD = 0xF << 4
FAULT_OVERFLOW = 1 << 8

DETAIL_OPCODE = 1
DETAIL_RESERVED = 2
DETAIL_DIMENSION = 3
DETAIL_FORMAT = 4
DETAIL_ALIGN = 5
DETAIL_EVENT = 6
DETAIL_PARTITION = 7
DETAIL_SCALE_PITCH = 8
DETAIL_OVERRUN = 9
DETAIL_EVENT_OVF = 10


def fault_cause_word(cause, unit, desc_index, overflow=False):
    return (cause & 0xF) | (unit & 0xF) << 4 | int(overflow) << 8 | (desc_index & 0xFFF) << 16
