"""Host driver: queues in host memory, doorbells, PRP lists and SGLs"""

import struct

import cocotb
from cocotb.triggers import ClockCycles, Event, Lock, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster

from . import regmap as R
from .coverage import Coverage

PAGE = 4096
MSIX_BASE = 0xFEE0_0000
ADMIN_SQ_BASE = 0x0010_0000
ADMIN_CQ_BASE = 0x0020_0000
IO_SQ_BASE = 0x1_0000_0000
IO_CQ_BASE = 0x2_0000_0000
DATA_BASE = 0x4_0000_0000
LIST_BASE = 0x8_0000_0000


def msix_address(vector):
    return MSIX_BASE + 16 * vector


class SubmissionQueue:
    def __init__(self, qid, base, depth, cqid):
        self.qid = qid
        self.base = base
        self.depth = depth
        self.cqid = cqid
        self.tail = 0
        self.rung_tail = 0
        self.head = 0
        self.unrung = []

    def slot_address(self, index):
        return self.base + 64 * index


class CompletionQueue:
    def __init__(self, qid, base, depth, vector, ien=True):
        self.qid = qid
        self.base = base
        self.depth = depth
        self.vector = vector
        self.ien = ien
        self.head = 0
        self.phase = 1
        self.hold_head = False
        self.entries = []

    def contains(self, addr):
        return self.base <= addr < self.base + 16 * self.depth


class Cqe:
    __slots__ = ("dw0", "dw1", "sqhd", "sqid", "cid", "phase", "sct", "sc", "more", "dnr", "cycle", "cqid")

    def __init__(self, raw, cycle, cqid):
        dw0, dw1, dw2, dw3 = struct.unpack("<4I", raw)
        self.dw0 = dw0
        self.dw1 = dw1
        self.sqhd = dw2 & 0xFFFF
        self.sqid = dw2 >> 16
        self.cid = dw3 & 0xFFFF
        self.phase = (dw3 >> 16) & 1
        self.sc = (dw3 >> 17) & 0xFF
        self.sct = (dw3 >> 25) & 0x7
        self.more = (dw3 >> 30) & 1
        self.dnr = dw3 >> 31
        self.cycle = cycle
        self.cqid = cqid

    @property
    def status(self):
        return (self.sct, self.sc)


class HostDriver:
    """Owns host memory layout, the admin queue and every I/O queue pair."""

    def __init__(self, dut, clock, reset, cycles, mem, log):
        self.dut = dut
        self.clock = clock
        self.cycles = cycles
        self.mem = mem
        self.log = log
        self.bar = AxiMaster(AxiBus.from_prefix(dut, "bar_axi"), clock, reset, False)
        self.sqs = {}
        self.cqs = {}
        self.cqe_handlers = []
        self.msix = []
        self.cq_event = Event()
        self.cq_write_cycle = {}
        self.next_data = DATA_BASE
        self.next_list = LIST_BASE
        self.admin_cid = 0
        self.admin_done = {}
        self.admin_result = {}
        self.doorbell_log = []
        self.bar_lock = Lock()
        self.coverage = Coverage()
        self.masked_vectors = set()
        self.masked_cqe_vectors = set()
        self.unmasked_pending = set()
        mem.write_hooks.append(self._on_host_write)
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._cq_service())

    # Register access, one BAR0 access at a time as a CPU issues MMIO
    async def write32(self, addr, value):
        async with self.bar_lock:
            await self.bar.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))

    async def write64(self, addr, value):
        async with self.bar_lock:
            await self.bar.write(addr, value.to_bytes(8, "little"))

    async def read32(self, addr):
        async with self.bar_lock:
            return int.from_bytes((await self.bar.read(addr, 4)).data, "little")

    async def read64(self, addr):
        async with self.bar_lock:
            return int.from_bytes((await self.bar.read(addr, 8)).data, "little")

    # Memory allocation
    def alloc(self, size, offset=0):
        """Page-aligned buffer plus offset; never shares a page with another buffer."""
        addr = self.next_data + offset
        pages = (offset + size + PAGE - 1) // PAGE + 1
        self.next_data += pages * PAGE
        return addr

    def alloc_list_page(self):
        addr = self.next_list
        self.next_list += PAGE
        return addr

    def fill(self, addr, data):
        self.mem.mem.write(addr, bytes(data))

    def read(self, addr, length):
        return self.mem.mem.read(addr, length)

    def read_qword(self, addr):
        return int.from_bytes(self.mem.mem.read(addr, 8), "little")

    # PRP construction
    def build_prp(self, length, offset=0, list_entries_before_chain=None):
        """Buffer of length bytes at a page offset: (prp1, prp2, buffer address, list pages).

        list_entries_before_chain places the PRP list so that only that many entries
        fit before the end of its page, which forces a chain to a second list page.
        """
        buf = self.alloc(length, offset)
        first = min(length, PAGE - offset)
        remaining = length - first
        pages = []
        addr = buf - offset + PAGE
        while remaining > 0:
            pages.append(addr)
            addr += PAGE
            remaining -= PAGE
        list_pages = []
        if not pages:
            prp2 = 0
        elif len(pages) == 1:
            prp2 = pages[0]
        else:
            page = self.alloc_list_page()
            list_pages.append(page)
            slots_before_end = list_entries_before_chain
            start = page + PAGE - 8 * (slots_before_end + 1) if slots_before_end else page
            prp2 = start
            pointer = start
            for index, data_page in enumerate(pages):
                at_last_slot = pointer % PAGE == PAGE - 8
                if at_last_slot and len(pages) - index > 1:
                    nxt = self.alloc_list_page()
                    list_pages.append(nxt)
                    self.fill(pointer, nxt.to_bytes(8, "little"))
                    pointer = nxt
                self.fill(pointer, data_page.to_bytes(8, "little"))
                pointer += 8
        return buf, buf, prp2, list_pages

    def build_sgl(self, pieces):
        """SGL over (length, bucket) pieces: first descriptor and allocated buffers."""
        descriptors = []
        buffers = []
        for length, bucket in pieces:
            addr = self.alloc(length, 0)
            buffers.append((addr, length, bucket))
            descriptors.append(struct.pack("<QI3xB", addr, length, (1 if bucket else 0) << 4))
        if len(descriptors) == 1:
            first = descriptors[0]
        else:
            seg = self.alloc_list_page()
            self.fill(seg, b"".join(descriptors))
            first = struct.pack("<QI3xB", seg, 16 * len(descriptors), 3 << 4)
        dptr1, dptr2 = struct.unpack("<QQ", first)
        return dptr1, dptr2, buffers

    # Controller enable
    async def program_msix(self, vectors, masked=()):
        for vector in range(vectors):
            base = R.MSIX_TABLE + 16 * vector
            await self.write64(base, msix_address(vector))
            await self.write32(base + 8, 0xC0DE_0000 | vector)
            await self.write32(base + 12, 1 if vector in masked else 0)
            self._track_mask(vector, vector in masked)

    async def set_vector_mask(self, vector, masked):
        await self.write32(R.MSIX_TABLE + 16 * vector + 12, int(masked))
        self._track_mask(vector, masked)

    # Track masked vectors for the pending-on-unmask cover point
    def _track_mask(self, vector, masked):
        if masked:
            self.masked_vectors.add(vector)
        elif vector in self.masked_vectors:
            self.masked_vectors.discard(vector)
            if vector in self.masked_cqe_vectors:
                self.masked_cqe_vectors.discard(vector)
                self.unmasked_pending.add(vector)

    async def enable(self, admin_depth=32, timeout=20000, ams=0):
        self.sqs[0] = SubmissionQueue(0, ADMIN_SQ_BASE, admin_depth, 0)
        self.cqs[0] = CompletionQueue(0, ADMIN_CQ_BASE, admin_depth, 0)
        self.mem.mem.write(ADMIN_CQ_BASE, bytes(16 * admin_depth))
        await self.write32(R.AQA, (admin_depth - 1) | (admin_depth - 1) << 16)
        await self.write64(R.ASQ, ADMIN_SQ_BASE)
        await self.write64(R.ACQ, ADMIN_CQ_BASE)
        await self.write32(R.CC, 1 | ams << 11 | 6 << 16 | 4 << 20)
        self.log.info("host: CC.EN set, waiting for CSTS.RDY")
        return await self.wait_ready(True, timeout)

    async def wait_ready(self, value, timeout):
        start = self.cycles.now
        while self.cycles.now - start < timeout:
            csts = await self.read32(R.CSTS)
            if bool(csts & 1) == value:
                return self.cycles.now - start
            await ClockCycles(self.clock, 32)
        return None

    async def disable(self):
        await self.write32(R.CC, 6 << 16 | 4 << 20)

    def forget_queues(self):
        self.sqs = {}
        self.cqs = {}

    # Submission
    def submit(self, sqid, sqe_bytes):
        sq = self.sqs[sqid]
        addr = sq.slot_address(sq.tail)
        self.mem.mem.write(addr, sqe_bytes)
        sq.unrung.append(addr)
        sq.tail = (sq.tail + 1) % sq.depth
        return addr

    async def ring(self, sqid):
        """Write the SQ tail doorbell; returns the first cycle the write data is presented."""
        sq = self.sqs[sqid]
        tail = sq.tail
        if tail < sq.rung_tail:
            self.coverage.hit("queue.sq_wrap")
        sq.rung_tail = tail
        sq.unrung = []
        async with self.bar_lock:
            data = tail.to_bytes(4, "little")
            write = cocotb.start_soon(self.bar.write(R.sq_doorbell(sqid), data))
            edge = RisingEdge(self.clock)
            while True:
                await edge
                if int(self.dut.bar_axi_wvalid.value) or write.done():
                    break
            cycle = self.cycles.now
            self.doorbell_log.append((cycle, sqid, tail))
            await write
        return cycle

    async def ring_raw(self, qid, value, cq=False):
        await self.write32(R.cq_doorbell(qid) if cq else R.sq_doorbell(qid), value)

    # Admin commands
    async def admin(self, opcode, cdw10=0, cdw11=0, prp1=0, timeout=40000):
        cid = self.admin_cid
        self.admin_cid = (self.admin_cid + 1) & 0xFFFF
        words = [opcode | cid << 16, 0, 0, 0, 0, 0, prp1 & 0xFFFFFFFF, prp1 >> 32, 0, 0,
                 cdw10, cdw11, 0, 0, 0, 0]
        done = Event()
        self.admin_done[cid] = done
        self.admin_result.pop(cid, None)
        self.submit(0, struct.pack("<16I", *words))
        await self.ring(0)
        start = self.cycles.now
        while not done.is_set() and self.cycles.now - start < timeout:
            await ClockCycles(self.clock, 16)
        if not done.is_set():
            return None
        return self.admin_result.pop(cid)

    async def admin_batch(self, commands, timeout=40000):
        """Submit admin commands (opcode, cdw10, cdw11) under one doorbell; returns their CQEs, None when missing."""
        waits = []
        for opcode, cdw10, cdw11 in commands:
            cid = self.admin_cid
            self.admin_cid = (self.admin_cid + 1) & 0xFFFF
            words = [opcode | cid << 16] + [0] * 9 + [cdw10, cdw11, 0, 0, 0, 0]
            done = Event()
            self.admin_done[cid] = done
            self.admin_result.pop(cid, None)
            self.submit(0, struct.pack("<16I", *words))
            waits.append((cid, done))
        await self.ring(0)
        start = self.cycles.now
        while not all(done.is_set() for _, done in waits) and self.cycles.now - start < timeout:
            await ClockCycles(self.clock, 16)
        return [self.admin_result.pop(cid) if done.is_set() else None for cid, done in waits]

    async def create_io_queue_pair(self, qid, sq_depth, cq_depth=None, vector=None, ien=True, prio=0):
        cq_depth = cq_depth or sq_depth
        vector = qid if vector is None else vector
        cq_base = IO_CQ_BASE + (qid << 20)
        sq_base = IO_SQ_BASE + (qid << 23)
        self.mem.mem.write(cq_base, bytes(16 * cq_depth))
        self.cqs[qid] = CompletionQueue(qid, cq_base, cq_depth, vector, ien)
        cqe = await self.admin(0x05, (cq_depth - 1) << 16 | qid, vector << 16 | int(ien) << 1 | 1, cq_base)
        if cqe is None or cqe.status != (0, 0):
            return cqe
        self.sqs[qid] = SubmissionQueue(qid, sq_base, sq_depth, qid)
        return await self.admin(0x01, (sq_depth - 1) << 16 | qid, qid << 16 | prio << 1 | 1, sq_base)

    # Completion side
    def _on_host_write(self, written, cycle, awid):
        for addr, data in written:
            if addr >= MSIX_BASE and addr < MSIX_BASE + 16 * 256:
                vector = (addr - MSIX_BASE) // 16
                value = int.from_bytes(data[:4], "little")
                self.msix.append((vector, value, cycle, len(data)))
                self.coverage.hit("msix.message")
                if vector in self.unmasked_pending:
                    self.unmasked_pending.discard(vector)
                    self.coverage.hit("msix.pending_on_unmask")
                continue
            for cq in self.cqs.values():
                if cq.contains(addr):
                    if cq.vector in self.masked_vectors and cq.ien:
                        self.masked_cqe_vectors.add(cq.vector)
                    self.cq_write_cycle[addr - addr % 16] = cycle
                    self.cq_event.set()

    async def _cq_service(self):
        while True:
            await self.cq_event.wait()
            self.cq_event.clear()
            for cq in list(self.cqs.values()):
                consumed = 0
                if cq.hold_head:
                    continue
                while True:
                    addr = cq.base + 16 * cq.head
                    raw = self.mem.mem.read(addr, 16)
                    if (raw[14] & 1) != cq.phase:
                        break
                    cqe = Cqe(raw, self.cq_write_cycle.get(addr, self.cycles.now), cq.qid)
                    cq.entries.append(cqe)
                    cq.head = (cq.head + 1) % cq.depth
                    if cq.head == 0:
                        cq.phase ^= 1
                        self.coverage.hit("queue.cq_wrap")
                    consumed += 1
                    if consumed == cq.depth - 1:
                        self.coverage.hit("queue.cq_full")
                    if cq.qid == 0 and cqe.cid in self.admin_done:
                        done = self.admin_done.pop(cqe.cid)
                        self.admin_result[cqe.cid] = cqe
                        done.set()
                    for handler in self.cqe_handlers:
                        handler(cqe)
                if consumed:
                    await self.write32(R.cq_doorbell(cq.qid), cq.head)

    async def release_cq(self, qid):
        cq = self.cqs[qid]
        cq.hold_head = False
        self.cq_event.set()
