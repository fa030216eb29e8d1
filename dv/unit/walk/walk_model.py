"""Reference model of the PRP and SGL walker.

The model maps every byte of a unit from the host data space to its slot
offset and host address, straight from the PRP and SGL definitions, and cuts
the result into segments at entry or descriptor boundaries, slot piece
boundaries and 4 KiB host pages.
"""

import bisect

from bnv_types import (ST_DATA_SGL_LEN, ST_DATA_XFER_ERROR, ST_INVALID_PRP_OFFSET,
                       ST_INVALID_SGL_DESC, ST_SGL_TYPE, ST_SUCCESS, status)

PAGE = 4096
META_BASE = 4096
SGL_BLOCK_BYTES = 512
ST_INVALID_FIELD = status(0, 0x02, 1)

SGL_DATA, SGL_BUCKET, SGL_SEGMENT, SGL_LAST = 0, 1, 2, 3
# Descriptors in a row that map no data before the walk gives up
SGL_EMPTY_MAX = 1024


class HostMemory:
    """Sparse host memory in qwords, with qwords that fail when read."""

    def __init__(self):
        self.qwords = {}
        self.bad = set()

    def write_qword(self, addr, value):
        assert addr % 8 == 0
        self.qwords[addr] = value & ((1 << 64) - 1)

    def read_qword(self, addr):
        return self.qwords.get(addr, 0)

    def read_bytes(self, addr, length):
        out = bytearray()
        for byte_addr in range(addr, addr + length):
            base = byte_addr & ~7
            out.append((self.read_qword(base) >> (8 * (byte_addr - base))) & 0xFF)
        return bytes(out)

    def range_bad(self, addr, length):
        first = addr & ~7
        return any(q in self.bad for q in range(first, addr + length, 8))


class UnitError(Exception):
    """A unit that fails, with the segments it sends before the failure is found."""

    def __init__(self, code, segments=None, poison=False):
        super().__init__(f"status {code:#x}")
        self.code = code
        self.segments = segments or []
        # The command's walk state keeps the failure for every later unit
        self.poison = poison


class Command:
    """One data-carrying command as the walker sees it."""

    def __init__(self, tag, psdt, dptr1, dptr2, mptr, lbads4k, host_meta, ext_lba, nlb,
                 c2h, dsm=False, dsm_nr=0):
        self.tag, self.psdt, self.dptr1, self.dptr2, self.mptr = tag, psdt, dptr1, dptr2, mptr
        self.lbads4k, self.host_meta, self.ext_lba = lbads4k, host_meta, ext_lba
        self.nlb, self.c2h, self.dsm, self.dsm_nr = nlb, c2h, dsm, dsm_nr

    @property
    def block(self):
        return 4096 if self.lbads4k else 512

    @property
    def ext(self):
        return self.host_meta and self.ext_lba and not self.dsm

    @property
    def stride(self):
        return self.block + (8 if self.ext else 0)

    @property
    def total(self):
        if self.dsm:
            return (self.dsm_nr + 1) * 16
        return (self.nlb + 1) * self.stride

    def ctx(self):
        return dict(tag=self.tag, psdt=self.psdt, dptr1=self.dptr1, dptr2=self.dptr2,
                    mptr=self.mptr, lbads4k=int(self.lbads4k), host_meta=int(self.host_meta),
                    ext_lba=int(self.ext_lba), nlb=self.nlb, dsm=int(self.dsm),
                    dsm_nr=self.dsm_nr)

    def units(self, slba=0):
        """Split into 4 KiB-aligned LBA groups: (first_block, nblocks)."""
        if self.dsm:
            return [(0, 1)]
        per_unit = 1 if self.lbads4k else 8
        out, block = [], 0
        count = self.nlb + 1
        lba = slba
        while block < count:
            n = min(per_unit - (lba % per_unit), count - block)
            out.append((block, n))
            block += n
            lba += n
        return out


def slot_pieces(cmd, first_block, nblocks):
    """(data space start, length, slot offset) of every slot piece of a unit."""
    if cmd.dsm:
        return [(0, cmd.total, 0)]
    start = first_block * cmd.stride
    if not cmd.ext:
        return [(start, nblocks * cmd.block, 0)]
    pieces = []
    for i in range(nblocks):
        base = start + i * cmd.stride
        pieces.append((base, cmd.block, i * cmd.block))
        pieces.append((base + cmd.block, 8, META_BASE + i * 8))
    return pieces


# PRP ----------------------------------------------------------------------

def prp_entries(cmd, mem):
    """Walk the PRP list as the definitions describe.

    Returns per data-space page its entry value, the qword it was read from
    (None for PRP1 and a direct PRP2) and, for the first entry of each chained
    list page, the qword address of the pointer that leads to it.
    """
    offset = cmd.dptr1 & 0xFFF
    pages = (offset + cmd.total + PAGE - 1) // PAGE
    entries = [(cmd.dptr1, None, None)]
    if pages == 2:
        entries.append((cmd.dptr2, None, None))
    elif pages > 2:
        cur = cmd.dptr2
        slots_left = (PAGE - (cur & 0xFFF)) // 8
        remaining = pages - 1
        pointer_at = None
        while remaining:
            if slots_left == 1 and remaining > 1:
                pointer_at = cur
                cur = mem.read_qword(cur) & ~0xFFF
                slots_left = PAGE // 8
            entries.append((mem.read_qword(cur), cur, pointer_at))
            pointer_at = None
            cur += 8
            slots_left -= 1
            remaining -= 1
    return entries


def prp_unit(cmd, mem, first_block, nblocks, prev_pages):
    pieces = slot_pieces(cmd, first_block, nblocks)
    offset = cmd.dptr1 & 0xFFF
    if cmd.dptr1 & 0x3:
        raise UnitError(ST_INVALID_PRP_OFFSET)
    unit_start = pieces[0][0]
    unit_end = pieces[-1][0] + pieces[-1][1]
    page_first = (offset + unit_start) // PAGE
    page_last = (offset + unit_end - 1) // PAGE
    total_pages = (offset + cmd.total + PAGE - 1) // PAGE
    uses_list = total_pages > 2 and page_last >= 1
    if uses_list and cmd.dptr2 & 0x7:
        raise UnitError(ST_INVALID_PRP_OFFSET)
    entries = prp_entries(cmd, mem)
    # Qwords read for this unit: its list entries and any pointer met first by it
    read_qwords = []
    pointer = None
    for page in range(page_first, page_last + 1):
        value, at, pointer_at = entries[page]
        if at is not None:
            read_qwords.append(at)
        if pointer_at is not None and page not in prev_pages:
            read_qwords.append(pointer_at)
            pointer = pointer_at
    if any(q in mem.bad for q in read_qwords):
        # A failed read that carries a chain pointer leaves the command with no list to follow
        chain_lost = pointer is not None and any(
            q in mem.bad for q in read_qwords if q >> 12 == pointer >> 12 and q <= pointer)
        raise UnitError(ST_DATA_XFER_ERROR, poison=chain_lost)
    for page in range(max(page_first, 1), page_last + 1):
        value, at, pointer_at = entries[page]
        if value & 0xFFF:
            raise UnitError(ST_INVALID_PRP_OFFSET)
        if pointer_at is not None and page not in prev_pages:
            if mem.read_qword(pointer_at) & 0xFFF:
                raise UnitError(ST_INVALID_PRP_OFFSET)

    def locate(pos):
        page = (offset + pos) // PAGE
        base = entries[page][0] & ~0xFFF
        in_page = (offset + pos) % PAGE
        return base + in_page, PAGE - in_page, False

    segments = cut(pieces, locate)
    return segments, set(range(page_first, page_last + 1))


# SGL ----------------------------------------------------------------------

def sgl_extents(cmd, mem):
    """Yield (length, address, bucket) in data space order, reading lazily.

    Descriptors are fetched in blocks that run from the next descriptor needed
    to the end of its list or of its aligned 512-byte block, whichever comes
    first. A block read fails as a whole, so a bad descriptor fails the first
    unit that needs any descriptor of its block, and every later unit of the
    command fails with the same status.
    """
    desc = (cmd.dptr2 << 64) | cmd.dptr1
    next_addr, remaining, last_list = 0, 0, False
    fetched_until = 0
    empty = 0
    while True:
        addr = desc & ((1 << 64) - 1)
        length = (desc >> 64) & 0xFFFFFFFF
        kind = (desc >> 124) & 0xF
        advance = False
        if kind in (SGL_SEGMENT, SGL_LAST) or (kind in (SGL_DATA, SGL_BUCKET) and not length):
            if empty == SGL_EMPTY_MAX:
                raise UnitError(ST_INVALID_SGL_DESC)
            empty += 1
        elif kind in (SGL_DATA, SGL_BUCKET):
            empty = 0
        if kind in (SGL_DATA, SGL_BUCKET):
            if kind == SGL_BUCKET and not cmd.c2h:
                raise UnitError(ST_INVALID_SGL_DESC)
            if length:
                yield length, addr, kind == SGL_BUCKET
            advance = True
        elif kind in (SGL_SEGMENT, SGL_LAST):
            if remaining or last_list or length == 0 or length % 16 or addr % 16:
                raise UnitError(ST_INVALID_SGL_DESC)
            next_addr, remaining, last_list = addr, length // 16, kind == SGL_LAST
            fetched_until = 0
            advance = True
        else:
            raise UnitError(ST_SGL_TYPE)
        if advance:
            if remaining == 0:
                raise UnitError(ST_DATA_SGL_LEN)
            if next_addr >= fetched_until:
                block = min(remaining, (SGL_BLOCK_BYTES - next_addr % SGL_BLOCK_BYTES) // 16)
                if mem.range_bad(next_addr, 16 * block):
                    raise UnitError(ST_DATA_XFER_ERROR)
                fetched_until = next_addr + 16 * block
            raw = mem.read_bytes(next_addr, 16)
            desc = int.from_bytes(raw, "little")
            next_addr += 16
            remaining -= 1


def sgl_unit(cmd, mem, first_block, nblocks):
    pieces = slot_pieces(cmd, first_block, nblocks)
    unit_start = pieces[0][0]
    unit_end = pieces[-1][0] + pieces[-1][1]
    spans = []
    walker = sgl_extents(cmd, mem)
    pos = 0
    failure = None
    try:
        while pos < unit_end:
            length, addr, bucket = next(walker)
            lo, hi = pos, pos + length
            if hi > unit_start:
                spans.append((lo, hi, addr, bucket))
            pos = hi
    except UnitError as error:
        failure = error

    starts = [span[0] for span in spans]

    def locate(at):
        index = bisect.bisect_right(starts, at) - 1
        lo, hi, addr, bucket = spans[index]
        assert index >= 0 and lo <= at < hi, "position outside the walked SGL"
        host = addr + (at - lo)
        if bucket:
            return host, hi - at, True
        return host, min(hi - at, PAGE - host % PAGE), False

    if failure is not None:
        # Extents walked before the failure have already gone out as segments
        failure.segments = cut(pieces, locate, pos) if pos > unit_start else []
        failure.poison = True
        raise failure
    return cut(pieces, locate)


# Shared -------------------------------------------------------------------

def cut(pieces, locate, end=None):
    """Cut slot pieces where the host side (entry, descriptor, page) breaks, up to end."""
    segments = []
    for start, length, slot_off in pieces:
        pos = start
        stop = start + length if end is None else min(start + length, end)
        while pos < stop:
            addr, room, bucket = locate(pos)
            step = min(room, stop - pos)
            segments.append(dict(addr=0 if bucket else addr, len=step, slot_off=slot_off + pos - start,
                                 bucket=int(bucket)))
            pos += step
    return segments


def meta_segments(cmd, first_block, nblocks):
    if not cmd.host_meta or cmd.ext_lba or cmd.dsm:
        return []
    addr = (cmd.mptr + first_block * 8) & ((1 << 64) - 1)
    left, slot_off, out = nblocks * 8, META_BASE, []
    while left:
        step = min(left, PAGE - addr % PAGE)
        out.append(dict(addr=addr, len=step, slot_off=slot_off, bucket=0))
        addr, slot_off, left = addr + step, slot_off + step, left - step
    return out


def expect_unit(cmd, mem, first_block, nblocks, prev_pages, sgl_enabled=True):
    """Return (status, segments, pages used, poison) for one unit.

    A failed unit gives the segments it sends before its error. Its error is
    followed by one closing bucket segment, which the caller checks. With
    poison set, every later unit of the command fails with the same status
    and no segment.
    """
    try:
        if sgl_enabled and cmd.psdt & 2:
            raise UnitError(ST_INVALID_FIELD)
        if sgl_enabled and cmd.psdt == 1:
            segments, pages = sgl_unit(cmd, mem, first_block, nblocks), set()
        else:
            segments, pages = prp_unit(cmd, mem, first_block, nblocks, prev_pages)
    except UnitError as error:
        return error.code, error.segments, set(), error.poison
    return ST_SUCCESS, segments + meta_segments(cmd, first_block, nblocks), pages, False
