"""BAR0 and firmware-port addresses used by the testbench"""

# BAR0
CAP = 0x00
VS = 0x08
INTMS = 0x0C
INTMC = 0x10
CC = 0x14
CSTS = 0x1C
AQA = 0x24
ASQ = 0x28
ACQ = 0x30
DOORBELL_BASE = 0x1000
MSIX_TABLE = 0x2000
MSIX_PBA = 0x3000


def sq_doorbell(qid):
    return DOORBELL_BASE + 8 * qid


def cq_doorbell(qid):
    return DOORBELL_BASE + 8 * qid + 4


# Firmware port
FW_ID = 0x000
FW_CTRL = 0x004
FW_STATUS = 0x008
IRQ_STATUS = 0x00C
IRQ_ENABLE = 0x010
MBOX_SQ_COUNT = 0x020
MBOX_SQ_POP = 0x024
MBOX_SQ_DATA = 0x040
MBOX_CQ_DW0 = 0x080
MBOX_CQ_DW1 = 0x084
MBOX_CQ_DW3 = 0x088
MBOX_CQ_PUSH = 0x08C
MBOX_CQ_SPACE = 0x090
MDTS = 0x100
SLOT_RELEASE = 0x140
FENCED_COUNT = 0x144
UNITS_ISSUED = 0x148
SLOTS_IN_USE = 0x14C
WD_TIMEOUT = 0x180
ERRLOG_COUNT = 0x184
ERRLOG_W0 = 0x188
ERRLOG_W1 = 0x18C
ERRLOG_LBA_LO = 0x190
ERRLOG_LBA_HI = 0x194
ERRLOG_POP = 0x198
# ERRLOG_W1.KIND of a posted-write error record
WRITE_KIND_DATA = 1
WRITE_KIND_CQE = 2
WRITE_KIND_MSIX = 3
EVENT_STATUS = 0x19C
EVENT_ENABLE = 0x1A0
EVENT_COUNT = 0x1A4
COAL = 0x1C0
COAL_DISABLE = 0x1C4
BITMAP_BASE_LO = 0x200
BITMAP_BASE_HI = 0x204
DMRL = 0x208
DMRSL = 0x20C
DMSL_LO = 0x210
DMSL_HI = 0x214
DSM_CTRL = 0x218
TRK_CTRL = 0x21C
TRK_STATUS = 0x220
FMT_SLBA_LO = 0x224
FMT_NLB_LO = 0x22C
FMT_CTRL = 0x234
FMT_STATUS = 0x238
FAIL_STATUS = 0x23C
FAIL_LINE_BASE = 0x2C0
RULE80_BASE = 0x240
RO82_BASE = 0x300
SQ_TABLE = 0x1000
ARB = 0x1FF0
CQ_TABLE = 0x2000
NS_TABLE = 0x3000

FW_ID_VALUE = 0x424E5631

# IRQ_STATUS bits
IRQ_ADMIN_SQE = 1 << 0
IRQ_ENABLE_CHANGED = 1 << 1
IRQ_SHUTDOWN = 1 << 2
IRQ_EXCEPTION = 1 << 3

# EVENT_STATUS bits, in the order of the exception event record
EVENT_BITS = ["be_timeout", "dram_err", "host_fetch_err", "host_wr_err", "stale_dram_rsp",
              "stale_host_rsp", "stale_be_data", "stale_be_rsp", "inv_cq_db", "inv_sq_db"]
EVENT = {name: 1 << bit for bit, name in enumerate(EVENT_BITS)}

# Abort request in the command table's range
ABORT = 0x104
ABORT_STATUS = 0x108
ABORT_BUSY = 1 << 0
ABORT_DONE = 1 << 1
ABORT_NOT_ABORTED = 1 << 2

# SQ table entry +0xC
SQ_ENABLE = 1 << 0
SQ_BUSY = 1 << 1

# Tracker format command
TRK_RELOAD_BUSY = 1 << 0
TRK_FLUSH_BUSY = 1 << 1
TRK_FATAL = 1 << 2
TRK_RELOAD_REFUSED = 1 << 3
FAIL_OVERFLOW = 1 << 8
FMT_HINT = 1 << 8
FMT_START = 1 << 31
FMT_BUSY = 1 << 0
FMT_DONE = 1 << 1
FMT_ERROR_SHIFT = 2
FMT_NSWR = 1 << 4
FMT_PIECE_BLOCKS = 1 << 31
