"""Packed types of the splitter's ports, most significant field first"""


class Packed:
    """A packed struct: a list of (name, width or Packed), first field in the top bits."""

    def __init__(self, fields):
        self.fields = fields
        self.width = sum(f.width if isinstance(f, Packed) else f for _, f in fields)

    def pack(self, values=None, **fields):
        values = dict(values or {}, **fields)
        word = 0
        for name, kind in self.fields:
            value = values.get(name, 0)
            if isinstance(kind, Packed):
                word = (word << kind.width) | kind.pack(value or {})
            else:
                word = (word << kind) | (int(value) & ((1 << kind) - 1))
        return word

    def unpack(self, word):
        values = {}
        shift = self.width
        for name, kind in self.fields:
            width = kind.width if isinstance(kind, Packed) else kind
            shift -= width
            part = (word >> shift) & ((1 << width) - 1)
            values[name] = kind.unpack(part) if isinstance(kind, Packed) else part
        return values


TAG_W = 12
QID_W = 8
NS_W = 5
GLBA_W = 36
CTX_W = 8
EPOCH_W = 4
NUM_QUEUES = 129

# Port structs
NS_INFO = Packed([("nsze", 40), ("base", GLBA_W), ("lbads4k", 1), ("meta8", 1), ("ext_lba", 1),
                  ("pi_type", 2), ("pi_first", 1), ("drb", 3), ("dulbe", 1)])

DISP_CMD = Packed([("tag", TAG_W), ("sqid", QID_W), ("opcode", 8), ("ns", NS_W), ("ns_all", 1),
                   ("ns_epoch", 13), ("slba", GLBA_W), ("nlb", 16), ("fua", 1), ("deac", 1),
                   ("pract", 1), ("prchk", 3), ("eilbrt", 32), ("elbat", 16), ("elbatm", 16),
                   ("dsm_nr", 8), ("dsm_ad", 1), ("dsm_idw", 1), ("dsm_idr", 1)])

DISP = Packed([("cmd", DISP_CMD), ("nsi", NS_INFO)])

DONE = Packed([("tag", TAG_W), ("status", 13), ("dw0", 32)])

UNIT_DP = Packed([("cls", 3), ("nblocks", 4), ("lbads4k", 1), ("meta8", 1), ("pi_type", 2),
                  ("prchk", 3), ("pract", 1), ("drb", 3), ("dulbe", 1), ("dealloc", 8),
                  ("reftag", 32), ("apptag", 16), ("appmask", 16)])

UNIT = Packed([("ctx", CTX_W), ("tag", TAG_W), ("sqid", QID_W), ("epoch", EPOCH_W), ("ns", NS_W),
               ("glba", GLBA_W), ("first_block", 16), ("fua", 1), ("deac", 1), ("dp", UNIT_DP)])

FIN = Packed([("ctx", CTX_W), ("status", 13)])

CANCEL_REQ = Packed([("by_sq", 1), ("tag", TAG_W), ("sqid", QID_W), ("status", 13)])

SLOT = Packed([("slot", 7), ("gen", 4)])

DSM_JOB = Packed([("tag", TAG_W), ("slot", 7), ("gen", 4), ("nr", 8), ("ad", 1), ("idr", 1),
                  ("idw", 1), ("ns", NS_W), ("nsi", NS_INFO)])

CTRL = Packed([("enable", 1), ("stop", 1), ("clear", 1), ("shutdown", 1), ("flush", 1),
               ("ready", 1)])

# Cancel answers
CANCEL_ABSENT = 0
CANCEL_DONE = 1
CANCEL_STARTED = 2
CANCEL_NAMES = {CANCEL_ABSENT: "CANCEL_ABSENT", CANCEL_DONE: "CANCEL_DONE",
                CANCEL_STARTED: "CANCEL_STARTED"}

# Opcodes and unit classes
OPC_FLUSH = 0x00
OPC_WRITE = 0x01
OPC_READ = 0x02
OPC_COMPARE = 0x05
OPC_WRITE_ZEROES = 0x08
OPC_DSM = 0x09
OPC_VERIFY = 0x0C

CLS_READ, CLS_VERIFY, CLS_COMPARE, CLS_WRITE, CLS_ZEROES, CLS_FLUSH, CLS_DSM = range(7)
OPCODE_CLASS = {OPC_READ: CLS_READ, OPC_VERIFY: CLS_VERIFY, OPC_COMPARE: CLS_COMPARE,
            OPC_WRITE: CLS_WRITE, OPC_WRITE_ZEROES: CLS_ZEROES, OPC_FLUSH: CLS_FLUSH,
            OPC_DSM: CLS_DSM}
OPCODE_NAMES = {OPC_READ: "Read", OPC_VERIFY: "Verify", OPC_COMPARE: "Compare", OPC_WRITE: "Write",
             OPC_WRITE_ZEROES: "WriteZeroes", OPC_FLUSH: "Flush", OPC_DSM: "DSM"}


def status(sct, sc, dnr):
    return (dnr << 12) | (sct << 8) | sc


# Completion statuses as 13-bit words {dnr, more, sct, sc}
ST_SUCCESS = status(0, 0x00, 0)
ST_DATA_XFER_ERROR = status(0, 0x04, 0)
ST_INTERNAL_ERROR = status(0, 0x06, 0)
ST_ABORT_REQ = status(0, 0x07, 0)
ST_ABORT_SQ_DEL = status(0, 0x08, 0)
ST_LBA_RANGE = status(0, 0x80, 1)
ST_DSM_CONFLICT = status(1, 0x80, 1)
ST_DSM_READ_ONLY = status(1, 0x82, 1)
ST_DSM_SIZE_LIMIT = status(1, 0x83, 1)
ST_WRITE_FAULT = status(2, 0x80, 0)
ST_UNRECOVERED_READ = status(2, 0x81, 0)
ST_GUARD_ERROR = status(2, 0x82, 1)
ST_COMPARE_FAILURE = status(2, 0x85, 1)
ST_DEALLOCATED = status(2, 0x87, 1)


def status_name(word):
    return f"SCT {(word >> 8) & 7:x}h SC {word & 0xFF:02x}h{' DNR' if word >> 12 & 1 else ''}"


def pack_disp(cmd, nsi):
    return DISP.pack(cmd=cmd, nsi=nsi)


def unpack_unit(word):
    unit = UNIT.unpack(word)
    unit.update(unit.pop("dp"))
    return unit
