"""Overlapping traffic, deallocated blocks and SGL tests"""

import random
import struct
import time

import cocotb
import pyuvm

from env import regmap as R
from env.firmware import Namespace
from env.streams import BE_DEALLOC, BE_WRITE
from model import (COMPARE_FAILURE, DATA_SGL_LENGTH, DATA_XFER_ERROR, DEALLOCATED, INVALID_FIELD,
                   OP_COMPARE, OP_FLUSH, OP_READ, OP_VERIFY, OP_WRITE, OP_WRITE_ZEROES,
                   SGL_DESC_INVALID, SGL_TYPE_INVALID, SUCCESS, Sqe, dsm_sqe, rw_sqe, status_name)
from model.overlap_model import OverlapModel

from cocotb_top import NvmeTest

SGL_DATA = 0
SGL_BUCKET = 1
SGL_SEGMENT = 2
SGL_LAST = 3
PAGE = 4096


def sgl_descriptor(kind, addr, length):
    return struct.pack("<QI3xB", addr, length, kind << 4)


EXTRA_NAMESPACES = [
    Namespace(10, nsze=1 << 20, base=(1 << 28) + (6 << 22), meta8=True, ext_lba=True, drb=0),
    Namespace(11, nsze=1 << 20, base=(1 << 28) + (7 << 22), meta8=True, pi_type=1, drb=2),
    Namespace(12, nsze=1 << 20, base=(1 << 28) + (8 << 22), meta8=True, drb=1),
    Namespace(13, nsze=1 << 20, base=(1 << 28) + (9 << 22), meta8=True, ext_lba=True, pi_type=1, drb=2),
    Namespace(14, nsze=1 << 20, base=(1 << 28) + (10 << 22), meta8=True, pi_type=3, drb=1),
    Namespace(15, nsze=1 << 16, base=(1 << 28) + (11 << 22), lbads4k=True, meta8=True, ext_lba=True, pi_type=2,
              drb=0),
]


# SGL helpers
class SglBuilder:
    """SGLs in host memory: data and bit bucket descriptors in chained lists."""

    def __init__(self, host, rng, align=4, regions=None):
        self.host = host
        self.rng = rng
        self.align = align
        self.regions = regions

    def record(self, addr, length):
        if self.regions is not None and length:
            self.regions.append((addr, addr + length))

    def buffers(self, pieces):
        """Descriptors for (kind, length) pieces, each data block in its own buffer."""
        out = []
        for kind, length in pieces:
            if kind == SGL_DATA:
                addr = self.host.alloc(length, self.rng.randrange(0, PAGE, self.align))
                self.record(addr, length)
            else:
                addr = 0xDEAD_0000
            out.append((kind, addr, length))
        return out

    def place(self, descriptors, cross_page=True):
        """Write one list, across a page boundary when it has two or more entries."""
        region = self.host.alloc(2 * PAGE)
        if cross_page and len(descriptors) > 1:
            addr = region + PAGE - 16 * self.rng.randint(1, len(descriptors) - 1)
        else:
            addr = region
        self.host.fill(addr, b"".join(descriptors))
        self.record(addr, 16 * len(descriptors))
        return addr

    def build(self, entries, per_list=3, last_kind=SGL_LAST, raw_lists=None):
        """DPTR for (kind, addr, length) entries chained in lists of per_list entries."""
        descs = [sgl_descriptor(k, a, n) for k, a, n in entries]
        if per_list == 0:
            assert len(descs) == 1
            return struct.unpack("<QQ", descs[0])
        lists = [descs[i:i + per_list] for i in range(0, len(descs), per_list)]
        pointer = None
        for index in range(len(lists) - 1, -1, -1):
            body = list(lists[index])
            if pointer is not None:
                body.append(pointer)
            addr = self.place(body)
            kind = last_kind if index == len(lists) - 1 else SGL_SEGMENT
            pointer = sgl_descriptor(kind, addr, 16 * len(body))
        return struct.unpack("<QQ", pointer)


class SglMixin:
    align = 4

    def sgl(self):
        if self.cfg.sgl_en:
            return SglBuilder(self.host, self.rng, self.align)

        # Record every list and data block, so that a build without SGL can be shown never to touch them
        if not hasattr(self, "sgl_regions"):
            self.sgl_regions = []
            self.sgl_touched = []
            mem = self.p.host_mem
            mem.read_hooks.append(lambda addr, length, arid, cycle: self.sgl_access("read", addr, length, cycle))
            mem.write_hooks.append(lambda written, cycle, awid: [self.sgl_access("write", a, len(d), cycle)
                                                                 for a, d in written])
        return SglBuilder(self.host, self.rng, self.align, self.sgl_regions)

    def sgl_access(self, kind, addr, length, cycle):
        if any(addr < hi and lo < addr + length for lo, hi in self.sgl_regions):
            self.sgl_touched.append((kind, addr, length, cycle))

    def check_sgl_untouched(self):
        """Without SGL support no descriptor list or data block of an SGL command is read or written."""
        if self.cfg.sgl_en:
            return
        regions = getattr(self, "sgl_regions", [])
        self.info("%d SGL lists and data blocks placed, %d host transfers touched them", len(regions),
                  len(self.sgl_touched) if regions else 0)
        self.check(bool(regions), "no SGL list or data block was placed")
        if regions:
            self.check(not self.sgl_touched, f"host transfers touched SGL regions in a build without SGL: "
                       f"{self.sgl_touched[:4]}")

    def split(self, total, kinds=(SGL_DATA,), parts=None, odd=True):
        """Random piece lengths that add up to total."""
        parts = parts or self.rng.randint(2, 7)
        cuts = sorted(self.rng.sample(range(1, total), parts - 1))
        if not odd:
            cuts = sorted({c - c % 4 for c in cuts} - {0})
        bounds = [0] + cuts + [total]
        return [(self.rng.choice(kinds), bounds[i + 1] - bounds[i]) for i in range(len(bounds) - 1)]

    def sgl_rw(self, opcode, nsid, slba, n, pieces, per_list=3, last_kind=SGL_LAST, data=None, sqid=1, **kwargs):
        """Read, Write or Compare through an SGL; returns the SQE and its entries."""
        ns = self.namespaces[nsid]
        meta = kwargs.pop("meta", None)
        b = self.sgl()
        entries = b.buffers(pieces)
        mptr = 0
        host_meta = self.model.meta_transferred(ns, rw_sqe(opcode, 0, nsid, slba, n, **kwargs))
        if host_meta and not ns.ext_lba:
            mptr = self.host.alloc(8 * n, self.rng.randrange(0, PAGE - 8 * n, 8))
            self.host.fill(mptr, meta or self.pattern(8 * n))
        if data is None:
            data = self.pattern(sum(length for _, length in pieces))
        pos = 0
        for kind, addr, length in entries:
            if kind == SGL_DATA:
                self.host.fill(addr, data[pos:pos + length] if opcode != OP_READ else b"\x5a" * length)
            pos += length
        dptr1, dptr2 = b.build(entries, per_list, last_kind)
        sqe = rw_sqe(opcode, self.cid(sqid), nsid, slba, n, dptr1, dptr2, mptr, psdt=1, **kwargs)
        return sqe


class TimedTest(NvmeTest):
    """Reports wall time and simulated cycles at the end of the body."""

    async def run_phase(self):
        started = time.monotonic()
        try:
            await super().run_phase()
        finally:
            self.info("%s: %.1f s wall time, %d cycles", type(self).__name__, time.monotonic() - started, self.now)


# Overlapping traffic
class TrafficTest(TimedTest, SglMixin):
    """Random commands of every I/O opcode on overlapping blocks across four SQs.

    About one read or write in seven carries an SGL, with bit buckets
    on reads, when the build has SGL support.
    """

    config = dict(watchdog=900_000, be_latency=600, be_jitter=900, host_busy=25, be_busy=25, dram_busy=25)
    spans = {1: 48, 4: 48}
    max_blocks = {1: 16, 4: 16}
    total = 220
    in_flight = 28
    queues = (1, 2, 3, 4)
    seed_offset = 0
    background_every = 40

    def build_phase(self):
        super().build_phase()
        self.rng = random.Random(self.cfg.seed * 104729 + self.seed_offset)
        for ns in EXTRA_NAMESPACES:
            self.namespaces[ns.nsid] = ns

    def pi_args(self, ns, slba, kind):
        """Insert PI on every write and check it on every read, with the reference tag at the LBA."""
        if not ns.pi_type:
            return {}

        # A build without PI ignores PRINFO, so the same fields go out and the metadata passes unchecked
        tags = dict(eilbrt=slba, apptag=0x1234)
        if kind in ("w", "wz", "wzd"):
            return dict(pract=True, **tags)

        # Keep the metadata in the host buffer of an extended LBA, whose size the helpers fix
        strip = not ns.ext_lba
        if kind == "r":
            return dict(pract=strip and self.rng.random() < 0.5, prchk=7, **tags)
        return dict(pract=strip and kind == "cmp", prchk=7, **tags)

    def issue_judged(self, sqid, sqe):
        exp = self.overlap.submit(sqid, sqe, self.host, self.now)
        exp.sqe_addr = self.host.submit(sqid, sqe.pack())
        exp.list_pages = []
        self.sb.expect(exp)
        self.pending_ring.setdefault(sqid, []).append(exp)
        return exp

    def latest(self, ns, lba):
        """Content most recently issued for a block, as a Compare's host data."""
        state = self.overlap.states(ns, lba)[-1]
        return state.data, state.meta

    def compare_cmd(self, sqid, nsid, slba, n):
        ns = self.namespaces[nsid]
        sqe, _ = self.read_cmd(sqid, nsid, slba, n, offset=self.rng.randrange(0, PAGE, 4), opcode=OP_COMPARE,
                               **self.pi_args(ns, slba, "cmp"))
        content, metas = b"", b""
        for k in range(n):
            data, meta = self.latest(ns, slba + k)
            if self.rng.random() < 0.25:
                data = bytearray(data)
                data[self.rng.randrange(len(data))] ^= 1 << self.rng.randrange(8)
                data = bytes(data)
            content += data + (meta if ns.meta8 and ns.ext_lba else b"")
            metas += meta
        self.host.fill(sqe.prp1, content)
        if sqe.mptr:
            self.host.fill(sqe.mptr, metas)
        return sqe

    def random_command(self, sqid):
        rng = self.rng
        nsid = rng.choice(sorted(self.spans))
        ns = self.namespaces[nsid]
        span = self.spans[nsid]
        slba = rng.randrange(span)
        n = min(rng.randint(1, self.max_blocks[nsid]), span - slba)
        kind = rng.choices(["r", "w", "wz", "wzd", "cmp", "ver", "flush", "dsm", "dsm_wide"],
                           [6, 6, 1, 1, 2, 2, 1, 3, 1])[0]
        pi = self.pi_args(ns, slba, kind)
        sgl = self.cfg.sgl_en and kind in ("r", "w") and rng.random() < 0.15
        if sgl:
            stride = ns.block_bytes + (8 if ns.meta8 and ns.ext_lba else 0)
            kinds = (SGL_DATA, SGL_DATA, SGL_BUCKET) if kind == "r" else (SGL_DATA,)
            pieces = self.split(n * stride, kinds, parts=rng.randint(1, 4), odd=False)
            sqe = self.sgl_rw(OP_READ if kind == "r" else OP_WRITE, nsid, slba, n, pieces,
                              per_list=rng.randint(1, 4), sqid=sqid, **pi)
        elif kind == "r":
            sqe, _ = self.read_cmd(sqid, nsid, slba, n, offset=rng.randrange(0, PAGE, 4), **pi)
        elif kind == "w":
            sqe, _ = self.write_cmd(sqid, nsid, slba, n, offset=rng.randrange(0, PAGE, 4), **pi)
        elif kind in ("wz", "wzd"):
            sqe = rw_sqe(OP_WRITE_ZEROES, self.cid(sqid), nsid, slba, n, deac=kind == "wzd", **pi)
        elif kind == "cmp":
            sqe = self.compare_cmd(sqid, nsid, slba, n)
        elif kind == "ver":
            sqe = rw_sqe(OP_VERIFY, self.cid(sqid), nsid, slba, n, **pi)
        elif kind == "flush":
            sqe = Sqe(OP_FLUSH, self.cid(sqid), nsid=nsid)
        elif kind == "dsm":
            ranges = []
            for _ in range(rng.randint(1, 3)):
                start = rng.randrange(span)
                ranges.append((rng.getrandbits(32) & 0xFF00_0000, rng.randint(1, span - start), start))
            sqe = self.dsm_cmd(sqid, nsid, ranges, ad=rng.random() < 0.8, idr=rng.random() < 0.3,
                               idw=rng.random() < 0.3)
        else:
            sqe = self.dsm_cmd(sqid, nsid, [(0, 1 << 16, 0), (0, 4096, 1 << 17)])
        return kind, sqe

    def background_dsm(self, sqid):
        """Long ranges far from the tracked span, to keep the walker and the table busy."""
        ranges = [(0, self.rng.randint(1, 1 << 18), (1 << 22) + (i << 19)) for i in range(self.rng.randint(24, 64))]
        return self.dsm_cmd(sqid, 1, ranges)

    async def sample_table(self):
        while not self.sampled:
            status = await self.fw.read(R.TRK_STATUS)
            self.table_peak = max(self.table_peak, status >> 8 & 0x1FF)
            await self.cycles(400)

    async def body(self):
        self.overlap = OverlapModel(self.model)
        await self.bring_up(queues=self.queues, depth=64)
        for nsid, span in self.spans.items():
            self.overlap.track(self.namespaces[nsid], 0, span)
        self.table_peak = 0
        self.sampled = False
        cocotb.start_soon(self.sample_table())

        issued = []
        kinds = {}
        background = 0
        while len(issued) < self.total:
            live = sum(1 for e in issued if e.completed is None)
            if live >= self.in_flight:
                await self.cycles(8)
                continue
            for _ in range(self.rng.randint(1, 6)):
                sqid = self.rng.choice(self.queues)
                if self.background_every and len(issued) // self.background_every >= background:
                    background += 1
                    exp = self.issue_judged(sqid, self.background_dsm(sqid))
                    kinds["background dsm"] = kinds.get("background dsm", 0) + 1
                else:
                    kind, sqe = self.random_command(sqid)
                    exp = self.issue_judged(sqid, sqe)
                    kinds[kind] = kinds.get(kind, 0) + 1
                issued.append(exp)
            order = [q for q in self.queues if self.pending_ring.get(q)]
            self.rng.shuffle(order)
            for sqid in order:
                await self.ring(sqid)
                await self.cycles(self.rng.randrange(0, 40))
            if len(issued) % 40 < 6:
                done = sum(1 for e in issued if e.completed is not None)
                self.info("%d commands issued, %d completed, table peak %d entries", len(issued), done,
                          self.table_peak)
        await self.wait_done(200_000, issued)
        self.info("mix: %s", ", ".join(f"{k} {v}" for k, v in sorted(kinds.items())))

        self.info("reading every tracked block back twice")
        for _ in range(2):
            exps = []
            for nsid, span in self.spans.items():
                per = 8 if not self.namespaces[nsid].lbads4k else 2
                for lba in range(0, span, per):
                    sqe, _ = self.read_cmd(1, nsid, lba, min(per, span - lba),
                                           **self.pi_args(self.namespaces[nsid], lba, "r"))
                    exps.append(self.issue_judged(1, sqe))
            await self.ring(1)
            await self.wait_done(100_000, exps)
        self.sampled = True
        await self.cycles(500)
        self.info("%d commands judged, %d block reads had more than one allowed state, table peak %d entries",
                  self.overlap.judged, self.overlap.choices, self.table_peak)
        self.check(self.overlap.choices > 0, "no read met a block with more than one allowed state")
        self.check(self.table_peak >= 8, f"pending table peaked at {self.table_peak} entries, walker never busy")
        self.sb.final_check()


@pyuvm.test()
class OverlapTrafficTest(TrafficTest):
    pass


@pyuvm.test()
class OverlapMetaTest(TrafficTest):
    """Extended-LBA metadata and 4 KiB blocks."""

    spans = {7: 40, 2: 12}
    max_blocks = {7: 12, 2: 3}
    total = 200
    seed_offset = 1


@pyuvm.test()
class OverlapTableTest(TrafficTest):
    """A narrow span with the pending table kept fuller by the background."""

    spans = {4: 24, 1: 24}
    max_blocks = {4: 10, 1: 10}
    total = 140
    in_flight = 20
    background_every = 12
    seed_offset = 2


@pyuvm.test()
class OverlapPiTest(TrafficTest):
    """PI type 1 with DRB 001b and 010b, inserted on every write and checked on every read."""

    spans = {3: 32, 13: 32}
    max_blocks = {3: 12, 13: 12}
    total = 160
    seed_offset = 3


# Deallocated blocks


class DirectedTest(TimedTest):
    config = dict(watchdog=600_000, be_latency=500, be_jitter=300, host_busy=15, be_busy=15, dram_busy=15)

    def build_phase(self):
        super().build_phase()
        for ns in EXTRA_NAMESPACES:
            self.namespaces[ns.nsid] = ns

    def expect_status(self, exp, status, what):
        self.check(exp.status == status, f"{what}: model predicts {status_name(exp.status)}, "
                   f"worked out {status_name(status)}")

    def stored_content(self, nsid, slba, n, host_meta):
        """Host data space and separate metadata that match the model's blocks."""
        ns = self.namespaces[nsid]
        content, metas = b"", b""
        for k in range(n):
            data, meta, _ = self.model._stored(ns, slba + k)
            content += data + (meta if host_meta and ns.ext_lba else b"")
            metas += meta
        return content, metas

    async def compare(self, sqid, nsid, slba, n, corrupt=False, expect=None, **kwargs):
        ns = self.namespaces[nsid]
        host_meta = self.model.meta_transferred(ns, rw_sqe(OP_COMPARE, 0, nsid, slba, n, **kwargs))

        # Size the buffer without metadata when PRACT strips it from an extended LBA
        stride = ns.block_bytes + (8 if host_meta and ns.ext_lba else 0)
        buf, _, prp2, _ = self.host.build_prp(n * stride, 0)
        mptr = self.host.alloc(8 * n) if host_meta and not ns.ext_lba else 0
        sqe = rw_sqe(OP_COMPARE, self.cid(sqid), nsid, slba, n, buf, prp2, mptr, **kwargs)
        content, metas = self.stored_content(nsid, slba, n, host_meta)
        if corrupt == "meta":
            block = self.rng.randrange(n)
            if ns.ext_lba:
                content = bytearray(content)
                content[block * (ns.block_bytes + 8) + ns.block_bytes + self.rng.randrange(8)] ^= 0x10
                content = bytes(content)
            else:
                metas = bytearray(metas)
                metas[block * 8 + self.rng.randrange(8)] ^= 0x10
                metas = bytes(metas)
        elif corrupt:
            content = bytearray(content)
            content[self.rng.randrange(len(content))] ^= 0x10
            content = bytes(content)
        self.host.fill(sqe.prp1, content)
        if host_meta and not ns.ext_lba:
            self.host.fill(sqe.mptr, metas)
        exp = (await self.run_commands(sqid, [sqe]))[0]
        if expect is not None:
            self.expect_status(exp, expect, f"Compare NSID {nsid} LBA {slba}+{n}")
        return exp

    async def command(self, sqe, expect=None, what=""):
        # Without SGL support PSDT 01b and 10b end with Invalid Field before any walk
        if expect is not None and sqe.psdt in (1, 2) and not self.cfg.sgl_en:
            expect = INVALID_FIELD
        exp = (await self.run_commands(1, [sqe]))[0]
        if expect is not None:
            self.expect_status(exp, expect, what or f"opcode {sqe.opcode:#04x}")
        return exp


class DeallocTest(DirectedTest):
    """Deallocated and never-written blocks through every command that reads or writes them."""

    cases = ()

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        for nsid, label in self.cases:
            await self.block_states(nsid, label)
        await self.extra()
        self.sb.final_check()

    async def extra(self):
        pass

    async def block_states(self, nsid, label):
        ns = self.namespaces[nsid]
        n = 2 if ns.lbads4k else 8
        lba = 0x400
        pi = dict(prchk=7, eilbrt=lba, apptag=0x77) if ns.pi_type else {}
        insert = dict(pract=True, eilbrt=lba, apptag=0x77) if ns.pi_type else {}
        self.info("NSID %d (DRB %s): never-written blocks read twice, Verify and Compare", nsid, label)
        await self.rw(1, "r", nsid, lba, n, **pi)
        await self.rw(1, "r", nsid, lba, n, **pi)
        await self.command(rw_sqe(OP_VERIFY, self.cid(1), nsid, lba, n, **pi), SUCCESS)
        await self.compare(1, nsid, lba, n, expect=SUCCESS, pract=bool(ns.pi_type))

        self.info("NSID %d: written, deallocated, read twice, Verify and Compare", nsid)
        await self.rw(1, "w", nsid, lba, n, **insert)
        await self.rw(1, "r", nsid, lba, n, **pi)
        if ns.meta8:
            self.info("NSID %d: Compare of written blocks with their metadata, then a metadata miscompare", nsid)
            await self.compare(1, nsid, lba, n, expect=SUCCESS)
            await self.compare(1, nsid, lba, n, corrupt="meta", expect=COMPARE_FAILURE)
        await self.command(self.dsm_cmd(1, nsid, [(0, n, lba)]), SUCCESS)
        await self.rw(1, "r", nsid, lba, n, **pi)
        await self.rw(1, "r", nsid, lba, n, **pi)
        await self.command(rw_sqe(OP_VERIFY, self.cid(1), nsid, lba, n, **pi), SUCCESS)
        await self.compare(1, nsid, lba, n, expect=SUCCESS, pract=bool(ns.pi_type))
        await self.compare(1, nsid, lba, n, corrupt=True, expect=COMPARE_FAILURE, pract=bool(ns.pi_type))

        self.info("NSID %d: Write Zeroes with and without DEAC return blocks to the written state", nsid)
        half = n // 2
        await self.command(rw_sqe(OP_WRITE_ZEROES, self.cid(1), nsid, lba, half, deac=True,
                                  pract=bool(ns.pi_type), eilbrt=lba, apptag=0x77), SUCCESS)
        await self.command(rw_sqe(OP_WRITE_ZEROES, self.cid(1), nsid, lba + half, n - half,
                                  pract=bool(ns.pi_type), eilbrt=lba + half, apptag=0x77), SUCCESS)
        await self.rw(1, "r", nsid, lba, n, **pi)
        await self.command(self.dsm_cmd(1, nsid, [(0, n, lba)]), SUCCESS)
        await self.rw(1, "w", nsid, lba, n, **insert)
        await self.rw(1, "r", nsid, lba, n, **pi)


@pyuvm.test()
class DeallocStateTest(DeallocTest):
    cases = ((1, "001b"), (2, "010b, 4 KiB"), (5, "000b"))


@pyuvm.test()
class DeallocMetaTest(DeallocTest):
    cases = ((7, "010b, extended metadata"), (9, "001b, 4 KiB extended metadata"),
             (10, "000b, extended metadata"), (12, "001b, separate metadata"))


@pyuvm.test()
class DeallocPiTest(DeallocTest):
    cases = ((3, "001b, PI type 1"), (11, "010b, PI type 1"))

    async def extra(self):
        self.info("PI namespace: Write Zeroes without PRACT leaves zero PI, read with checks")
        await self.command(rw_sqe(OP_WRITE_ZEROES, self.cid(1), 3, 0x500, 4), SUCCESS)
        await self.rw(1, "r", 3, 0x500, 4, prchk=4, eilbrt=0x500)
        await self.rw(1, "r", 3, 0x500, 4, prchk=7, eilbrt=0x500, apptag=0)


@pyuvm.test()
class DeallocPiFormatTest(DeallocTest):
    cases = ((13, "010b, PI type 1, extended"), (14, "001b, PI type 3"), (15, "000b, PI type 2, 4 KiB extended"))


@pyuvm.test()
class DulbeTest(DeallocTest):
    async def extra(self):
        await self.dulbe()

    async def dulbe(self):
        ns4 = 4
        lba = 0x600
        self.info("DULBE: never-written blocks give 87h on Read, Verify and Compare")
        exp = await self.rw(1, "r", ns4, lba, 8)
        self.expect_status(exp, DEALLOCATED, "DULBE read of unwritten blocks")
        await self.command(rw_sqe(OP_VERIFY, self.cid(1), ns4, lba, 8), DEALLOCATED)
        await self.compare(1, ns4, lba, 8, expect=DEALLOCATED)

        self.info("DULBE: Write Zeroes with DEAC leaves the blocks written")
        await self.command(rw_sqe(OP_WRITE_ZEROES, self.cid(1), ns4, lba, 4, deac=True), SUCCESS)
        await self.rw(1, "r", ns4, lba, 4)
        await self.command(rw_sqe(OP_VERIFY, self.cid(1), ns4, lba, 4), SUCCESS)
        await self.rw(1, "w", ns4, lba + 4, 4)
        exp = await self.rw(1, "r", ns4, lba, 8)
        self.expect_status(exp, SUCCESS, "DULBE read of written blocks")
        await self.compare(1, ns4, lba, 8, expect=SUCCESS)
        await self.compare(1, ns4, lba, 8, corrupt=True, expect=COMPARE_FAILURE)

        self.info("DULBE: a deallocated middle gives 87h, the written ends still read")
        await self.command(self.dsm_cmd(1, ns4, [(0, 4, lba + 2)]), SUCCESS)
        exp = await self.rw(1, "r", ns4, lba, 8)
        self.expect_status(exp, DEALLOCATED, "DULBE read over a deallocated middle")
        await self.command(rw_sqe(OP_VERIFY, self.cid(1), ns4, lba, 8), DEALLOCATED)
        await self.compare(1, ns4, lba, 8, expect=DEALLOCATED)
        exp = await self.rw(1, "r", ns4, lba, 8)
        self.expect_status(exp, DEALLOCATED, "DULBE read after Read, Verify and Compare of deallocated blocks")
        await self.rw(1, "r", ns4, lba, 2)
        await self.rw(1, "r", ns4, lba + 6, 2)

        self.info("DULBE: a read straddling a range still pending behind a busy walker")
        await self.rw(1, "w", ns4, lba + 8, 16)
        big = self.issue(1, self.dsm_cmd(1, 1, [(0, 0x8000, (1 << 24) + (i << 16)) for i in range(200)]))
        pending = self.issue(1, self.dsm_cmd(1, ns4, [(0, 8, lba + 16)]))
        await self.ring(1)
        await self.wait_done(60_000, [big, pending])
        entries = (await self.fw.read(R.TRK_STATUS)) >> 8 & 0x1FF
        self.info("pending table holds %d entries at the straddling read", entries)
        straddle, _ = self.read_cmd(1, ns4, lba + 12, 8)
        inside, _ = self.write_cmd(1, ns4, lba + 16, 2)
        exps = [self.issue(1, straddle)]
        await self.ring(1)
        await self.wait_done(30_000, exps)
        self.expect_status(exps[0], DEALLOCATED, "DULBE read straddling a pending range")
        await self.rw(1, "r", ns4, lba + 8, 8)
        self.info("write into the pending range, then reads before and after the walker retires it")
        exp = self.issue(1, inside)
        await self.ring(1)
        await self.wait_done(30_000, [exp])
        await self.rw(1, "r", ns4, lba + 16, 2)
        await self.cycles(20_000)
        entries = (await self.fw.read(R.TRK_STATUS)) >> 8 & 0x1FF
        self.info("pending table holds %d entries after 20,000 cycles", entries)
        await self.rw(1, "r", ns4, lba + 16, 2)
        exp = await self.rw(1, "r", ns4, lba + 16, 3)
        self.expect_status(exp, DEALLOCATED, "DULBE read of a retired range")


@pyuvm.test()
class BackendFlagTest(DirectedTest):
    """Hint records and the back-end requests of DSM and Write Zeroes."""

    async def dsm_hints(self, nsid, ranges, **kwargs):
        ns = self.namespaces[nsid]
        hints_before = len(self.p.ftl.hints)
        stream_before = len(self.p.ftl.stream)
        exp = await self.command(self.dsm_cmd(1, nsid, ranges, **kwargs), SUCCESS)
        fields = ("ns", "slba", "nlb", "cattr", "ad", "idr", "idw")
        got = [tuple(h[f] for f in fields) for h in self.p.ftl.hints[hints_before:]]
        want = [tuple(h[f] for f in fields) for h in exp.hints]
        self.check(got == want, f"DSM on NSID {nsid} {kwargs}: hint records {got}, expected {want}")
        deallocs = [(r.glba, r.nblocks) for r in self.p.ftl.stream[stream_before:] if r.op == BE_DEALLOC]
        ad = kwargs.get("ad", True)
        want = [(ns.base + h["slba"], h["nlb"]) for h in exp.hints] if ad else []
        self.check(deallocs == want, f"DSM on NSID {nsid} {kwargs}: deallocate requests {deallocs}, expected {want}")

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        self.info("hint records carry every field, and only AD puts deallocate requests on the stream")
        ranges = [(0x0301_0005, 8, 100), (0xAB00_0002, 0, 200), (0x0000_0010, 16, 300)]
        await self.dsm_hints(4, ranges, ad=False, idr=True, idw=True)
        await self.dsm_hints(1, ranges, ad=True, idr=False, idw=True)
        await self.dsm_hints(7, [(0xFFFF_FFFF, 3, 5)], ad=True, idr=True, idw=False)

        self.info("Write Zeroes passes DEAC to the back end, a write never does")
        ns = self.namespaces[1]
        stream_before = len(self.p.ftl.stream)
        await self.command(rw_sqe(OP_WRITE_ZEROES, self.cid(1), 1, 0x700, 8, deac=True), SUCCESS)
        await self.command(rw_sqe(OP_WRITE_ZEROES, self.cid(1), 1, 0x708, 8), SUCCESS)
        await self.rw(1, "w", 1, 0x710, 8)
        writes = [(r.glba - ns.base, r.nblocks, int(r.deac)) for r in self.p.ftl.stream[stream_before:]
                  if r.op == BE_WRITE]
        self.check(writes == [(0x700, 8, 1), (0x708, 8, 0), (0x710, 8, 0)],
                   f"back-end writes (LBA, blocks, DEAC) {writes}")
        await self.rw(1, "r", 1, 0x700, 24)
        self.sb.final_check()


@pyuvm.test()
class SglTest(DirectedTest, SglMixin):
    async def body(self):
        await self.bring_up(queues=(1,), depth=64)

        self.info("write of three units through chained Segment lists that cross pages, odd lengths")
        pieces = [(SGL_DATA, n) for n in (1000, 72, 2024, 3000, 1500, 4692)]
        await self.command(self.sgl_rw(OP_WRITE, 1, 0x100, 24, pieces, per_list=2), SUCCESS)
        await self.rw(1, "r", 1, 0x100, 24, offset=0x30)
        self.info("read with bit buckets, Segment kinds only")
        pieces = [(SGL_DATA, 700), (SGL_BUCKET, 1300), (SGL_DATA, 2096), (SGL_BUCKET, 512), (SGL_DATA, 7680)]
        await self.command(self.sgl_rw(OP_READ, 1, 0x100, 24, pieces, per_list=3, last_kind=SGL_SEGMENT), SUCCESS)
        self.info("read that starts and ends inside units, one descriptor a list")
        pieces = self.split(13 * 512, (SGL_DATA, SGL_DATA, SGL_BUCKET), parts=6, odd=False)
        await self.command(self.sgl_rw(OP_READ, 1, 0x105, 13, pieces, per_list=1), SUCCESS)
        self.info("single Data Block in DPTR covering a whole command")
        await self.command(self.sgl_rw(OP_READ, 1, 0x100, 16, [(SGL_DATA, 8192)], per_list=0), SUCCESS)

        self.info("Compare through an SGL: match and miscompare")
        content, _ = self.stored_content(1, 0x100, 16, False)
        pieces = [(SGL_DATA, n) for n in (300, 4000, 1796, 2096)]
        await self.command(self.sgl_rw(OP_COMPARE, 1, 0x100, 16, pieces, data=content), SUCCESS)
        bad = bytearray(content)
        bad[5000] ^= 0x01
        await self.command(self.sgl_rw(OP_COMPARE, 1, 0x100, 16, pieces, data=bytes(bad)), COMPARE_FAILURE)
        self.check_sgl_untouched()
        self.sb.final_check()


@pyuvm.test()
class SglFormatTest(DirectedTest, SglMixin):
    """SGLs with metadata, PI, extended LBAs, 4 KiB blocks and byte-aligned buffers."""

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        self.info("separate metadata through MPTR alongside an SGL")
        pieces = self.split(16 * 512, parts=5, odd=False)
        await self.command(self.sgl_rw(OP_WRITE, 12, 0x40, 16, pieces), SUCCESS)
        await self.rw(1, "r", 12, 0x40, 16)
        pieces = self.split(12 * 512, (SGL_DATA, SGL_BUCKET), parts=5, odd=False)
        await self.command(self.sgl_rw(OP_READ, 12, 0x42, 12, pieces), SUCCESS)
        self.info("PI namespace: insert through an SGL, checked read with metadata through MPTR")
        pieces = self.split(8 * 512, parts=4, odd=False)
        await self.command(self.sgl_rw(OP_WRITE, 3, 0x80, 8, pieces, pract=True, eilbrt=0x80, apptag=0x99), SUCCESS)
        pieces = self.split(8 * 512, parts=3, odd=False)
        await self.command(self.sgl_rw(OP_READ, 3, 0x80, 8, pieces, prchk=7, eilbrt=0x80, apptag=0x99), SUCCESS)

        self.info("extended LBAs: metadata inside the SGL data space")
        pieces = [(SGL_DATA, n) for n in (100, 1000, 2000, 1100, 1000)]
        await self.command(self.sgl_rw(OP_WRITE, 7, 0x20, 10, pieces), SUCCESS)
        pieces = [(SGL_DATA, 1040), (SGL_BUCKET, 520), (SGL_DATA, 3640)]
        await self.command(self.sgl_rw(OP_READ, 7, 0x20, 10, pieces), SUCCESS)
        await self.rw(1, "r", 7, 0x20, 10)

        self.info("zero-length data blocks are skipped")
        pieces = [(SGL_DATA, 1536), (SGL_DATA, 0), (SGL_DATA, 2048), (SGL_DATA, 0), (SGL_DATA, 512)]
        await self.command(self.sgl_rw(OP_WRITE, 1, 0x1C0, 8, pieces, per_list=2), SUCCESS)
        await self.command(self.sgl_rw(OP_READ, 1, 0x1C0, 8, list(reversed(pieces)), per_list=3), SUCCESS)

        self.info("4 KiB blocks with extended metadata through an SGL")
        pieces = [(SGL_DATA, n) for n in (4000, 200, 3908, 100)]
        await self.command(self.sgl_rw(OP_WRITE, 9, 0x30, 2, pieces, per_list=2), SUCCESS)
        pieces = [(SGL_BUCKET, 4096), (SGL_DATA, 8), (SGL_DATA, 4104)]
        await self.command(self.sgl_rw(OP_READ, 9, 0x30, 2, pieces), SUCCESS)
        await self.rw(1, "r", 9, 0x30, 2)

        self.info("4 KiB blocks, one descriptor a list")
        pieces = [(SGL_DATA, n) for n in (4096, 2048, 2048, 4096)]
        await self.command(self.sgl_rw(OP_WRITE, 2, 0x10, 3, pieces, per_list=1), SUCCESS)
        await self.rw(1, "r", 2, 0x10, 3)

        self.info("31 descriptors in one unit are accepted")
        pieces = [(SGL_DATA, 128)] * 30 + [(SGL_DATA, 256)]
        await self.command(self.sgl_rw(OP_WRITE, 1, 0x200, 8, pieces, per_list=8), SUCCESS)
        await self.rw(1, "r", 1, 0x200, 8)

        self.info("a bad descriptor after the last one needed is never read")
        b = self.sgl()
        entries = b.buffers([(SGL_DATA, 2048), (SGL_DATA, 2048)])
        for _, addr, length in entries:
            self.host.fill(addr, b"\x5a" * length)
        descs = [sgl_descriptor(k, a, n) for k, a, n in entries] + [sgl_descriptor(0xF, 0, 16)]
        addr = b.place(descs)
        dptr = struct.unpack("<QQ", sgl_descriptor(SGL_LAST, addr, 16 * len(descs)))
        await self.command(rw_sqe(OP_READ, self.cid(1), 1, 0x200, 8, dptr[0], dptr[1], psdt=1), SUCCESS)

        self.info("byte-aligned data blocks of odd lengths, and odd bit buckets on a read")
        self.align = 1
        pieces = [(SGL_DATA, n) for n in (1, 511, 1023, 3, 2557, 5, 4092)]
        await self.command(self.sgl_rw(OP_WRITE, 1, 0x180, 16, pieces, per_list=3), SUCCESS)
        await self.rw(1, "r", 1, 0x180, 16)
        pieces = [(SGL_DATA, 33), (SGL_BUCKET, 1001), (SGL_DATA, 3001), (SGL_BUCKET, 7), (SGL_DATA, 4150)]
        await self.command(self.sgl_rw(OP_READ, 1, 0x180, 16, pieces, per_list=2), SUCCESS)
        pieces = [(SGL_DATA, 1041), (SGL_DATA, 3119), (SGL_DATA, 1040)]
        await self.command(self.sgl_rw(OP_READ, 7, 0x20, 10, pieces, per_list=2), SUCCESS)
        self.align = 4

        self.info("Dataset Management range list through an SGL")
        raw = b"".join(struct.pack("<IIQ", 0, 2, 0x180 + 4 * i) for i in range(4))
        b = self.sgl()
        entries = b.buffers([(SGL_DATA, 40), (SGL_DATA, 24)])
        self.host.fill(entries[0][1], raw[:40])
        self.host.fill(entries[1][1], raw[40:])
        dptr = b.build(entries, 2)
        sqe = dsm_sqe(self.cid(1), 1, 4, dptr[0], dptr[1])
        sqe.psdt = 1
        await self.command(sqe, SUCCESS)
        await self.rw(1, "r", 1, 0x180, 16)
        self.check_sgl_untouched()
        self.sb.final_check()


@pyuvm.test()
class SglErrorTest(DirectedTest, SglMixin):
    async def error(self, sqe, status, what):
        self.info("%s: expects %s", what, status_name(status))
        return await self.command(sqe, status, what)

    def dptr_list(self, descs, kind=SGL_LAST, cross_page=True):
        addr = self.sgl().place(descs, cross_page)
        return struct.unpack("<QQ", sgl_descriptor(kind, addr, 16 * len(descs)))

    def data_desc(self, length):
        addr = self.host.alloc(length, self.rng.randrange(0, PAGE, 4))
        self.host.fill(addr, self.pattern(length))
        self.sgl().record(addr, length)
        return sgl_descriptor(SGL_DATA, addr, length)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        await self.rw(1, "w", 1, 0x300, 64)

        await self.error(self.sgl_rw(OP_WRITE, 1, 0x300, 8, [(SGL_DATA, 1024), (SGL_BUCKET, 1024), (SGL_DATA, 2048)]),
                         SGL_DESC_INVALID, "bit bucket on a write")
        await self.error(self.sgl_rw(OP_COMPARE, 1, 0x300, 8, [(SGL_DATA, 1024), (SGL_BUCKET, 3072)]),
                         SGL_DESC_INVALID, "bit bucket on a Compare (host to controller)")

        inner = self.sgl().place([self.data_desc(4096)], False)
        d = self.dptr_list([sgl_descriptor(SGL_SEGMENT, inner, 16), self.data_desc(4096)], SGL_SEGMENT)
        await self.error(rw_sqe(OP_READ, self.cid(1), 1, 0x300, 8, d[0], d[1], psdt=1), SGL_DESC_INVALID,
                         "Segment descriptor that is not last in its list")
        d = self.dptr_list([sgl_descriptor(SGL_LAST, inner, 16), self.data_desc(4096)], SGL_SEGMENT)
        await self.error(rw_sqe(OP_READ, self.cid(1), 1, 0x300, 8, d[0], d[1], psdt=1), SGL_DESC_INVALID,
                         "Last Segment descriptor that is not last in its list")
        d = self.dptr_list([self.data_desc(512), sgl_descriptor(SGL_SEGMENT, inner, 16)], SGL_LAST)
        await self.error(rw_sqe(OP_READ, self.cid(1), 1, 0x300, 8, d[0], d[1], psdt=1), SGL_DESC_INVALID,
                         "Segment descriptor inside a Last Segment list")
        list_addr = self.sgl().place([self.data_desc(4096)], False)
        for length, addr, what in ((0, list_addr, "zero length"), (24, list_addr, "length not a multiple of 16"),
                                   (16, list_addr + 8, "address not a multiple of 16")):
            d = struct.unpack("<QQ", sgl_descriptor(SGL_LAST, addr, length))
            await self.error(rw_sqe(OP_READ, self.cid(1), 1, 0x300, 8, d[0], d[1], psdt=1), SGL_DESC_INVALID,
                             f"Last Segment with {what}")

        await self.error(self.sgl_rw(OP_READ, 1, 0x300, 8, [(SGL_DATA, 2000), (SGL_DATA, 2000)]),
                         DATA_SGL_LENGTH, "read whose data blocks end inside its only unit")
        await self.error(self.sgl_rw(OP_WRITE, 1, 0x308, 16, [(SGL_DATA, 4096), (SGL_DATA, 1000)]),
                         DATA_SGL_LENGTH, "write whose data blocks end inside its second unit")

        d = self.dptr_list([self.data_desc(1024), sgl_descriptor(0x5, 0x1000, 3072)])
        await self.error(rw_sqe(OP_READ, self.cid(1), 1, 0x300, 8, d[0], d[1], psdt=1), SGL_TYPE_INVALID,
                         "descriptor type 5h in a list")
        d = struct.unpack("<QQ", sgl_descriptor(0xE, self.host.alloc(4096), 4096))
        await self.error(rw_sqe(OP_READ, self.cid(1), 1, 0x300, 8, d[0], d[1], psdt=1), SGL_TYPE_INVALID,
                         "descriptor type Eh in DPTR")

        # A unit may use any number of data descriptors
        await self.error(self.sgl_rw(OP_WRITE, 1, 0x320, 8, [(SGL_DATA, 128)] * 32, per_list=8),
                         SUCCESS, "32 descriptors in one write unit")
        await self.error(self.sgl_rw(OP_READ, 1, 0x300, 8, [(SGL_DATA, 128)] * 32, per_list=8),
                         SUCCESS, "32 descriptors in one read unit")
        await self.error(self.sgl_rw(OP_READ, 1, 0x300, 16, [(SGL_DATA, 4096)] + [(SGL_DATA, 128)] * 32,
                                     per_list=11), SUCCESS, "32 descriptors in the second unit of a read")

        sqe = self.sgl_rw(OP_READ, 1, 0x300, 8, [(SGL_DATA, 4096)])
        sqe.psdt = 2
        await self.error(sqe, INVALID_FIELD, "PSDT 10b")

        self.info("a descriptor list read that fails gives Data Transfer Error")
        lists = []
        entries = self.sgl().buffers([(SGL_DATA, 2048), (SGL_DATA, 2048)])
        region = self.host.alloc(2 * PAGE)
        self.host.fill(region + 0x100, b"".join(sgl_descriptor(k, a, n) for k, a, n in entries))
        self.sgl().record(region + 0x100, 32)
        lists.append(region)
        d = struct.unpack("<QQ", sgl_descriptor(SGL_LAST, region + 0x100, 32))
        mem = self.p.host_mem
        mem.read_error = lambda addr, length: region <= addr < region + 2 * PAGE
        exp = self.issue(1, rw_sqe(OP_READ, self.cid(1), 1, 0x300, 8, d[0], d[1], psdt=1))
        if self.cfg.sgl_en:
            exp.status = DATA_XFER_ERROR
        else:
            self.expect_status(exp, INVALID_FIELD, "SGL read without SGL support")
        await self.ring(1)
        await self.wait_done(30_000, [exp])
        mem.read_error = lambda addr, length: False
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 1 & 1 == 0, "CSTS.CFS set by a failed descriptor read of a known command")

        self.info("the controller keeps working after the SGL errors")
        await self.rw(1, "r", 1, 0x300, 64)
        await self.command(self.sgl_rw(OP_READ, 1, 0x300, 8, [(SGL_DATA, 4096)]), SUCCESS)
        self.check_sgl_untouched()
        self.sb.final_check()


# Reduced builds
@pyuvm.test()
class ReducedFeatureTest(DirectedTest):
    async def body(self):
        if not self.cfg.wrr_en:
            await self.no_wrr_registers()
        await self.bring_up(queues=(1, 2), depth=64, vectors=6)
        if not self.cfg.sgl_en:
            await self.no_sgl()
        if not self.cfg.pi_en:
            await self.no_pi()
        if not self.cfg.wrr_en:
            await self.no_wrr_arbitration()
        self.sb.final_check()

    async def no_sgl(self):
        await self.rw(1, "w", 1, 0x40, 16)
        self.info("every opcode with PSDT 01b or 10b completes with Invalid Field")
        buf = self.host.alloc(8192)
        sqes = []
        for psdt in (1, 2):
            for opcode in (OP_READ, OP_WRITE, OP_COMPARE):
                sqes.append(rw_sqe(opcode, self.cid(1), 1, 0x40, 16, buf, buf + PAGE, psdt=psdt))
            sqes.append(rw_sqe(OP_WRITE_ZEROES, self.cid(1), 1, 0x40, 16, psdt=psdt))
            sqes.append(rw_sqe(OP_VERIFY, self.cid(1), 1, 0x40, 16, psdt=psdt))
            sqes.append(Sqe(OP_FLUSH, self.cid(1), nsid=1, psdt=psdt))
            dsm = self.dsm_cmd(1, 1, [(0, 16, 0x40)])
            dsm.psdt = psdt
            sqes.append(dsm)
        exps = await self.run_commands(1, sqes)
        for exp in exps:
            self.expect_status(exp, INVALID_FIELD, f"opcode {exp.sqe.opcode:#04x} PSDT {exp.sqe.psdt}")
        self.info("blocks are untouched by the rejected commands")
        await self.rw(1, "r", 1, 0x40, 16)

    async def no_pi(self):
        ns = self.namespaces[3]
        self.info("PI namespace without the protection engine: PRINFO ignored, metadata passed")
        data = self.pattern(8 * 512)
        await self.rw(1, "w", 3, 0x10, 8, data=data, meta=b"\x11" * 64, prchk=7, pract=True)
        await self.rw(1, "r", 3, 0x10, 8, prchk=7, pract=True)
        await self.rw(1, "r", 3, 0x10, 8)
        await self.command(rw_sqe(OP_VERIFY, self.cid(1), 3, 0x10, 8, prchk=7), SUCCESS)
        await self.compare(1, 3, 0x10, 8, expect=SUCCESS, pract=True, prchk=7)
        await self.compare(1, 3, 0x10, 8, corrupt=True, expect=COMPARE_FAILURE, pract=True)
        self.info("Write Zeroes with PRACT writes zero metadata")
        await self.command(rw_sqe(OP_WRITE_ZEROES, self.cid(1), 3, 0x20, 8, pract=True, eilbrt=0x20), SUCCESS)
        await self.rw(1, "r", 3, 0x20, 8, prchk=7, eilbrt=0x20)
        self.check(ns.pi_type == 1, "namespace 3 is not formatted with PI")

    async def no_wrr_registers(self):
        self.info("CC.AMS 001b is stored as 000b without weighted round robin")
        await self.host.write32(R.CC, 1 << 11 | 6 << 16 | 4 << 20)
        cc = await self.host.read32(R.CC)
        self.check(cc >> 11 & 7 == 0, f"CC.AMS reads {cc >> 11 & 7:#b} in a build without WRR")
        await self.fw.write(R.ARB, 0x80 | 3)
        arb = await self.fw.read(R.ARB)
        self.check(arb >> 7 & 1 == 0, f"ARB.WRR reads 1 in a build without WRR (ARB {arb:#x})")
        await self.fw.write(R.ARB, 3)

    async def no_wrr_arbitration(self):
        self.info("urgent and low-priority queues still take turns")
        for qid, prio in ((3, 3), (4, 0)):
            cqe = await self.host.create_io_queue_pair(qid, 256, prio=prio)
            self.check(cqe is not None and cqe.status == SUCCESS, f"queue pair {qid} not created")
        await self.fw.write(R.ARB, 0x80 | 3)
        sqs = {qid: self.host.sqs[qid] for qid in (3, 4)}
        reads = []

        def hook(addr, length, arid, cycle):
            for qid, sq in sqs.items():
                if sq.base <= addr < sq.base + 64 * sq.depth:
                    reads.append((qid, length // 64))

        self.p.host_mem.read_hooks.append(hook)
        low = [self.issue(3, Sqe(0x7E, self.cid(3), nsid=1)) for _ in range(96)]
        urgent = [self.issue(4, Sqe(0x7E, self.cid(4), nsid=1)) for _ in range(96)]
        await self.ring(3)
        await self.ring(4)
        await self.wait_done(40_000, low + urgent)
        self.p.host_mem.read_hooks.remove(hook)

        # Arbitration decides the order of the fetch reads. Completions follow the order in which
        # the host returns those reads, which the host model draws at random between read IDs.
        left = {3: 96, 4: 96}
        repeats = []
        previous = None
        for qid, count in reads:
            other = 7 - qid
            if qid == previous and 0 < left[other] < 96:
                repeats.append(qid)
            left[qid] -= count
            previous = qid
        order = "".join("L" if qid == 3 else "U" for qid, _ in reads)
        self.info("fetch reads, L low and U urgent: %s", order)
        self.check(reads and not repeats, f"{len(repeats)} fetch reads repeat a queue while the other has SQEs "
                   f"left, order {order}")
        self.check(all(count == 0 for count in left.values()), f"SQEs left unfetched or fetched twice: {left}")
        if all(e.completed for e in low + urgent):
            last_urgent = max(e.completed for e in urgent)
            ahead = sum(1 for e in low if e.completed < last_urgent)
            self.info("%d low-priority commands completed before the last urgent one", ahead)
