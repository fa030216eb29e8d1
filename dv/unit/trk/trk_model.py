"""Reference model of the allocation tracker's observable behaviour."""

from dataclasses import dataclass, field


class Struct:
    """Packed struct layout, fields listed from the most significant."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(w for _, w in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        out = {}
        for name, width in reversed(self.fields):
            out[name] = word & ((1 << width) - 1)
            word >>= width
        return out


STATUS = Struct(("dnr", 1), ("more", 1), ("sct", 3), ("sc", 8))
NS_INFO = Struct(("nsze", 40), ("base", 36), ("lbads4k", 1), ("meta8", 1), ("ext_lba", 1),
                 ("pi_type", 2), ("pi_first", 1), ("drb", 3), ("dulbe", 1))
TRK_OP = Struct(("op", 2), ("uid", 10), ("slot", 7), ("gen", 4), ("ns", 5), ("glba", 36),
                ("nblocks", 4), ("lbads4k", 1), ("meta8", 1), ("fua", 1), ("deac", 1),
                ("drain", 1))
TRK_RSP = Struct(("op", 2), ("uid", 10), ("slot", 7), ("dealloc", 8), ("err", 1))
DSM_JOB = Struct(("tag", 12), ("slot", 7), ("gen", 4), ("nr", 8), ("ad", 1), ("idr", 1),
                 ("idw", 1), ("ns", 5), ("nsi", NS_INFO.width))
DSM_DONE = Struct(("tag", 12), ("slot", 7), ("status", STATUS.width))
BE_REQ = Struct(("op", 2), ("slot", 7), ("gen", 4), ("ns", 5), ("glba", 36), ("nblocks", 32),
                ("lbads4k", 1), ("meta8", 1), ("fua", 1), ("deac", 1))
HINT = Struct(("ns", 5), ("slba", 64), ("nlb", 32), ("cattr", 32), ("ad", 1), ("idr", 1),
              ("idw", 1))
ERR_REC = Struct(("sqid", 8), ("cid", 16), ("status", STATUS.width), ("ns", 5), ("lba", 64))
CFG_WR = Struct(("addr", 16), ("data", 32))
BUF_RD = Struct(("slot", 7), ("word", 8))
CTRL = Struct(("enable", 1), ("stop", 1), ("clear", 1), ("shutdown", 1), ("flush", 1),
              ("ready", 1))

TRK_LOOKUP, TRK_READ, TRK_MARK, TRK_FLUSH = range(4)
# Walker step kind of the tracker's bitmap stage operations
POP_STEP = 5

# Retries of a failed bitmap line write before the tracker gives it up
DRAM_WRITE_RETRIES = 4
# Given-up lines that the tracker holds for firmware
DRAM_FAIL_LINES = 4
# TRK_STATUS bits
TRK_RELOAD_BUSY = 1 << 0
TRK_FLUSH_BUSY = 1 << 1
TRK_FATAL = 1 << 2
TRK_RELOAD_REFUSED = 1 << 3
# FAIL_STATUS overflow bit, above one valid bit per held line
FAIL_OVERFLOW = 1 << 8
BE_READ, BE_WRITE, BE_FLUSH, BE_DEALLOC = range(4)

# Status codes as (sct, sc)
SUCCESS = (0, 0x00)
LBA_RANGE = (0, 0x80)
DSM_CONFLICT = (1, 0x80)
DSM_READ_ONLY = (1, 0x82)
DSM_SIZE_LIMIT = (1, 0x83)

# Register map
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
FMT_SLBA_HI = 0x228
FMT_NLB_LO = 0x22C
FMT_NLB_HI = 0x230
FMT_CTRL = 0x234
FMT_STATUS = 0x238
FAIL_STATUS = 0x23C
FAIL_LINE_BASE = 0x2C0
NS_TABLE = 0x3000

NS_ENTRY_BYTES = 32

# Format outcome codes, status bits and piece size
FMT_OK, FMT_BAD_NAMESPACE, FMT_OUTSIDE = range(3)
FMT_BUSY = 1 << 0
FMT_DONE = 1 << 1
FMT_NSWR = 1 << 4
FMT_PIECE = 1 << 31


def rule_mask_addr(i):
    return 0x240 + 8 * i


def rule_value_addr(i):
    return 0x244 + 8 * i


def ro_addr(j):
    return 0x300 + 16 * j


@dataclass
class Limits:
    dmrl: int = 0
    dmrsl: int = 0
    dmsl: int = 0
    variants: bool = False
    rules: list = field(default_factory=list)      # (mask, value)
    read_only: list = field(default_factory=list)  # (start, end) global blocks


@dataclass
class Range:
    cattr: int
    nlb: int
    slba: int

    def encode(self):
        return (self.slba << 64) | (self.nlb << 32) | self.cattr


def dsm_evaluate(ranges, limits, nsze, base, ad):
    """Clip the ranges and return (status, processed) as the engine must.

    processed holds (index, slba, clipped length, cattr) for every range with
    a nonzero clipped length. DMSL counts the clipped lengths of earlier ranges.
    """
    excluded = False
    processed = []
    total = 0
    for index, rng in enumerate(ranges):
        if limits.dmrl and index >= limits.dmrl:
            excluded = True
            continue
        clip = rng.nlb
        if limits.dmrsl and clip > limits.dmrsl:
            clip = limits.dmrsl
        if limits.dmsl:
            room = max(0, limits.dmsl - total)
            clip = min(clip, room)
        total += clip
        if clip != rng.nlb:
            excluded = True
        if clip:
            processed.append((index, rng.slba, clip, rng.cattr))
    if excluded and not limits.variants:
        return DSM_SIZE_LIMIT, []
    if any(slba + clip > nsze for _, slba, clip, _ in processed):
        return LBA_RANGE, []
    for _, _, _, cattr in processed:
        for mask, value in limits.rules:
            if mask and (cattr & mask) == value:
                return DSM_CONFLICT, []
    if ad:
        for _, slba, clip, _ in processed:
            start = base + slba
            end = start + clip
            for ro_start, ro_end in limits.read_only:
                if start < ro_end and ro_start < end:
                    return DSM_READ_ONLY, []
    return SUCCESS, processed


def format_evaluate(nsid, slba, nlb, namespaces):
    """Return (error, pieces) of a format, pieces as (slba, length) in LBA order.

    namespaces maps NSID to (nsze, base, active). nlb 0 formats to the end.
    """
    entry = namespaces.get(nsid)
    if not 1 <= nsid <= 32 or entry is None or not entry[2]:
        return FMT_BAD_NAMESPACE, []
    nsze = entry[0]
    if slba >= nsze:
        return FMT_OUTSIDE, []
    end = nsze if nlb == 0 or slba + nlb > nsze else slba + nlb
    pieces = []
    while slba < end:
        length = min(FMT_PIECE, end - slba)
        pieces.append((slba, length))
        slba += length
    return FMT_OK, pieces


def ns_write_refused(addr, busy_nsid):
    """True when a write to addr hits the table entry of the namespace whose format is busy.

    busy_nsid is the NSID of the running format, or None when no format is busy.
    """
    if busy_nsid is None or not 1 <= busy_nsid <= 32:
        return False
    entry = NS_TABLE + NS_ENTRY_BYTES * (busy_nsid - 1)
    return entry <= addr < entry + NS_ENTRY_BYTES


class AllocModel:
    """Written state of every global block, as reads must see it."""

    def __init__(self):
        self.written = set()

    def mark(self, glba, nblocks):
        for block in range(glba, glba + nblocks):
            self.written.add(block)

    def deallocate(self, start, length):
        if length > 4096:
            self.written = {b for b in self.written if not start <= b < start + length}
        else:
            for block in range(start, start + length):
                self.written.discard(block)

    def lookup(self, glba, nblocks):
        mask = 0
        for i in range(nblocks):
            if glba + i not in self.written:
                mask |= 1 << i
        return mask


class FtlModel:
    """Back end that applies the request stream per block in order."""

    def __init__(self):
        self.has_data = set()
        self.stream = []

    def apply(self, req):
        self.stream.append(req)
        if req["op"] == BE_WRITE:
            for block in range(req["glba"], req["glba"] + req["nblocks"]):
                self.has_data.add(block)
        elif req["op"] == BE_DEALLOC:
            start, length = req["glba"], req["nblocks"]
            if length > 4096:
                self.has_data = {b for b in self.has_data if not start <= b < start + length}
            else:
                for block in range(start, start + length):
                    self.has_data.discard(block)
