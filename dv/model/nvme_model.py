"""Transaction-level model of the NVM command set as the controller runs it"""

import struct

# Status as (SCT, SC)
SUCCESS = (0, 0x00)
INVALID_OPCODE = (0, 0x01)
INVALID_FIELD = (0, 0x02)
CID_CONFLICT = (0, 0x03)
DATA_XFER_ERROR = (0, 0x04)
INTERNAL_ERROR = (0, 0x06)
ABORT_REQUESTED = (0, 0x07)
ABORT_SQ_DELETED = (0, 0x08)
INVALID_NAMESPACE = (0, 0x0B)
SGL_DESC_INVALID = (0, 0x0D)
DATA_SGL_LENGTH = (0, 0x0F)
SGL_TYPE_INVALID = (0, 0x11)
INVALID_PRP_OFFSET = (0, 0x13)
LBA_OUT_OF_RANGE = (0, 0x80)
DSM_CONFLICT = (1, 0x80)
DSM_READ_ONLY = (1, 0x82)
DSM_SIZE_LIMIT = (1, 0x83)
WRITE_FAULT = (2, 0x80)
UNRECOVERED_READ = (2, 0x81)
GUARD_ERROR = (2, 0x82)
APPTAG_ERROR = (2, 0x83)
REFTAG_ERROR = (2, 0x84)
COMPARE_FAILURE = (2, 0x85)
DEALLOCATED = (2, 0x87)

STATUS_NAMES = {v: k for k, v in list(globals().items()) if isinstance(v, tuple) and len(v) == 2}

OP_FLUSH = 0x00
OP_WRITE = 0x01
OP_READ = 0x02
OP_COMPARE = 0x05
OP_WRITE_ZEROES = 0x08
OP_DSM = 0x09
OP_VERIFY = 0x0C
IO_OPCODES = {OP_FLUSH, OP_WRITE, OP_READ, OP_COMPARE, OP_WRITE_ZEROES, OP_DSM, OP_VERIFY}
RANGE_OPCODES = {OP_READ, OP_WRITE, OP_COMPARE, OP_VERIFY, OP_WRITE_ZEROES}
MDTS_OPCODES = {OP_READ, OP_WRITE, OP_COMPARE}
PAGE = 4096

# Tracker format outcome (FMT_STATUS.ERROR) and piece size
FMT_ERROR_NONE = 0
FMT_ERROR_NAMESPACE = 1
FMT_ERROR_RANGE = 2
FMT_PIECE_BLOCKS = 1 << 31


def status_name(status):
    return STATUS_NAMES.get(tuple(status), f"SCT {status[0]:#x} SC {status[1]:#04x}")


def crc16_t10dif(data, crc=0):
    """CRC-16 T10-DIF: polynomial 0x8BB7, init 0, no reflection, no final XOR."""
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x8BB7) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
    return crc


def make_pi(data, apptag, reftag):
    return struct.pack(">HHI", crc16_t10dif(data), apptag & 0xFFFF, reftag & 0xFFFFFFFF)


class Sqe:
    """64-byte submission queue entry."""

    def __init__(self, opcode, cid, nsid=1, prp1=0, prp2=0, mptr=0, cdw10=0, cdw11=0,
                 cdw12=0, cdw13=0, cdw14=0, cdw15=0, psdt=0, fuse=0):
        self.opcode = opcode
        self.cid = cid
        self.nsid = nsid
        self.prp1 = prp1
        self.prp2 = prp2
        self.mptr = mptr
        self.cdw = {10: cdw10, 11: cdw11, 12: cdw12, 13: cdw13, 14: cdw14, 15: cdw15}
        self.psdt = psdt
        self.fuse = fuse

    @property
    def slba(self):
        return self.cdw[10] | self.cdw[11] << 32

    @property
    def nlb(self):
        return self.cdw[12] & 0xFFFF

    @property
    def prinfo(self):
        return (self.cdw[12] >> 26) & 0xF

    @property
    def pract(self):
        return bool(self.prinfo & 0x8)

    @property
    def prchk(self):
        return self.prinfo & 0x7

    @property
    def fua(self):
        return bool(self.cdw[12] >> 30 & 1)

    def pack(self):
        dw0 = self.opcode | self.fuse << 8 | self.psdt << 14 | self.cid << 16
        words = [dw0, self.nsid, 0, 0, self.mptr & 0xFFFFFFFF, self.mptr >> 32,
                 self.prp1 & 0xFFFFFFFF, self.prp1 >> 32, self.prp2 & 0xFFFFFFFF, self.prp2 >> 32]
        words += [self.cdw[i] & 0xFFFFFFFF for i in range(10, 16)]
        return struct.pack("<16I", *words)


def rw_sqe(opcode, cid, nsid, slba, nblocks, prp1=0, prp2=0, mptr=0, pract=False, prchk=0,
           fua=False, deac=False, eilbrt=0, apptag=0, appmask=0xFFFF, psdt=0):
    cdw12 = (nblocks - 1) | int(deac) << 25 | prchk << 26 | int(pract) << 29 | int(fua) << 30
    return Sqe(opcode, cid, nsid, prp1, prp2, mptr, cdw10=slba & 0xFFFFFFFF, cdw11=slba >> 32,
               cdw12=cdw12, cdw14=eilbrt, cdw15=apptag | appmask << 16, psdt=psdt)


def dsm_sqe(cid, nsid, nranges, prp1, prp2=0, ad=True, idr=False, idw=False):
    return Sqe(OP_DSM, cid, nsid, prp1, prp2, cdw10=nranges - 1,
               cdw11=int(idr) | int(idw) << 1 | int(ad) << 2)


# Host data pointers
def prp_walk(prp1, prp2, length, read_qword):
    """Host (address, length) pieces of a PRP transfer, or an error status."""
    if prp1 & 3:
        return INVALID_PRP_OFFSET, []
    pieces = []
    first = min(length, PAGE - prp1 % PAGE)
    pieces.append((prp1, first))
    remaining = length - first
    if remaining == 0:
        return SUCCESS, pieces
    if remaining <= PAGE:
        if prp2 % PAGE:
            return INVALID_PRP_OFFSET, pieces
        pieces.append((prp2, remaining))
        return SUCCESS, pieces
    if prp2 & 7:
        return INVALID_PRP_OFFSET, pieces
    entry_addr = prp2
    while remaining:
        entry = read_qword(entry_addr)
        last_in_page = (entry_addr % PAGE) == PAGE - 8
        if last_in_page and remaining > PAGE:
            entry_addr = entry
            continue
        if entry % PAGE:
            return INVALID_PRP_OFFSET, pieces
        chunk = min(PAGE, remaining)
        pieces.append((entry, chunk))
        remaining -= chunk
        entry_addr += 8
    return SUCCESS, pieces


def sgl_walk(desc, length, read_bytes):
    """Host pieces of an SGL transfer: (address, length, bucket)."""
    pieces = []
    total = 0
    queue = [desc]
    while queue and total < length:
        d = queue.pop(0)
        addr, dlen, dtype = struct.unpack("<QI3xB", d)
        kind = dtype >> 4
        if kind == 0:
            take = min(dlen, length - total)
            pieces.append((addr, take, False))
            total += take
        elif kind == 1:
            take = min(dlen, length - total)
            pieces.append((addr, take, True))
            total += take
        elif kind in (2, 3):
            raw = read_bytes(addr, dlen)
            queue = [raw[i:i + 16] for i in range(0, dlen, 16)]
        else:
            return SGL_TYPE_INVALID, pieces
    if total < length:
        return DATA_SGL_LENGTH, pieces
    return SUCCESS, pieces


def sgl_walk_on_demand(desc, length, read_bytes, to_host=True):
    """SGL walk as the walker reads it: (status, pieces).

    Descriptors are read only while data space is still needed, so a bad
    descriptor past the transfer is never seen. Data blocks and bit buckets
    have any byte address and length, and a unit may use any number of them.
    """
    pieces = []
    total = 0
    current = [desc]
    index = 0
    in_last = False
    while total < length:
        if index >= len(current):
            return DATA_SGL_LENGTH, pieces
        addr, dlen, dtype = struct.unpack("<QI3xB", current[index])
        index += 1
        kind = dtype >> 4
        if kind in (0, 1):
            if kind == 1 and not to_host:
                return SGL_DESC_INVALID, pieces
            if dlen == 0:
                continue
            take = min(dlen, length - total)
            pieces.append((addr, take, kind == 1))
            total += take
        elif kind in (2, 3):
            if index != len(current) or in_last or dlen == 0 or dlen % 16 or addr % 16:
                return SGL_DESC_INVALID, pieces
            raw = read_bytes(addr, dlen)
            current = [raw[i:i + 16] for i in range(0, dlen, 16)]
            index = 0
            in_last = kind == 3
        else:
            return SGL_TYPE_INVALID, pieces
    return SUCCESS, pieces


class Expectation:
    """What the controller must do for one command."""

    def __init__(self, sqid, sqe):
        self.sqid = sqid
        self.cid = sqe.cid
        self.sqe = sqe
        self.status = SUCCESS
        self.alt_status = set()
        self.checks = []
        self.hints = []
        self.buffers = []
        self.ns = 0
        self.lba = 0
        self.submitted = None
        self.completed = None
        self.doorbell = None
        self.error_log = False
        self.cancelled = None

    def __repr__(self):
        return f"<cmd sq {self.sqid} cid {self.cid} op {self.sqe.opcode:#04x} {status_name(self.status)}>"


class NvmeModel:
    """Reference model: status, data per block, deallocated state and fill."""

    def __init__(self, sgl_en=True, pi_en=True, queues=129, namespaces=32):
        self.sgl_en = sgl_en
        self.pi_en = pi_en
        self.queues = queues
        self.max_nsid = namespaces
        self.namespaces = {}
        self.mdts = 5
        self.dmrl = 0
        self.dmrsl = 0
        self.dmsl = 0
        self.variants = False
        self.rules = []
        self.ro_ranges = []
        self.dmsl_counts_clipped = True
        self.blocks = {}
        self.unknown = set()
        self.inflight = {}
        self.deleting = set()

    # Configuration
    def add_namespace(self, ns):
        self.namespaces[ns.nsid] = ns

    def set_dsm(self, dmrl=0, dmrsl=0, dmsl=0, variants=False, rules=(), ro_ranges=()):
        self.dmrl, self.dmrsl, self.dmsl, self.variants = dmrl, dmrsl, dmsl, variants
        self.rules = list(rules)
        self.ro_ranges = list(ro_ranges)

    def forget_inflight(self):
        self.inflight.clear()

    # Block contents
    def block(self, ns, lba):
        return self.blocks.get(ns.base + lba)

    def write_block(self, ns, lba, data, meta):
        glba = ns.base + lba
        self.blocks[glba] = (bytes(data), bytes(meta))
        self.unknown.discard(glba)

    def deallocate_block(self, ns, lba):
        glba = ns.base + lba
        self.blocks.pop(glba, None)
        self.unknown.discard(glba)

    def deallocate_range(self, ns, slba, length):
        start = ns.base + slba
        end = start + length
        if length <= len(self.blocks) + len(self.unknown):
            keys = range(start, end)
        else:
            keys = [g for g in list(self.blocks) + list(self.unknown) if start <= g < end]
        for glba in keys:
            self.blocks.pop(glba, None)
            self.unknown.discard(glba)

    def format_namespace(self, nsid, start=0, count=0):
        """Tracker format of [start, start + count): (ERROR code, pieces as (glba, slba, nblocks))."""
        ns = self.namespaces.get(nsid)
        if ns is None or not ns.active or not 1 <= nsid <= self.max_nsid:
            return FMT_ERROR_NAMESPACE, []
        if start >= ns.nsze:
            return FMT_ERROR_RANGE, []

        # Clip to the namespace, then cut into pieces that fit a 32-bit block count
        end = ns.nsze if count == 0 else min(ns.nsze, start + count)
        pieces = []
        for slba in range(start, end, FMT_PIECE_BLOCKS):
            nblocks = min(FMT_PIECE_BLOCKS, end - slba)
            pieces.append((ns.base + slba, slba, nblocks))
            self.deallocate_range(ns, slba, nblocks)
        return FMT_ERROR_NONE, pieces

    def fill_pattern(self, ns, glba):
        """Fill byte of a deallocated block: FFh for DRB 010b, zeros for 001b and 000b."""
        return 0xFF if ns.drb == 2 else 0x00

    def fill_meta(self, ns, glba):
        """Metadata of a deallocated block."""
        # The PI rule for deallocated blocks follows the namespace format, so it holds without PI_EN too
        if ns.pi_type:
            return b"\xff" * 8
        return bytes([self.fill_pattern(ns, glba)]) * 8

    def meta_transferred(self, ns, sqe):
        return ns.meta8 and not (self.pi_en and ns.pi_type and sqe.pract)

    # Submission
    def submit(self, sqid, sqe, mem, cycle=None):
        exp = Expectation(sqid, sqe)
        exp.submitted = cycle
        key = (sqid, sqe.cid)
        if key in self.inflight:
            exp.status = CID_CONFLICT
            exp.error_log = True
            return exp
        self.inflight[key] = exp
        status = self._validate(sqe)
        if status != SUCCESS:
            exp.status = status
            exp.error_log = True
            exp.ns = sqe.nsid
            return exp
        ns = self.namespaces.get(sqe.nsid)
        exp.ns = sqe.nsid
        exp.lba = sqe.slba
        handler = {OP_READ: self._read, OP_WRITE: self._write, OP_WRITE_ZEROES: self._write_zeroes,
                   OP_COMPARE: self._compare, OP_VERIFY: self._verify, OP_FLUSH: self._flush,
                   OP_DSM: self._dsm}[sqe.opcode]
        handler(exp, ns, sqe, mem)
        exp.error_log = exp.status != SUCCESS
        return exp

    def retire(self, exp):
        if self.inflight.get((exp.sqid, exp.cid)) is exp:
            del self.inflight[(exp.sqid, exp.cid)]

    def _validate(self, sqe):
        if sqe.fuse:
            return INVALID_FIELD
        if sqe.opcode not in IO_OPCODES:
            return INVALID_OPCODE
        if sqe.psdt == 3 or (sqe.psdt in (1, 2) and not self.sgl_en):
            return INVALID_FIELD
        if sqe.opcode == OP_FLUSH and sqe.nsid == 0xFFFFFFFF:
            return SUCCESS
        ns = self.namespaces.get(sqe.nsid)
        if ns is None or not ns.active or sqe.nsid > self.max_nsid:
            return INVALID_NAMESPACE
        if sqe.opcode in RANGE_OPCODES and sqe.slba + sqe.nlb + 1 > ns.nsze:
            return LBA_OUT_OF_RANGE
        if sqe.opcode in MDTS_OPCODES and self.mdts and \
                (sqe.nlb + 1) * ns.block_bytes > (1 << self.mdts) * 4096:
            return INVALID_FIELD
        if sqe.psdt == 0 and sqe.opcode in MDTS_OPCODES | {OP_DSM} and sqe.prp1 & 3:
            return INVALID_PRP_OFFSET
        return SUCCESS

    def _layout(self, ns, sqe):
        """Per block: (host data address pieces, host metadata address or None)."""
        nblocks = sqe.nlb + 1
        bsize = ns.block_bytes
        meta = self.meta_transferred(ns, sqe)
        ext = meta and ns.ext_lba
        stride = bsize + 8 if ext else bsize
        return nblocks, bsize, meta, ext, stride

    def _host_map(self, sqe, length, mem):
        if sqe.psdt == 0:
            status, pieces = prp_walk(sqe.prp1, sqe.prp2, length, mem.read_qword)
            pieces = [(a, n, False) for a, n in pieces]
        elif sqe.psdt == 2:
            return INVALID_FIELD, []
        else:
            desc = struct.pack("<QQ", sqe.prp1, sqe.prp2)
            status, pieces = sgl_walk_on_demand(desc, length, mem.read, sqe.opcode == OP_READ)
        return status, pieces

    @staticmethod
    def _slice(pieces, offset, length):
        """Host (addr, len, bucket) covering bytes [offset, offset+length) of the transfer."""
        out = []
        pos = 0
        for addr, n, bucket in pieces:
            lo = max(offset, pos)
            hi = min(offset + length, pos + n)
            if lo < hi:
                out.append((addr + lo - pos, hi - lo, bucket))
            pos += n
        return out

    def _transfer_pieces(self, exp, ns, sqe, mem):
        nblocks, bsize, meta, ext, stride = self._layout(ns, sqe)
        status, pieces = self._host_map(sqe, nblocks * stride, mem)
        if status != SUCCESS:
            exp.status = status
            return None
        blocks = []
        for k in range(nblocks):
            data = self._slice(pieces, k * stride, bsize)
            if ext:
                mpieces = self._slice(pieces, k * stride + bsize, 8)
            elif meta:
                mpieces = [(sqe.mptr + 8 * k, 8, False)]
            else:
                mpieces = []
            blocks.append((data, mpieces))
        for addr, n, bucket in pieces:
            if not bucket:
                exp.buffers.append((addr, n))
        if meta and not ext:
            exp.buffers.append((sqe.mptr, 8 * nblocks))
        return blocks

    @staticmethod
    def _gather(mem, pieces):
        return b"".join(mem.read(a, n) for a, n, bucket in pieces if not bucket)

    def _reftag(self, ns, sqe, k):
        eilbrt = sqe.cdw[14]
        return eilbrt if ns.pi_type == 3 else (eilbrt + k) & 0xFFFFFFFF

    def _pi_check(self, ns, sqe, k, data, meta):
        if not (self.pi_en and ns.pi_type and ns.meta8):
            return SUCCESS
        guard, apptag, reftag = struct.unpack(">HHI", meta)
        if ns.pi_type in (1, 2) and apptag == 0xFFFF:
            return SUCCESS
        if ns.pi_type == 3 and apptag == 0xFFFF and reftag == 0xFFFFFFFF:
            return SUCCESS
        prchk = sqe.prchk
        if prchk & 4 and guard != crc16_t10dif(data):
            return GUARD_ERROR
        mask = sqe.cdw[15] >> 16
        if prchk & 2 and (apptag & mask) != (sqe.cdw[15] & 0xFFFF & mask):
            return APPTAG_ERROR
        if prchk & 1 and ns.pi_type in (1, 2) and reftag != self._reftag(ns, sqe, k):
            return REFTAG_ERROR
        return SUCCESS

    def _stored(self, ns, lba):
        """(data, meta, deallocated) as a read returns it."""
        glba = ns.base + lba
        content = self.blocks.get(glba)
        if content is not None:
            return content[0], content[1], False
        pattern = self.fill_pattern(ns, glba)
        data = bytes([pattern]) * ns.block_bytes
        meta = self.fill_meta(ns, glba)
        return data, meta, True

    # Commands
    def _read(self, exp, ns, sqe, mem, compare=False, verify=False):
        nblocks = sqe.nlb + 1
        dealloc = [self.block(ns, sqe.slba + k) is None for k in range(nblocks)]
        if ns.dulbe and any(dealloc):
            exp.status = DEALLOCATED
            return
        blocks = None if verify else self._transfer_pieces(exp, ns, sqe, mem)
        if exp.status != SUCCESS:
            return
        for k in range(nblocks):
            lba = sqe.slba + k
            glba = ns.base + lba
            data, meta, deallocated = self._stored(ns, lba)
            if glba in self.unknown:
                continue
            if not deallocated and sqe.prchk:
                status = self._pi_check(ns, sqe, k, data, meta)
                if status != SUCCESS and exp.status == SUCCESS:
                    exp.status = status
            if verify:
                continue
            dpieces, mpieces = blocks[k]
            if compare:
                # Metadata is compared too unless PRACT stripped it from the host side
                same = self._gather(mem, dpieces) == data
                if mpieces:
                    same = same and self._gather(mem, mpieces) == meta
                if not same and exp.status == SUCCESS:
                    exp.status = COMPARE_FAILURE
                continue
            exp.checks.append(dict(glba=glba, ns=ns,
                                   data_pieces=dpieces, meta_pieces=mpieces, data=data, meta=meta))

    def _compare(self, exp, ns, sqe, mem):
        self._read(exp, ns, sqe, mem, compare=True)

    def _verify(self, exp, ns, sqe, mem):
        self._read(exp, ns, sqe, mem, verify=True)

    def _write(self, exp, ns, sqe, mem):
        blocks = self._transfer_pieces(exp, ns, sqe, mem)
        if exp.status != SUCCESS:
            # Units ahead of a failing walk may have reached the media
            for k in range(sqe.nlb + 1):
                self.unknown.add(ns.base + sqe.slba + k)
            return
        pi = self.pi_en and ns.pi_type and ns.meta8
        staged = []
        for k, (dpieces, mpieces) in enumerate(blocks):
            data = self._gather(mem, dpieces)
            if pi and sqe.pract:
                meta = make_pi(data, sqe.cdw[15] & 0xFFFF, self._reftag(ns, sqe, k))
            elif ns.meta8:
                meta = self._gather(mem, mpieces)
                if pi and sqe.prchk:
                    status = self._pi_check(ns, sqe, k, data, meta)
                    if status != SUCCESS:
                        exp.status = status
            else:
                meta = bytes(8)
            staged.append((sqe.slba + k, data, meta))
        if exp.status != SUCCESS:
            for lba, _, _ in staged:
                self.unknown.add(ns.base + lba)
            return
        for lba, data, meta in staged:
            self.write_block(ns, lba, data, meta)

    def _write_zeroes(self, exp, ns, sqe, mem):
        pi = self.pi_en and ns.pi_type and ns.meta8
        for k in range(sqe.nlb + 1):
            data = bytes(ns.block_bytes)
            meta = make_pi(data, sqe.cdw[15] & 0xFFFF, self._reftag(ns, sqe, k)) \
                if pi and sqe.pract else bytes(8)
            self.write_block(ns, sqe.slba + k, data, meta)

    def _flush(self, exp, ns, sqe, mem):
        pass

    def clip_ranges(self, ranges):
        """Apply DMRL, DMRSL and DMSL: list of (index, cattr, slba, clipped length) and excluded flag."""
        processed = []
        excluded = False
        preceding = 0
        for index, (cattr, length, slba) in enumerate(ranges):
            if self.dmrl and index >= self.dmrl:
                excluded = True
                continue
            take = length
            if self.dmrsl and take > self.dmrsl:
                take = self.dmrsl
            if self.dmsl:
                take = max(0, min(take, self.dmsl - preceding))
            if take < length:
                excluded = True
            preceding += take if self.dmsl_counts_clipped else length
            processed.append((index, cattr, slba, take))
        return processed, excluded

    def _dsm(self, exp, ns, sqe, mem):
        nranges = (sqe.cdw[10] & 0xFF) + 1
        status, pieces = self._host_map(sqe, nranges * 16, mem)
        if status != SUCCESS:
            exp.status = status
            return
        raw = self._gather(mem, pieces)
        exp.buffers += [(a, n) for a, n, _ in pieces]
        ranges = [struct.unpack_from("<IIQ", raw, 16 * i) for i in range(nranges)]
        ad = bool(sqe.cdw[11] >> 2 & 1)
        idr = bool(sqe.cdw[11] & 1)
        idw = bool(sqe.cdw[11] >> 1 & 1)
        processed, excluded = self.clip_ranges(ranges)
        if excluded and not self.variants:
            exp.status = DSM_SIZE_LIMIT
            return
        processed = [p for p in processed if p[3] > 0]
        for _, _, slba, length in processed:
            if slba + length > ns.nsze:
                exp.status = LBA_OUT_OF_RANGE
                return
        for _, cattr, _, _ in processed:
            for mask, value in self.rules:
                if mask and (cattr & mask) == value:
                    exp.status = DSM_CONFLICT
                    return
        if ad:
            for _, _, slba, length in processed:
                start = ns.base + slba
                for ro_start, ro_end in self.ro_ranges:
                    if start < ro_end and ro_start < start + length:
                        exp.status = DSM_READ_ONLY
                        return
        for _, cattr, slba, length in processed:
            exp.hints.append(dict(ns=ns.nsid - 1, slba=slba, nlb=length, cattr=cattr,
                                  ad=int(ad), idr=int(idr), idw=int(idw)))
            if ad:
                self.deallocate_range(ns, slba, length)

    # Abort and SQ deletion
    def abort_outcome(self, sqid, cid):
        """NOT_ABORTED when the model alone decides it, None when it depends on whether the command started."""
        if sqid == 0 or sqid >= self.queues or (sqid, cid) not in self.inflight:
            return True
        return None

    def submit_cancellable(self, sqid, sqe, mem, cycle=None):
        """Submit and keep the prior contents of the blocks the command would change."""
        touched = []
        ns = self.namespaces.get(sqe.nsid)
        if ns is not None and sqe.opcode in (OP_WRITE, OP_WRITE_ZEROES):
            touched = [ns.base + sqe.slba + k for k in range(sqe.nlb + 1)]
        elif ns is not None and sqe.opcode == OP_DSM:
            nranges = (sqe.cdw[10] & 0xFF) + 1
            status, pieces = self._host_map(sqe, nranges * 16, mem)
            if status == SUCCESS:
                raw = self._gather(mem, pieces)
                for index in range(nranges):
                    _, length, slba = struct.unpack_from("<IIQ", raw, 16 * index)
                    touched += [ns.base + slba + k for k in range(length)]
        prior = {glba: (self.blocks.get(glba), glba in self.unknown) for glba in touched}
        exp = self.submit(sqid, sqe, mem, cycle)
        exp.prior = prior
        return exp

    def abort_request(self, sqid, cid, started=False):
        """NOT_ABORTED of an Abort by the command table's outcome table, applying its cancel.

        The model does not see slots, so the caller says whether the command is started; None
        leaves the outcome open and returns None. A command not in flight, already cancelled or
        of an SQ being deleted answers True and is not affected.
        """
        exp = self.inflight.get((sqid, cid))
        if sqid == 0 or sqid >= self.queues or exp is None or exp.cancelled or sqid in self.deleting or started:
            return True
        if started is None:
            return None
        self.cancel(exp, ABORT_REQUESTED)
        return False

    def delete_sq(self, sqid, started=lambda exp: False):
        """Cancel every command of the SQ in flight with 08h, except started ones and earlier cancels."""
        self.deleting.add(sqid)
        cancelled = []
        for (key_sqid, _), exp in list(self.inflight.items()):
            if key_sqid == sqid and not exp.cancelled and not started(exp):
                self.cancel(exp, ABORT_SQ_DELETED)
                cancelled.append(exp)
        return cancelled

    def cancel(self, exp, status):
        """The command ends with status and nothing of it reaches the media."""
        exp.cancelled = status
        exp.status = status
        exp.error_log = True
        exp.checks = []
        exp.hints = []
        for glba, (content, unknown) in getattr(exp, "prior", {}).items():
            if content is None:
                self.blocks.pop(glba, None)
            else:
                self.blocks[glba] = content
            if unknown:
                self.unknown.add(glba)
            else:
                self.unknown.discard(glba)
