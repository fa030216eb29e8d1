"""SGL walk failures, the namespace entry under format and round robin order"""

import json
import os
import struct
import warnings

import cocotb
import pyuvm

from cocotb_traffic import SGL_DATA, SGL_LAST, SGL_SEGMENT, sgl_descriptor
from cocotb_verify import VerifyTest
from env import regmap as R
from env.axi_mem import SLVERR
from env.host import IO_SQ_BASE
from env.streams import BE_DEALLOC, BE_WRITE
from model import (DATA_XFER_ERROR, INVALID_OPCODE, LBA_OUT_OF_RANGE, OP_READ, OP_WRITE, SGL_TYPE_INVALID,
                   SUCCESS, Sqe, rw_sqe, status_name)
from model.arb_model import RoundRobinModel

warnings.filterwarnings("ignore", category=DeprecationWarning)

PAGE = 4096

# NVMe 2.0 leaves descriptor types 6h to Eh reserved
SGL_RESERVED = 0x6


# SGL walk failures
class SglWalkFailTest(VerifyTest):
    """4 KiB commands over 64 data blocks in four chained descriptor segments, failing in the walk."""

    config = dict(watchdog=300_000, be_latency=600)
    opcode = OP_READ
    DESCRIPTORS = 64
    PER_LIST = 16
    FIRST_LBA = 0x600
    BYSTANDER_OFFSET = 0x100

    def bound(self):
        """Cycles from the doorbell to the CQE of one command of this shape."""
        # Five dependent host reads (the SQE, then the four descriptor segments, each address taken from
        # the one before), each a host round trip plus 100 cycles of fetch, walk and DMA issue. A Write
        # reads its data after the walk, which makes six. Then the back-end round trip of the unit and
        # 1,000 cycles for its 128 data beats, the CQE and the handshakes between. A failing walk reads
        # fewer segments, so the same bound holds.
        serial = 6 if self.opcode == OP_WRITE else 5
        return serial * (self.cfg.host_latency + 100) + self.cfg.be_latency + 1000

    def layout(self, bad_type_at=None):
        """DPTR, data block addresses and segment (address, length) of a fresh 64-descriptor SGL."""
        size = PAGE // self.DESCRIPTORS
        addrs = [self.host.alloc(size, self.rng.randrange(0, PAGE - size)) for _ in range(self.DESCRIPTORS)]
        descs = [sgl_descriptor(SGL_DATA, a, size) for a in addrs]
        if bad_type_at is not None:
            descs[bad_type_at] = sgl_descriptor(SGL_RESERVED, addrs[bad_type_at], size)
        lists = [descs[i:i + self.PER_LIST] for i in range(0, len(descs), self.PER_LIST)]

        # Place each segment inside one 512-byte block, so that each one is a single host read
        places = [self.host.alloc_list_page() + 512 * self.rng.randrange(PAGE // 512) for _ in lists]
        spans = []
        for index, body in enumerate(lists):
            body = list(body)
            if index + 1 < len(lists):
                kind = SGL_LAST if index + 2 == len(lists) else SGL_SEGMENT
                length = 16 * (len(lists[index + 1]) + (1 if index + 2 < len(lists) else 0))
                body.append(sgl_descriptor(kind, places[index + 1], length))
            self.host.fill(places[index], b"".join(body))
            spans.append((places[index], 16 * len(body)))
        dptr = struct.unpack("<QQ", sgl_descriptor(SGL_SEGMENT, places[0], spans[0][1]))
        return dptr, addrs, spans

    def sgl_command(self, slba, bad_type_at=None, opcode=None):
        opcode = opcode if opcode is not None else self.opcode
        dptr, addrs, spans = self.layout(bad_type_at)
        size = PAGE // self.DESCRIPTORS
        data = self.pattern(PAGE)
        for index, addr in enumerate(addrs):
            piece = data[index * size:(index + 1) * size] if opcode == OP_WRITE else b"\x5a" * size
            self.host.fill(addr, piece)
        sqe = rw_sqe(opcode, self.cid(1), 1, slba, 8, dptr[0], dptr[1], psdt=1)
        return sqe, addrs, spans

    def watch_reads(self, spans):
        """Count the host reads of each segment."""
        counts = [0] * len(spans)

        def hook(addr, length, arid, cycle):
            for index, (lo, n) in enumerate(spans):
                if addr < lo + n and lo < addr + length:
                    counts[index] += 1

        self.p.host_mem.read_hooks.append(hook)
        return counts, hook

    def saved_blocks(self, slba):
        ns = self.namespaces[1]
        return {ns.base + lba: self.model.blocks.get(ns.base + lba) for lba in range(slba, slba + 8)}

    def restore_blocks(self, saved):
        # A failed Write of one unit never reaches the back end, so its blocks keep their old contents
        for glba, content in saved.items():
            self.model.unknown.discard(glba)
            if content is None:
                self.model.blocks.pop(glba, None)
            else:
                self.model.blocks[glba] = content

    def good_writes(self, slba, since):
        """Back-end write requests for the blocks since a cycle that carried data as good."""
        ns = self.namespaces[1]
        lo, hi = ns.base + slba, ns.base + slba + 8
        found = []
        for req in self.p.ftl.stream:
            if req.op == BE_WRITE and req.accepted >= since and req.glba < hi and lo < req.glba + req.nblocks:
                if any(version.state != "poisoned" for version in req.versions):
                    found.append((req.accepted, req.glba, req.nblocks, [v.state for v in req.versions]))
        return found

    async def run_one(self, exp, label):
        rung = await self.ring(1)
        await self.wait_done(self.bound() + 4000, [exp])
        if exp.completed is None:
            self.info("%s: no CQE %d cycles after the doorbell", label, self.now - rung)

            # The blocks of a Write left without an answer hold either contents from now on
            if exp.sqe.opcode == OP_WRITE:
                ns = self.namespaces[exp.sqe.nsid]
                self.model.unknown.update(range(ns.base + exp.sqe.slba, ns.base + exp.sqe.slba + 8))
            return None
        took = exp.completed - rung
        self.info("%s: %s after %d cycles (bound %d)", label, status_name(exp.cqe.status), took, self.bound())
        self.check(took <= self.bound(), f"{label}: CQE {took} cycles after the doorbell, bound {self.bound()}")
        return took

    async def failing_case(self, slba, fault):
        """One failing command, the next command on the queue and a passing SGL command of the same shape."""
        kind = "Write" if self.opcode == OP_WRITE else "Read"
        label = f"{kind} {fault}"
        mem = self.p.host_mem
        saved = self.saved_blocks(slba)
        sqe, addrs, spans = self.sgl_command(slba, bad_type_at=40 if fault == "descriptor 41 type 6h" else None)
        counts, hook = self.watch_reads(spans)
        second_lo, second_len = spans[1]
        answers = []

        # Answer reads of the second segment with SLVERR: every read, or every read after the first
        def read_error(addr, length):
            if not (addr < second_lo + second_len and second_lo < addr + length):
                return False
            failed = fault == "segment 2 SLVERR" or (fault == "segment 2 SLVERR on a second read" and bool(answers))
            answers.append(failed)
            return failed

        mem.read_error = read_error
        self.info("%s: 64 descriptors of 64 bytes in segments of %d, %d bytes in DPTR segment", label, self.PER_LIST,
                  spans[0][1])
        exp = self.issue(1, sqe)
        if fault == "descriptor 41 type 6h":
            self.check(exp.status == SGL_TYPE_INVALID, f"{label}: model gives {status_name(exp.status)}")
        elif fault == "segment 2 SLVERR":
            exp.status = DATA_XFER_ERROR
        else:
            exp.alt_status = {DATA_XFER_ERROR}
        if self.opcode == OP_WRITE and exp.status != SUCCESS:
            self.restore_blocks(saved)

        # Rung with an SGL Read of the same shape on other blocks, which another lane walks meanwhile
        bystander = self.issue(1, self.sgl_command(slba + self.BYSTANDER_OFFSET, opcode=OP_READ)[0])
        await self.run_one(exp, label)
        await self.wait_done(self.bound() + 4000, [bystander])
        if bystander.completed is not None:
            took = bystander.completed - bystander.doorbell
            self.info("%s: SGL Read alongside, %s after %d cycles", label, status_name(bystander.cqe.status), took)
            self.check(took <= self.bound(), f"{label}: SGL Read alongside took {took} cycles, bound {self.bound()}")
        mem.read_error = lambda addr, length: False
        mem.read_hooks.remove(hook)
        self.info("%s: host reads of the four segments %s, %d of the second answered with SLVERR", label, counts,
                  sum(answers))
        self.check(max(counts) <= 1, f"{label}: segments read {counts} times, a block is read at most once")

        # The re-read case passes only when no read of the unit failed
        if exp.completed is not None and fault == "segment 2 SLVERR on a second read":
            want = DATA_XFER_ERROR if any(answers) else SUCCESS
            self.check(exp.cqe.status == want, f"{label}: {status_name(exp.cqe.status)} after {sum(answers)} failed "
                       f"reads of segment 2, expected {status_name(want)}")
            if exp.cqe.status != SUCCESS and self.opcode == OP_WRITE:
                self.restore_blocks(saved)
        if exp.completed is not None and exp.cqe.status != SUCCESS:
            # Watch the command's data blocks for host writes after its CQE
            for addr in addrs:
                self.sb.buffer_pages.setdefault(addr // PAGE, []).append((addr, addr + PAGE // self.DESCRIPTORS, exp))

        self.info("%s: next command on the queue, a PRP read of the same blocks", label)
        await self.rw(1, "r", 1, slba, 8)
        if self.opcode == OP_WRITE and exp.completed is not None and exp.cqe.status != SUCCESS:
            good = self.good_writes(slba, exp.doorbell)
            self.check(not good, f"{label}: back-end write requests with good data for the failed unit: {good[:2]}")

        self.info("%s: the same shape without a fault", label)
        sqe, _, spans = self.sgl_command(slba)
        counts, hook = self.watch_reads(spans)
        exp = self.issue(1, sqe)
        self.check(exp.status == SUCCESS, f"{label}, passing: model gives {status_name(exp.status)}")
        await self.run_one(exp, f"{label}, passing")
        mem.read_hooks.remove(hook)
        self.info("%s, passing: host reads of the four segments %s", label, counts)
        self.check(counts == [1] * len(spans), f"{label}, passing: segments read {counts} times, once expected")
        if self.opcode == OP_WRITE:
            await self.rw(1, "r", 1, slba, 8)

        # Every slot is back once the queue is idle, the failed unit's included
        slots = (await self.fw.read(R.SLOTS_IN_USE)) & 0xFF
        self.info("%s: SLOTS_IN_USE %d after the three commands", label, slots)
        self.check(slots == 0, f"{label}: SLOTS_IN_USE {slots} with no command in flight")

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        self.env.coverage.hit("sgl.walk_fail_deep")
        faults = ["segment 2 SLVERR", "segment 2 SLVERR on a second read", "descriptor 41 type 6h"]
        await self.rw(1, "w", 1, self.FIRST_LBA, 8 * len(faults))
        await self.rw(1, "w", 1, self.FIRST_LBA + self.BYSTANDER_OFFSET, 8 * len(faults))
        for index, fault in enumerate(faults):
            await self.failing_case(self.FIRST_LBA + 8 * index, fault)
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 1 & 1 == 0, "CSTS.CFS set by a failed descriptor read of a known command")
        self.sb.final_check()


@pyuvm.test()
class SglWalkFailReadTest(SglWalkFailTest):
    opcode = OP_READ


@pyuvm.test()
class SglWalkFailWriteTest(SglWalkFailTest):
    opcode = OP_WRITE


# Namespace entry under format
@pyuvm.test()
class FormatEntryGuardTest(VerifyTest):
    """Firmware writes to the namespace table while a format of namespace 2 is BUSY."""

    config = dict(watchdog=300_000, be_latency=600)
    FMT_NSWR = 1 << 4
    RANGE = (0x1000, 0x100)
    MOVED_BASE = (1 << 28) + (20 << 22)

    def entry(self, nsid):
        return R.NS_TABLE + 32 * (nsid - 1)

    async def fw_write(self, addr, value):
        """Firmware write that returns its AXI response code."""
        resp = await self.fw.axil.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        return int(resp.resp)

    async def start_format(self, nsid, start, count):
        await self.fw.write64(R.FMT_SLBA_LO, start)
        await self.fw.write64(R.FMT_NLB_LO, count)
        await self.fw.write(R.FMT_CTRL, nsid | R.FMT_START)
        return len(self.p.ftl.stream)

    async def finish_format(self, label, timeout=20_000):
        begin = self.now
        while self.now - begin < timeout:
            status = await self.fw.read(R.FMT_STATUS)
            if status & R.FMT_DONE and not status & R.FMT_BUSY:
                return status
            await self.cycles(8)
        self.check(False, f"{label}: FMT_STATUS.DONE not set after {timeout} cycles")
        return None

    def check_pieces(self, label, nsid, start, count, mark, status):
        """ERROR and deallocate requests of a finished format against the model."""
        expect, pieces = self.model.format_namespace(nsid, start, count)
        ns = self.namespaces[nsid]
        error = None if status is None else status >> R.FMT_ERROR_SHIFT & 3
        self.check(error == expect, f"{label}: format ERROR {error}, model gives {expect}")
        seen = [(r.glba, r.nblocks, r.lbads4k, r.meta8) for r in self.p.ftl.stream[mark:]
                if r.op == BE_DEALLOC and r.ns == nsid - 1]
        want = [(g, n, ns.lbads4k, ns.meta8) for g, _, n in pieces]
        self.check(seen == want, f"{label}: deallocate requests {seen}, model gives {want}")
        self.info("%s: ERROR %s, deallocate requests %s", label, error, [(hex(g), n) for g, n, _, _ in seen])

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        ns2, ns3 = self.namespaces[2], self.namespaces[3]
        start, count = self.RANGE
        await self.rw(1, "w", 2, 0x10, 4)
        await self.rw(1, "w", 2, start, 2)

        self.info("format of namespace 2 held BUSY by a back end that takes no request")
        self.p.ftl.req.pause = True
        mark = await self.start_format(2, start, count)
        status = await self.fw.read(R.FMT_STATUS)
        self.check(status & R.FMT_BUSY, f"FMT_STATUS {status:#x} after START, BUSY expected")
        self.check(not status & self.FMT_NSWR, f"FMT_STATUS {status:#x} after START, NSWR set")

        self.info("firmware writes to every word of namespace 2's entry are refused")
        self.env.coverage.hit("fmt.entry_write_busy")
        entry = self.entry(2)
        old = [await self.fw.read(entry + 4 * word) for word in range(8)]
        inactive = ns2.format_word() & ~(1 << 31)
        attempts = [0x20, 0x1, 0x4000, 0x2, inactive, 0xFFFF_FFFF, 0xFFFF_FFFF, 0xFFFF_FFFF]
        for word, value in enumerate(attempts):
            resp = await self.fw_write(entry + 4 * word, value)
            after = await self.fw.read(entry + 4 * word)
            self.check(resp == SLVERR, f"namespace 2 entry +{4 * word:#x} written under format: response {resp}, "
                       "SLVERR expected")
            self.check(after == old[word], f"namespace 2 entry +{4 * word:#x} reads {after:#x} after a refused "
                       f"write, {old[word]:#x} before")
        status = await self.fw.read(R.FMT_STATUS)
        self.check(status & self.FMT_NSWR, f"FMT_STATUS {status:#x} after refused writes, NSWR clear")
        self.check(status & R.FMT_BUSY, f"FMT_STATUS {status:#x}: format no longer BUSY with the back end held")

        self.info("namespace 3's entry is written during the same format")
        new_size = ns3.nsze - 16
        resp = await self.fw_write(self.entry(3), new_size)
        after = await self.fw.read(self.entry(3))
        self.check(resp == 0, f"namespace 3 entry written during a format of namespace 2: response {resp}")
        self.check(after == new_size, f"namespace 3 NSZE reads {after:#x}, {new_size:#x} written")
        ns3.nsze = after if resp == 0 else ns3.nsze

        self.info("reads while BUSY: namespace 2 by its old size and format, namespace 3 by its new size")
        exps = [self.issue(1, *self.read_cmd(1, 2, 0x40, 2)),
                self.issue(1, *self.read_cmd(1, 2, 0x10, 4)),
                self.issue(1, *self.read_cmd(1, 3, ns3.nsze - 8, 8)),
                self.issue(1, *self.read_cmd(1, 3, ns3.nsze - 4, 8))]
        self.check(exps[3].status == LBA_OUT_OF_RANGE, "model does not reject the read past namespace 3's new size")
        await self.ring(1)
        await self.cycles(1500)
        status = await self.fw.read(R.FMT_STATUS)
        self.check(status & R.FMT_BUSY, f"FMT_STATUS {status:#x}: format ended with the back end held")
        self.p.ftl.req.pause = False
        status = await self.finish_format("format of namespace 2")
        self.check_pieces("format of namespace 2", 2, start, count, mark, status)
        await self.wait_done(20_000, exps)
        now = [await self.fw.read(entry + 4 * word) for word in range(8)]
        self.check(now == old, f"namespace 2 entry {[hex(v) for v in now]} after the format, "
                   f"{[hex(v) for v in old]} before")
        status = await self.fw.read(R.FMT_STATUS)
        self.check(status & self.FMT_NSWR, f"FMT_STATUS {status:#x} after DONE, NSWR cleared before a START")
        await self.rw(1, "r", 2, start, 4)

        self.info("START clears NSWR")
        mark = await self.start_format(3, 0, 16)
        status = await self.fw.read(R.FMT_STATUS)
        self.check(not status & self.FMT_NSWR, f"FMT_STATUS {status:#x} after START, NSWR still set")
        status = await self.finish_format("format of namespace 3")
        self.check_pieces("format of namespace 3", 3, 0, 16, mark, status)

        self.info("a format started right after namespace 2's size and base are rewritten uses the new values")
        ns2.nsze = 0x3000
        ns2.base = self.MOVED_BASE
        for word, value in ((0, ns2.nsze), (8, ns2.base & 0xFFFF_FFFF), (0xC, ns2.base >> 32)):
            resp = await self.fw_write(entry + word, value)
            self.check(resp == 0, f"namespace 2 entry +{word:#x} written with no format running: response {resp}")
        mark = await self.start_format(2, 0x2F80, 0x1000)
        status = await self.finish_format("clipped format")
        self.check_pieces("clipped format", 2, 0x2F80, 0x1000, mark, status)
        exps = [self.issue(1, *self.read_cmd(1, 2, 0x2FF0, 8)), self.issue(1, *self.read_cmd(1, 2, 0x2FFC, 8))]
        self.check(exps[1].status == LBA_OUT_OF_RANGE, "model does not reject the read past namespace 2's new size")
        await self.ring(1)
        await self.wait_done(20_000, exps)
        self.sb.final_check()


# Round robin order of SQE fetches
RING_SLACK = 40
PIPELINE = 7
GATE_DELAY = 1500


@pyuvm.test()
class RoundRobinOrderTest(VerifyTest):
    """One doorbell sequence, its fetch reads on the host port and the round robin order."""

    config = dict(watchdog=300_000)
    QUEUES = {2: 16, 3: 40, 7: 9, 8: 100, 13: 24, 21: 70, 34: 12, 55: 33, 64: 20, 89: 128, 100: 5, 127: 200}
    GATE = 44

    # Class weights of 2, 3 and 5 picks with ARB.WRR clear, which round robin must ignore. The build
    # without WRR gets ARB.WRR set too, because there it reads 0 and must change nothing
    WEIGHTS = 1 << 8 | 2 << 16 | 4 << 24

    def arb(self, burst):
        return self.WEIGHTS | burst | (0 if self.cfg.wrr_en else 1 << 7)

    # Doorbells of the first wave (queue, SQEs), a number alone is a pause in cycles
    WAVE_A = [(89, 20), (3, 30), (55, 11), 200, (2, 15), (127, 40), (13, 9), (100, 4), 60, (8, 90), (34, 7),
              (7, 8), (64, 19), (21, 50)]

    # The second wave wraps several rings and runs past a page of queue 8
    WAVE_B = [(21, 35), (100, 3), (7, 6), (127, 30), (2, 12), (8, 30), (64, 12), (89, 60), (3, 25), (34, 10),
              (55, 28), (13, 20)]

    # Third wave with BURST 0: high, medium and low queues busy, then an urgent one
    WAVE_C = [(3, 36), (34, 11), (13, 23), (21, 60)]
    WAVE_C_LATE = (100, 4)

    # Fourth wave with bursts of eight: a low-class and an urgent queue rung together
    WAVE_D = [(127, 90), (8, 90)]

    def fetch_hook(self, reads):
        def hook(addr, length, arid, cycle):
            if IO_SQ_BASE <= addr < IO_SQ_BASE + (129 << 23):
                qid = (addr - IO_SQ_BASE) >> 23
                reads.append((cycle, qid, (addr - self.host.sqs[qid].base) // 64, length // 64))
        return hook

    def fill(self, qid, count):
        return [self.issue(qid, Sqe(0x7E, self.cid(qid), nsid=1)) for _ in range(count)]

    def faults_with_slack(self, model, reads, rung, burst=7):
        """Picks that no arrival time of the doorbells within the slack makes round robin."""
        faults = []
        order = sorted(rung, key=lambda q: rung[q])
        for index, (cycle, qid, first, count) in enumerate(reads):
            # At most seven fetches wait between pick and issue, and they issue in pick order, so a pick
            # comes after the read PIPELINE reads earlier, and only doorbells written before it are sure
            # to be seen
            seen_by = reads[max(0, index - PIPELINE)][0] - RING_SLACK
            sure = [q for q in order if rung[q] <= seen_by]
            late = [q for q in order if seen_by < rung[q] <= cycle]

            # Doorbells reach the arbiter in the order written, so the queues seen are a prefix of that order
            prefixes = [set(sure + late[:k]) for k in range(len(late) + 1)]
            if model.last is None:
                wants = {q for q in sure + late if model.has_work(q)}
            else:
                wants = {model.next_queue(ready) for ready in prefixes} - {None}
            if qid not in wants or not model.has_work(qid):
                faults.append((cycle, model.last, qid, sorted(wants)))
                if not model.has_work(qid):
                    continue
            expect = (model.fetch[qid], model.size(qid, burst))
            if (first, count) != expect:
                faults.append((cycle, qid, (first, count), expect))
            model.take(qid, burst)
        return faults

    async def body(self):
        await self.bring_up(queues=(), vectors=8)
        model = RoundRobinModel()

        # Give the queues every priority class, which round robin must ignore
        async def create(qid, depth):
            cqe = await self.host.create_io_queue_pair(qid, depth, 256, vector=qid % 8, prio=qid % 4)
            self.check(cqe is not None and cqe.status == SUCCESS, f"queue pair {qid} not created")
            model.add_queue(qid, depth)

        pairs = list(self.QUEUES.items()) + [(self.GATE, 64)]
        for first in range(0, len(pairs), 4):
            tasks = [cocotb.start_soon(create(qid, depth)) for qid, depth in pairs[first:first + 4]]
            for task in tasks:
                await task
        await self.fw.write(R.ARB, self.arb(7))
        self.info("%d queue pairs created", len(self.QUEUES) + 1)
        self.env.coverage.hit("arb.round_robin_order")
        reads = []
        self.p.host_mem.read_hooks.append(self.fetch_hook(reads))

        self.info("first wave: %d queues rung in a fixed order with pauses", len(self.QUEUES))
        exps, rung = [], {}
        for step in self.WAVE_A:
            if isinstance(step, int):
                await self.cycles(step)
                continue
            qid, count = step
            exps += self.fill(qid, count)
            rung[qid] = await self.ring(qid)
            model.ring(qid, self.host.sqs[qid].tail)
        await self.wait_done(40_000, exps)
        self.check(all(e.cqe is not None and e.cqe.status == INVALID_OPCODE for e in exps if e.completed),
                   "a first-wave command did not end with Invalid Opcode")
        wave_a = [r for r in reads if r[1] in self.QUEUES]
        faults = self.faults_with_slack(model, wave_a, rung)
        if faults:
            self.info("first wave doorbells (queue, cycle): %s", sorted(rung.items(), key=lambda item: item[1]))
            self.info("first wave reads (cycle, queue, entry, count): %s", wave_a)
        self.info("first wave: %d fetch reads, %d outside round robin order", len(wave_a), len(faults))
        self.check(not faults, f"first wave: picks outside round robin order (cycle, last, picked, allowed) or "
                   f"sizes: {faults[:4]}")
        left = [q for q in self.QUEUES if model.has_work(q)]
        self.check(not left, f"first wave: queues {left} not fetched to their tails")

        self.info("second wave: 32 one-SQE reads of queue %d hold the fetch table while the doorbells are written",
                  self.GATE)
        gate = self.host.sqs[self.GATE]
        self.p.host_mem.read_delay = lambda addr, length: GATE_DELAY if gate.base <= addr < gate.base + PAGE else 0
        returns = []
        self.p.host_mem.read_done_hooks.append(
            lambda addr, length, arid, cycle: returns.append(cycle) if gate.base <= addr < gate.base + PAGE else None)
        await self.fw.write(R.ARB, self.arb(0))
        mark = len(reads)
        exps = self.fill(self.GATE, 32)
        await self.ring(self.GATE)
        model.ring(self.GATE, 32)
        while sum(1 for r in reads[mark:] if r[1] == self.GATE) < 32 and self.now - exps[0].doorbell < GATE_DELAY:
            await self.cycles(8)
        gate_reads = [r for r in reads[mark:] if r[1] == self.GATE]
        self.check(len(gate_reads) == 32 and all(r[3] == 1 for r in gate_reads),
                   f"{len(gate_reads)} reads of queue {self.GATE} with BURST 0, 32 of one SQE expected")
        for _ in range(32):
            model.take(self.GATE, burst=0)

        # An admin SQE waiting for its fetch keeps every I/O queue from being picked
        for _ in range(2):
            cid = self.host.admin_cid
            self.host.admin_cid += 1
            self.host.submit(0, struct.pack("<16I", 0x18 | cid << 16, *([0] * 15)))
        await self.host.ring(0)
        await self.fw.write(R.ARB, self.arb(7))
        for qid, count in self.WAVE_B:
            exps += self.fill(qid, count)
            await self.ring(qid)
            model.ring(qid, self.host.sqs[qid].tail)
        last_doorbell = self.now
        await self.wait_done(40_000, exps)
        self.p.host_mem.read_delay = lambda addr, length: 0
        self.check(bool(returns) and min(returns) > last_doorbell,
                   f"a read of queue {self.GATE} returned at cycle {min(returns) if returns else None}, before the "
                   f"last doorbell at {last_doorbell}")
        wave_b = [r[1:] for r in reads[mark:] if r[1] != self.GATE]
        want = model.drain()
        self.info("second wave: %d fetch reads, model gives %d", len(wave_b), len(want))
        first_wrong = next((i for i in range(min(len(wave_b), len(want))) if wave_b[i] != want[i]), None)
        if first_wrong is not None or len(wave_b) != len(want):
            index = first_wrong if first_wrong is not None else min(len(wave_b), len(want))
            self.check(False, f"second wave: fetch {index} is {wave_b[index:index + 3]} (queue, entry, count), "
                       f"round robin gives {want[index:index + 3]}")

        self.info("third wave: one SQE a pick, three classes busy and an urgent queue rung later")
        await self.fw.write(R.ARB, self.arb(0))
        mark = len(reads)
        exps, rung = [], {}
        for qid, count in self.WAVE_C:
            exps += self.fill(qid, count)
            rung[qid] = await self.ring(qid)
            model.ring(qid, self.host.sqs[qid].tail)
        await self.cycles(300)
        qid, count = self.WAVE_C_LATE
        exps += self.fill(qid, count)
        rung[qid] = await self.ring(qid)
        model.ring(qid, self.host.sqs[qid].tail)
        await self.wait_done(40_000, exps)
        wave_c = reads[mark:]
        faults = self.faults_with_slack(model, wave_c, rung, burst=0)
        self.info("third wave: %d fetch reads, %d outside round robin order", len(wave_c), len(faults))
        if faults:
            self.info("third wave doorbells (queue, cycle): %s", sorted(rung.items(), key=lambda item: item[1]))
            self.info("third wave reads (cycle, queue, entry, count): %s", wave_c[:40])
        self.check(not faults, f"third wave: picks outside round robin order (cycle, last, picked, allowed) or "
                   f"sizes: {faults[:4]}")

        self.info("fourth wave: eight SQEs a pick, a low-class and an urgent queue rung together")
        await self.fw.write(R.ARB, self.arb(3))
        mark = len(reads)
        exps, rung = [], {}
        for qid, count in self.WAVE_D:
            exps += self.fill(qid, count)
            rung[qid] = await self.ring(qid)
            model.ring(qid, self.host.sqs[qid].tail)
        await self.wait_done(40_000, exps)
        wave_d = reads[mark:]
        faults = self.faults_with_slack(model, wave_d, rung, burst=3)
        self.info("fourth wave: %d fetch reads, %d outside round robin order", len(wave_d), len(faults))
        if faults:
            self.info("fourth wave reads (cycle, queue, entry, count): %s", wave_d[:40])
        self.check(not faults, f"fourth wave: picks outside round robin order (cycle, last, picked, allowed) or "
                   f"sizes: {faults[:4]}")

        # Leave the order for the comparison of builds
        path = os.path.join(os.getcwd(), "round_robin_order.json")
        with open(path, "w") as out:
            json.dump([list(r[1:]) for r in reads], out)
        self.info("%d fetch reads written to %s", len(reads), path)
        self.sb.final_check()
