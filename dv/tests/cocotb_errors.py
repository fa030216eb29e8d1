"""Abort, SQ deletion, protection information, errors and limits"""

import os
import time
import warnings

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from cocotb_top import NvmeTest
from env import regmap as R
from env.env import FULL_SIZES
from env.firmware import Namespace
from env.host import (ADMIN_CQ_BASE, ADMIN_SQ_BASE, IO_SQ_BASE, CompletionQueue, SubmissionQueue,
                      msix_address)
from env.streams import BE_READ, BE_WRITE, BeRdataTransaction
from model import (ABORT_REQUESTED, ABORT_SQ_DELETED, APPTAG_ERROR, DATA_XFER_ERROR, GUARD_ERROR,
                   INVALID_FIELD, INVALID_OPCODE, OP_FLUSH, OP_READ, REFTAG_ERROR, SUCCESS, UNRECOVERED_READ,
                   WRITE_FAULT, Sqe, make_pi, rw_sqe, status_name)

warnings.filterwarnings("ignore", category=DeprecationWarning)

ADMIN_ABORT = 0x08
ABORT_ANSWER_CYCLES = 64
RING_SLACK = 40
# Fetches that can wait between pick and issue, in pick order (SQ arbiter interface, Arbitration)
PICKS_WAITING = 7
PI_TYPE_NAMES = {1: "type 1", 2: "type 2", 3: "type 3"}

# Eight CIDs of one key set at 256 tags, and a ninth of that set
KEY_SET_WRITES = (0x000, 0x041, 0x082, 0x0C3, 0x104, 0x145, 0x186, 0x1C7)
KEY_SET_NINTH = 0x208
KEY_STALL_LARGE_BLOCKS = 256
KEY_STALL_NINTH_LBA = 0x1_0000
KEY_STALL_WRITE_BASE = 0x2_0000
KEY_STALL_READ_BASE = 0x4_0000
KEY_STALL_OTHERS = 200
KEY_STALL_SMALL_BLOCKS = 4
KEY_STALL_MARGIN = 4
KEY_STALL_BRING_UP = 20_000
KEY_STALL_HOST_LATENCY = 100
KEY_STALL_DRAM_LATENCY = 60
KEY_STALL_BE_LATENCY = 200


def key_set(cid):
    """Key set of a CID at 256 tags (64 sets of 8 ways)."""
    return (cid & 0x3F) ^ (cid >> 6 & 0x3F) ^ (cid >> 12)


def key_stall_bound(moved, waits):
    """Cycles for the bytes moved at one beat a cycle and two rounds of waits, with the margin."""
    return KEY_STALL_MARGIN * (-(-moved // 32) + 2 * waits)


# Largest bound of the stimulus: every small command at its longest, each command's SQE and CQE, and the
# PRP lists of the large writes
KEY_STALL_MAX_BOUND = key_stall_bound(
    len(KEY_SET_WRITES) * (512 * KEY_STALL_LARGE_BLOCKS + 8 * (KEY_STALL_LARGE_BLOCKS // 8 - 1)) + 512 * 8
    + 512 * KEY_STALL_SMALL_BLOCKS * KEY_STALL_OTHERS + (64 + 16) * (len(KEY_SET_WRITES) + 1 + KEY_STALL_OTHERS),
    KEY_STALL_HOST_LATENCY + KEY_STALL_DRAM_LATENCY + KEY_STALL_BE_LATENCY)


def overlaps(start, length, ranges):
    return any(start < hi and lo < start + length for lo, hi in ranges)


class HostWatch:
    """Host reads (AR) and writes with their cycles."""

    def __init__(self, mem):
        self.reads = []
        self.writes = []
        mem.read_hooks.append(lambda addr, length, arid, cycle: self.reads.append((addr, length, cycle)))
        mem.write_hooks.append(
            lambda written, cycle, awid: self.writes.extend((a, len(d), cycle) for a, d in written))

    def read_touching(self, ranges, since=0):
        return [r for r in self.reads if r[2] >= since and overlaps(r[0], r[1], ranges)]

    def write_touching(self, ranges, since=0):
        return [w for w in self.writes if w[2] >= since and overlaps(w[0], w[1], ranges)]


class ErrorsTest(NvmeTest):
    """Helpers for Abort, queue deletion and error injection."""

    def build_phase(self):
        super().build_phase()
        self.started_wall = time.monotonic()

    def check_phase(self):
        self.info("%s: %d cycles simulated, %.1f s wall time", type(self).__name__, self.now,
                  time.monotonic() - self.started_wall)
        super().check_phase()

    async def abort(self, sqid, cid, label):
        """Ask firmware's Abort port; returns NOT_ABORTED, or None without an answer."""
        answer = await self.fw.abort(sqid, cid)
        if not self.check(answer is not None, f"{label}: ABORT_STATUS.DONE not set within 400 cycles of the "
                          "ABORT write"):
            return None
        late = answer["missed"] is not None and answer["missed"] - answer["written"] > ABORT_ANSWER_CYCLES
        self.check(not late, f"{label}: ABORT_STATUS still not DONE {answer['missed'] - answer['written']} "
                   f"cycles after the ABORT write (limit {ABORT_ANSWER_CYCLES})" if late else "")
        return answer["not_aborted"]

    def issue_cancellable(self, sqid, sqe, list_pages=()):
        exp = self.model.submit_cancellable(sqid, sqe, self.host, self.now)
        exp.sqe_addr = self.host.submit(sqid, sqe.pack())
        exp.list_pages = list(list_pages)
        self.sb.expect(exp)
        self.pending_ring.setdefault(sqid, []).append(exp)
        return exp

    async def sq_head(self, qid):
        return (await self.fw.read(R.SQ_TABLE + 16 * qid + 12)) >> 16

    async def wait_head(self, qid, head, timeout=20_000):
        start = self.now
        while self.now - start < timeout:
            if await self.sq_head(qid) == head:
                return True
            await self.cycles(32)
        return self.check(False, f"SQ {qid} head did not reach {head} within {timeout} cycles")

    def be_requests(self, ranges, since=0, ops=(BE_READ, BE_WRITE, 2, 3)):
        return [r for r in self.p.ftl.stream
                if r.accepted >= since and r.op in ops and overlaps(r.glba, max(1, r.nblocks), ranges)]

    def preformat_units(self, nsid, lbas):
        self.preformat(nsid, lbas, lambda lba: (lba * 0x01000193 & 0xFFFFFFFF).to_bytes(4, "little") * 1024)

    async def slots_in_use(self):
        return await self.fw.read(R.SLOTS_IN_USE)

    async def fill_slots(self, sqid, first_lba, count=128):
        """Hold the back end and occupy every slot with a one-unit write waiting for its response."""
        self.p.ftl.hold(True)
        exps = []
        for index in range(count):
            sqe, lists = self.write_cmd(sqid, 1, first_lba + 8 * index, 8)
            exps.append(self.issue(sqid, sqe, lists))
        await self.ring(sqid)
        start = self.now
        slots = 0
        placed = []
        while self.now - start < 30_000:
            slots = await self.slots_in_use()
            placed = [r for r in self.p.ftl.outstanding if r.op == BE_WRITE and r.beats]
            if slots >= count and len(placed) >= count:
                break
            await self.cycles(128)
        self.check(slots >= count, f"only {slots} slots in use with {count} writes held by the back end")
        self.info("%d slots held by writes waiting for the back end, %d with their data sent", slots, len(placed))
        return exps

    async def expect_records(self, want, label, exact=True):
        """Read the error log and compare its records with (sqid, cid, sct, sc) tuples."""
        records = await self.fw.read_error_log()
        seen = sorted((r["sqid"], r["cid"], r["sct"], r["sc"]) for r in records)
        want = sorted(want)
        if exact:
            self.check(seen == want, f"{label}: error log records {seen}, expected {want}")
        else:
            missing = [w for w in want if w not in seen]
            self.check(not missing, f"{label}: error log lacks {missing} (seen {seen})")
        return records

    def cqe_count(self, sqid, cid):
        return sum(1 for cq in self.host.cqs.values() for c in cq.entries if c.sqid == sqid and c.cid == cid)


# Abort of commands that are not in flight
@pyuvm.test()
class AbortIdleTest(ErrorsTest):
    config = dict(watchdog=150_000, fw_busy=20, bar_busy=20)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=64)
        await self.fw.read_error_log()

        self.info("Abort of queues and commands that cannot be in flight")
        for sqid, cid, label in ((0, 0, "SQID 0"), (129, 1, "SQID 129"), (255, 2, "SQID 255"),
                                 (1, 0x4D, "CID never fetched"), (3, 0, "SQ never created")):
            predicted = self.model.abort_outcome(sqid, cid)
            answer = await self.abort(sqid, cid, label)
            self.check(answer is None or answer == predicted,
                       f"{label}: NOT_ABORTED {int(bool(answer))}, expected {int(predicted)}")

        self.info("Abort after the command's CQE")
        done = await self.rw(1, "r", 1, 64, 8)
        answer = await self.abort(1, done.cid, "completed read")
        self.check(answer is None or answer, "completed read: NOT_ABORTED 0, expected 1")

        self.info("Abort of a command that failed validation")
        bad = self.issue(1, Sqe(0x7F, self.cid(1), nsid=1))
        await self.ring(1)
        await self.wait_done(20_000, [bad])
        answer = await self.abort(1, bad.cid, "invalid opcode")
        self.check(answer is None or answer, "invalid opcode: NOT_ABORTED 0, expected 1")

        self.info("Abort admin command through the mailbox")
        cqe = await self.host.admin(ADMIN_ABORT, 2 | 0x99 << 16)
        self.check(cqe is not None and cqe.status == SUCCESS, "admin Abort not completed with success")
        last = self.fw.aborts[-1] if self.fw.aborts else {}
        self.check(last.get("not_aborted") is not None, "admin Abort: the block gave firmware no answer")
        if cqe is not None:
            self.check(cqe.dw0 & 1 == 1, f"admin Abort CQE DW0 {cqe.dw0:#x}, bit 0 expected set")

        await self.cycles(500)
        self.check(not self.sb.unexpected, "an Abort produced a CQE")
        await self.expect_records([(1, bad.cid, *INVALID_OPCODE)], "idle aborts")
        await self.rw(1, "r", 1, 64, 8)

        self.info("Abort while the controller is disabled")
        await self.host.disable()
        cleared = await self.host.wait_ready(False, 20_000)
        self.check(cleared is not None, "RDY not cleared after CC.EN cleared on an idle controller")
        answer = await self.abort(1, 0x55, "disabled")
        self.check(answer is None or answer, "disabled: NOT_ABORTED 0, expected 1")
        self.sb.final_check()


# Abort of commands held before their slot grant, and of a started command
@pyuvm.test()
class AbortHeldTest(ErrorsTest):
    config = dict(watchdog=300_000)

    async def body(self):
        self.preformat_units(2, range(0, 8))
        await self.bring_up(queues=(1, 2), depth=256, reload=True)
        ns1 = self.namespaces[1]
        watch = HostWatch(self.p.host_mem)

        self.info("blocks the held write and deallocate would change")
        await self.rw(1, "w", 1, 200, 8)
        await self.rw(1, "w", 1, 300, 16)
        await self.fw.read_error_log()

        slot_writes = await self.fill_slots(2, 8192)
        since = self.now

        self.info("read, write, flush and deallocate queued behind the full data buffer")
        read_sqe, _ = self.read_cmd(1, 1, 100, 8)
        write_sqe, _ = self.write_cmd(1, 1, 200, 8)
        dsm_sqe = self.dsm_cmd(1, 1, [(0, 16, 300)])
        flush_sqe = Sqe(OP_FLUSH, self.cid(1), nsid=1)
        held = [self.issue_cancellable(1, sqe) for sqe in (read_sqe, write_sqe, flush_sqe, dsm_sqe)]
        head = self.host.sqs[1].tail
        await self.ring(1)
        await self.wait_head(1, head)
        await self.cycles(100)

        for exp, label in zip(held, ("read", "write", "flush", "deallocate")):
            answer = await self.abort(1, exp.cid, f"unstarted {label}")
            self.check(answer is None or answer is False, f"unstarted {label}: NOT_ABORTED 1, expected 0")
            self.model.cancel(exp, ABORT_REQUESTED)
        await self.wait_done(8000, held)
        self.info("held commands completed while every slot is still held: %s",
                  [status_name(e.cqe.status) for e in held if e.completed is not None])

        self.info("nothing of an aborted command reaches the back end or the host data path")
        ranges = [(ns1.base + 100, ns1.base + 108), (ns1.base + 200, ns1.base + 208), (ns1.base + 300, ns1.base + 316)]
        self.check(not self.be_requests(ranges, since), "an aborted command reached the back end")
        self.check(not [h for h in self.p.ftl.hints if h["cycle"] >= since], "an aborted deallocate sent a hint")
        self.check(not [r for r in self.p.ftl.stream if r.accepted >= since and r.op == 2],
                   "an aborted flush reached the back end")
        write_buffers = [(a, a + n) for a, n in held[1].buffers] + [(a, a + n) for a, n in held[3].buffers]
        self.check(not watch.read_touching(write_buffers, since), "the host data of an aborted command was read")
        read_buffers = [(a, a + n) for a, n in held[0].buffers]
        self.check(not watch.write_touching(read_buffers, since), "host data was written for an aborted read")
        await self.expect_records([(1, e.cid, *ABORT_REQUESTED) for e in held], "unstarted aborts")

        answer = await self.abort(1, held[0].cid, "aborted read again")
        self.check(answer is None or answer, "Abort of a command already completed: NOT_ABORTED 0")

        self.info("releasing the back end")
        self.p.ftl.hold(False)
        await self.wait_done(40_000, slot_writes)
        self.info("aborted write and deallocate left the blocks as they were")
        await self.rw(1, "r", 1, 200, 8)
        await self.rw(1, "r", 1, 300, 16)

        self.info("Abort of a started read")
        self.p.ftl.hold(True)
        sqe, lists = self.read_cmd(1, 2, 4, 1)
        started = self.issue(1, sqe, lists)
        await self.ring(1)
        ns2 = self.namespaces[2]
        start = self.now
        while not self.be_requests([(ns2.base + 4, ns2.base + 5)], start - 10) and self.now - start < 5000:
            await self.cycles(16)
        answer = await self.abort(1, started.cid, "started read")
        self.check(answer is None or answer, "started read: NOT_ABORTED 0, expected 1")
        self.p.ftl.hold(False)
        await self.wait_done(10_000, [started])

        self.info("Abort of an unstarted read while the controller is stopping")
        stop_writes = await self.fill_slots(2, 16384)
        sqe, lists = self.read_cmd(1, 1, 400, 8)
        unstarted = self.issue(1, sqe, lists)
        head = self.host.sqs[1].tail
        await self.ring(1)
        await self.wait_head(1, head)
        await self.host.disable()
        answer = await self.abort(1, unstarted.cid, "stopping")
        self.check(answer is None or answer, "Abort while stopping: NOT_ABORTED 0, expected 1")
        self.p.ftl.hold(False)
        await self.host.wait_ready(False, 20_000)
        await self.cycles(500)
        self.check(self.cqe_count(1, unstarted.cid) == 0 or unstarted.cqe.status != ABORT_REQUESTED,
                   "a command completed with 07h although its Abort was answered while stopping")
        self.sb.drop_outstanding()
        self.info("%d writes dropped or completed in the stop", len(stop_writes))
        for exp in stop_writes:
            for k in range(8):
                self.model.unknown.add(self.namespaces[1].base + exp.sqe.slba + k)
        self.sb.final_check()


# Abort racing the command's own completion
@pyuvm.test()
class AbortRaceTest(ErrorsTest):
    config = dict(watchdog=400_000)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        await self.fw.read_error_log()
        watch = HostWatch(self.p.host_mem)

        self.info("timing one read of deallocated blocks from its doorbell")
        sqe, _ = self.read_cmd(1, 1, 8000, 8)
        exp = self.issue(1, sqe)
        doorbell = await self.ring(1)
        await self.wait_done(10_000, [exp])
        fetch = min((c for a, n, c in watch.reads if a <= exp.sqe_addr < a + n and c >= doorbell), default=doorbell)
        span = (fetch - doorbell, exp.completed - doorbell)
        self.info("SQE fetch issued %d cycles and CQE written %d cycles after the doorbell", *span)

        first = span[0] + self.cfg.host_latency - 10
        last = span[1] + 10
        near = list(range(first, first + 48, 3))
        kinds = (("read", lambda: self.read_cmd(1, 1, 8000 + 8 * self.rng.randrange(64), 8)[0],
                  near + list(range(first + 48, last, 32))),
                 ("invalid opcode", lambda: Sqe(0x7F, self.cid(1), nsid=1), near),
                 ("flush", lambda: Sqe(OP_FLUSH, self.cid(1), nsid=1), near))
        outcomes = {}
        self.info("Abort written %d to %d cycles after the doorbell", first, last)
        for kind, make, offsets in kinds:
            for offset in offsets:
                exp = self.issue(1, make())
                exp.alt_status.add(ABORT_REQUESTED)
                doorbell = await self.ring(1)
                if doorbell + offset > self.now:
                    await self.cycles(doorbell + offset - self.now)
                answer = await self.abort(1, exp.cid, f"{kind} at +{offset}")
                await self.wait_done(10_000, [exp])
                await self.cycles(100)
                if answer is None or exp.completed is None:
                    await self.fw.read_error_log()
                    continue
                aborted = exp.cqe.status == ABORT_REQUESTED
                self.check(aborted == (not answer),
                           f"{kind}, Abort at +{offset}: NOT_ABORTED {int(answer)} but CQE status "
                           f"{status_name(exp.cqe.status)}")
                self.check(self.cqe_count(1, exp.cid) == 1, f"{kind} at +{offset}: "
                           f"{self.cqe_count(1, exp.cid)} CQEs")
                key = (kind, "aborted" if aborted else "own status")
                outcomes[key] = outcomes.get(key, 0) + 1
                want = [] if exp.cqe.status == SUCCESS else [(1, exp.cid, *exp.cqe.status)]
                await self.expect_records(want, f"{kind} at +{offset}")
        self.info("outcomes: %s", ", ".join(f"{k[0]} {k[1]}: {n}" for k, n in sorted(outcomes.items())))
        self.sb.final_check()


# Abort of an eight-unit read in every cycle of its split
@pyuvm.test()
class AbortSplitTest(ErrorsTest):
    config = dict(watchdog=400_000)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        await self.fw.read_error_log()
        watch = HostWatch(self.p.host_mem)

        self.info("timing one eight-unit read from its doorbell")
        sqe, lists = self.read_cmd(1, 1, 40_000, 64)
        exp = self.issue(1, sqe, lists)
        doorbell = await self.ring(1)
        await self.wait_done(20_000, [exp])
        fetch = min((c for a, n, c in watch.reads if a <= exp.sqe_addr < a + n and c >= doorbell), default=doorbell)
        first = fetch - doorbell + self.cfg.host_latency - 12
        self.info("SQE fetch issued %d cycles after the doorbell, Abort written from +%d to +%d",
                  fetch - doorbell, first, first + 39)

        # Each read takes cold bitmap lines, so no unit binds a slot before its lookup
        # returns and the command is not started while it is being split
        outcomes = {}
        for step, offset in enumerate(range(first, first + 40)):
            sqe, lists = self.read_cmd(1, 1, 80_000 + 4096 * step, 64)
            exp = self.issue(1, sqe, lists)
            exp.alt_status.add(ABORT_REQUESTED)
            doorbell = await self.ring(1)
            if doorbell + offset > self.now:
                await self.cycles(doorbell + offset - self.now)
            answer = await self.abort(1, exp.cid, f"read at +{offset}")
            await self.wait_done(20_000, [exp])
            await self.cycles(100)
            if answer is None or exp.completed is None:
                await self.fw.read_error_log()
                continue
            aborted = exp.cqe.status == ABORT_REQUESTED
            self.check(aborted == (not answer), f"read, Abort at +{offset}: NOT_ABORTED {int(answer)} but CQE "
                       f"status {status_name(exp.cqe.status)}")
            self.check(self.cqe_count(1, exp.cid) == 1, f"read at +{offset}: {self.cqe_count(1, exp.cid)} CQEs")
            key = "aborted" if aborted else "own status"
            outcomes[key] = outcomes.get(key, 0) + 1
            want = [] if exp.cqe.status == SUCCESS else [(1, exp.cid, *exp.cqe.status)]
            await self.expect_records(want, f"read at +{offset}")
        self.info("outcomes: %s", ", ".join(f"{k}: {n}" for k, n in sorted(outcomes.items())))
        self.check(outcomes.get("aborted", 0) >= 4, f"only {outcomes.get('aborted', 0)} reads aborted")
        self.check(outcomes.get("own status", 0) >= 1, "no read ran to its own status")
        self.sb.final_check()


# SQ deletion under traffic
@pyuvm.test()
class SqDeleteTest(ErrorsTest):
    config = dict(watchdog=300_000)

    async def body(self):
        self.preformat_units(2, range(0, 8))
        await self.bring_up(queues=(2,), depth=256, reload=True)
        cqe = await self.host.create_io_queue_pair(1, 1024, 32)
        self.check(cqe is not None and cqe.status == SUCCESS, "queue pair 1 not created")
        await self.fw.read_error_log()
        await self.fw.read_events()
        watch = HostWatch(self.p.host_mem)
        cq1 = self.host.cqs[1]

        self.info("CQ 1 held by the host with ten entries posted")
        cq1.hold_head = True
        flushes = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(10)]
        await self.ring(1)
        await self.cycles(4000)

        slot_writes = await self.fill_slots(2, 1 << 20)

        self.info("600 reads on SQ 1 behind the full data buffer")
        reads = []
        for index in range(600):
            sqe, _ = self.read_cmd(1, 1, 16 * index, 8)
            exp = self.issue_cancellable(1, sqe)
            self.model.cancel(exp, ABORT_SQ_DELETED)
            reads.append(exp)
        await self.ring(1)
        await self.cycles(3000)
        head = await self.sq_head(1)
        fetched = (head - 10) % 1024
        self.info("SQ 1 head %d: %d reads fetched with 21 CQ entries free", head, fetched)
        self.check(fetched <= 21, f"{fetched} reads fetched with only 21 free entries in CQ 1")

        self.info("deleting SQ 1 with the back end and CQ 1 both held")
        deleting = self.now
        self.fw.delete_timeout = 12_000
        delete = cocotb.start_soon(self.host.admin(0x00, 1, timeout=20_000))
        await self.cycles(50)
        late = []
        for _ in range(4):
            sqe, _ = self.read_cmd(1, 1, 16 * 700, 8)
            late.append(self.issue(1, sqe))
        await self.ring(1)
        delete_cqe = await delete
        self.check(delete_cqe is not None and delete_cqe.status == SUCCESS,
                   "Delete I/O SQ not completed while the back end and CQ 1 were held")
        record = self.fw.deletions[-1] if self.fw.deletions else {}
        idle = record.get("idle")
        self.info("BUSY clear %s cycles after ENABLE cleared", None if idle is None else idle - record["cleared"])

        self.info("host takes CQ 1 again")
        await self.host.release_cq(1)
        await self.cycles(3000)
        done = [e for e in reads + late if e.completed is not None]
        self.info("%d CQEs for SQ 1 reads, statuses %s", len(done),
                  sorted({status_name(e.cqe.status) for e in done}))
        self.check(len(done) == fetched, f"{len(done)} CQEs for {fetched} fetched reads of the deleted SQ")
        prefix = reads[:fetched]
        self.check(all(e.completed is not None for e in prefix), "a fetched read of the deleted SQ has no CQE")
        # BUSY counts a command until the completion engine takes its completion, and the engine
        # writes CQEs in the order it takes them, so the Delete I/O SQ CQE follows every CQE of
        # the queue. A CQE may still be written a few cycles after firmware reads BUSY clear
        if delete_cqe is not None:
            after = [e for e in done if e.completed > delete_cqe.cycle]
            self.check(not after, f"{len(after)} CQEs of SQ 1 written after the Delete I/O SQ CQE")
        if idle is not None:
            self.info("last CQE of SQ 1 %s cycles after BUSY read clear",
                      max((e.completed for e in done), default=idle) - idle)
        if delete_cqe is not None:
            after = [e for e in done if e.completed > delete_cqe.cycle]
            self.check(not after, f"{len(after)} CQEs of SQ 1 written after the Delete I/O SQ CQE")
        never = [e for e in reads[fetched:] + late]
        sq_range = [(e.sqe_addr, e.sqe_addr + 64) for e in never]
        self.check(not watch.read_touching(sq_range, deleting), "SQEs of the deleted SQ fetched after ENABLE cleared")
        self.check(all(f.completed is not None for f in flushes), "the ten flushes did not complete")
        records = await self.fw.read_error_log()
        wrong = [r for r in records if (r["sqid"], r["sct"], r["sc"]) != (1, *ABORT_SQ_DELETED)]
        self.check(len(records) == min(16, fetched) and not wrong,
                   f"{len(records)} error log records after {fetched} deletions, {len(wrong)} of another kind")
        for exp in never:
            self.sb.expected.pop((exp.sqid, exp.cid), None)
            self.model.retire(exp)

        self.info("re-creating SQ 1 with 48 entries and ringing it at once")
        new_base = IO_SQ_BASE + (1 << 23) + (1 << 20)
        self.host.sqs[1] = SubmissionQueue(1, new_base, 48, 1)
        cqe = await self.host.admin(0x01, 47 << 16 | 1, 1 << 16 | 1, new_base)
        self.check(cqe is not None and cqe.status == SUCCESS, "SQ 1 not re-created")
        again = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(3)]
        sqe, lists = self.read_cmd(1, 2, 5, 1)
        again.append(self.issue(1, sqe, lists))
        await self.ring(1)
        self.p.ftl.hold(False)
        await self.wait_done(20_000, again)
        heads = [e.cqe.sqhd for e in again if e.completed is not None]
        self.check(all(0 < h <= 4 for h in heads), f"SQ heads after re-creation {heads}, expected 1 to 4")
        await self.wait_done(40_000, slot_writes)
        self.sb.final_check()


# Doorbells around CC.EN clear and set
@pyuvm.test()
class DoorbellResetTest(ErrorsTest):
    config = dict(watchdog=200_000)

    async def raw_doorbells(self, writes, gaps):
        """Doorbell writes on BAR0 started the given cycles apart, queued behind any BAR0 access."""
        tasks = []
        for (addr, value), gap in zip(writes, gaps):
            if gap:
                await self.cycles(gap)
            tasks.append(cocotb.start_soon(self.host.bar.write(addr, value.to_bytes(4, "little"))))
        for task in tasks:
            await task

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        await self.rw(1, "r", 1, 0, 8)
        watch = HostWatch(self.p.host_mem)
        await self.fw.read_events()
        sq1 = self.host.sqs[1]
        rings = [(sq1.base, sq1.base + 64 * sq1.depth), (ADMIN_SQ_BASE, ADMIN_SQ_BASE + 64 * 32)]
        for _ in range(8):
            self.host.submit(1, Sqe(OP_FLUSH, self.cid(1), nsid=1).pack())
        tail = sq1.tail

        self.info("CC.EN cleared with doorbells in the cycles after it")
        cleared = self.now
        clear = cocotb.start_soon(self.host.bar.write(R.CC, (6 << 16 | 4 << 20).to_bytes(4, "little")))
        await self.raw_doorbells(
            [(R.sq_doorbell(1), tail - 6), (R.sq_doorbell(1), tail - 5), (R.cq_doorbell(1), 0),
             (R.sq_doorbell(0), 1), (R.sq_doorbell(1), tail - 4), (R.sq_doorbell(1), tail - 3),
             (R.sq_doorbell(1), tail - 2), (R.sq_doorbell(1), tail - 1)],
            [0, 0, 1, 1, 2, 3, 5, 8])
        await clear
        waited = await self.host.wait_ready(False, 20_000)
        self.check(waited is not None, "RDY not cleared after CC.EN cleared")
        await self.cycles(100)
        events = {"disable": await self.fw.read_events()}

        self.info("doorbells while RDY is clear")
        await self.raw_doorbells([(R.sq_doorbell(1), tail), (R.sq_doorbell(0), 2), (R.cq_doorbell(1), 1)], [0, 0, 0])
        await self.cycles(100)
        events["disabled"] = await self.fw.read_events()

        self.info("CC.EN set with doorbells in the cycles after it, RDY held clear by firmware")
        self.fw.auto_ready = False
        self.host.forget_queues()
        self.host.sqs[0] = SubmissionQueue(0, ADMIN_SQ_BASE, 32, 0)
        await self.host.write32(R.AQA, 31 | 31 << 16)
        enable = cocotb.start_soon(self.host.bar.write(R.CC, (1 | 6 << 16 | 4 << 20).to_bytes(4, "little")))
        await self.raw_doorbells([(R.sq_doorbell(0), 3), (R.sq_doorbell(1), 4), (R.cq_doorbell(0), 1),
                                  (R.sq_doorbell(0), 5)], [0, 1, 2, 4])
        await enable
        await self.cycles(2000)
        await self.raw_doorbells([(R.sq_doorbell(0), 6), (R.sq_doorbell(1), 7)], [0, 0])
        self.check(not int(await self.host.read32(R.CSTS)) & 1, "RDY set without firmware's SET_RDY")
        await self.cycles(100)
        events["enabling"] = await self.fw.read_events()
        reads_before_ready = watch.read_touching(rings, cleared)
        self.check(not reads_before_ready, f"{len(reads_before_ready)} SQ reads after discarded doorbells")
        await self.fw.write(R.FW_CTRL, 1)
        self.fw.auto_ready = True
        ready = self.now

        self.info("first doorbell after RDY: admin queue creation")
        self.host.cqs.clear()
        self.host.cqs[0] = CompletionQueue(0, ADMIN_CQ_BASE, 32, 0)
        self.p.host_mem.mem.write(ADMIN_CQ_BASE, bytes(16 * 32))
        cqe = await self.host.create_io_queue_pair(1, 64)
        self.check(cqe is not None and cqe.status == SUCCESS, "queue pair 1 not re-created after the reset")
        admin = [a for a in self.fw.admin_log if a["cycle"] >= cleared]
        self.check([a["opcode"] for a in admin] == [0x05, 0x01],
                   f"admin SQEs after the reset: {[hex(a['opcode']) for a in admin]}, expected 0x05 and 0x01")
        stray = [r for r in watch.read_touching(rings[:1], cleared) if r[2] < ready]
        self.check(not stray, "SQ 1 read before the controller was ready")
        exps = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(3)]
        await self.ring(1)
        await self.wait_done(20_000, exps)
        heads = [e.cqe.sqhd for e in exps if e.completed is not None]
        self.check(heads and all(1 <= h <= 3 for h in heads) and max(heads) == 3,
                   f"SQ heads {heads} after three SQEs on the re-created queue")
        await self.cycles(1000)
        self.check(not self.sb.unexpected, f"{len(self.sb.unexpected)} CQEs from discarded doorbells")
        events["ready"] = await self.fw.read_events()
        for phase, seen in events.items():
            self.check(not seen & {"inv_sq_db", "inv_cq_db"},
                       f"doorbells discarded while {phase} raised invalid-doorbell events: {sorted(seen)}")
        self.sb.final_check()


# Protection information
def pi_namespaces():
    namespaces = []
    nsid = 10
    for pi_type in (1, 2, 3):
        for lbads4k in (False, True):
            for ext_lba in (False, True):
                namespaces.append(Namespace(nsid, nsze=1 << 16, base=(1 << 30) + (nsid << 20),
                                            lbads4k=lbads4k, meta8=True, ext_lba=ext_lba,
                                            pi_type=pi_type, drb=1))
                nsid += 1
    return namespaces


# Each row: LBA offset, what is wrong in block 0's PI, PRACT, PRCHK, application mask
PI_WRITES = [
    (0, None, True, 0, 0xFFFF),
    (16, None, False, 7, 0xFFFF),
    (32, "guard", False, 0, 0xFFFF),
    (48, "app", False, 0, 0xFFFF),
    (64, "ref", False, 0, 0xFFFF),
    (80, "guard", False, 4, 0xFFFF),
    (96, "guard", False, 3, 0xFFFF),
    (112, "app", False, 2, 0xFFFF),
    (128, "app", False, 2, 0x0000),
    (144, "ref", False, 1, 0xFFFF),
    (160, "ref", False, 6, 0xFFFF),
    (176, None, True, 7, 0xFFFF),
]

# Each row: LBA offset, PRACT, PRCHK, application mask
PI_READS = [
    (0, False, 7, 0xFFFF),
    (0, True, 7, 0xFFFF),
    (16, False, 7, 0xFFFF),
    (32, False, 4, 0xFFFF),
    (32, False, 3, 0xFFFF),
    (32, True, 4, 0xFFFF),
    (48, False, 2, 0xFFFF),
    (48, False, 2, 0x0F00),
    (48, False, 5, 0xFFFF),
    (64, False, 1, 0xFFFF),
    (64, False, 6, 0xFFFF),
]


@pyuvm.test()
class PiMatrixTest(ErrorsTest):
    config = dict(watchdog=400_000, host_busy=10, be_busy=10, bar_busy=15, fw_busy=15)

    def build_phase(self):
        super().build_phase()
        for ns in pi_namespaces():
            self.namespaces[ns.nsid] = ns

    def tags(self, ns, slba):
        eilbrt = {1: slba & 0xFFFFFFFF, 2: 0x2000_0000 + 3 * slba, 3: 0xABCD_0000 + slba}[ns.pi_type]
        return eilbrt, 0x1200 + ns.nsid

    def pi_write(self, ns, slba, corrupt, pract, prchk, appmask):
        nblocks = 1 if ns.lbads4k else 4
        eilbrt, apptag = self.tags(ns, slba)
        data = [self.pattern(ns.block_bytes) for _ in range(nblocks)]
        meta = [bytearray(make_pi(d, apptag, eilbrt + (k if ns.pi_type != 3 else 0))) for k, d in enumerate(data)]
        if corrupt == "guard":
            meta[0][0] ^= 0x5A
        elif corrupt == "app":
            meta[0][2] ^= 0x0F
        elif corrupt == "ref":
            meta[0][7] ^= 0x01
        if ns.ext_lba:
            buf = b"".join(d + bytes(m) for d, m in zip(data, meta))
            return self.write_cmd(1, ns.nsid, slba, nblocks, data=buf, pract=pract, prchk=prchk,
                                  eilbrt=eilbrt, apptag=apptag, appmask=appmask)
        return self.write_cmd(1, ns.nsid, slba, nblocks, data=b"".join(data), meta=b"".join(bytes(m) for m in meta),
                              pract=pract, prchk=prchk, eilbrt=eilbrt, apptag=apptag, appmask=appmask)

    def describe(self, ns):
        return (f"NS {ns.nsid} {PI_TYPE_NAMES[ns.pi_type]} {'4 KiB' if ns.lbads4k else '512 B'} "
                f"{'extended' if ns.ext_lba else 'separate'}")

    async def body(self):
        await self.bring_up(queues=(1,), depth=512)
        await self.fw.read_error_log()
        pi_ns = [self.namespaces[n.nsid] for n in pi_namespaces()]
        tally = {}

        self.info("writes: %d cases on %d namespaces", len(PI_WRITES), len(pi_ns))
        writes = []
        for ns in pi_ns:
            for slba, corrupt, pract, prchk, appmask in PI_WRITES:
                sqe, lists = self.pi_write(ns, slba, corrupt, pract, prchk, appmask)
                exp = self.issue(1, sqe, lists)
                writes.append((ns, f"write +{slba} {corrupt or 'good'} PRACT {int(pract)} PRCHK {prchk:03b}", exp))
        await self.ring(1)
        await self.wait_done(150_000, [e for _, _, e in writes])

        self.info("reads: %d cases on %d namespaces", len(PI_READS), len(pi_ns))
        reads = []
        for ns in pi_ns:
            for slba, pract, prchk, appmask in PI_READS:
                eilbrt, apptag = self.tags(ns, slba)
                sqe, lists = self.read_cmd(1, ns.nsid, slba, 1 if ns.lbads4k else 4, pract=pract, prchk=prchk,
                                           eilbrt=eilbrt, apptag=apptag, appmask=appmask)
                exp = self.issue(1, sqe, lists)
                reads.append((ns, f"read +{slba} PRACT {int(pract)} PRCHK {prchk:03b} mask {appmask:#06x}", exp))
        await self.ring(1)
        await self.wait_done(150_000, [e for _, _, e in reads])

        for ns, label, exp in writes + reads:
            if exp.completed is None:
                continue
            name = status_name(exp.cqe.status)
            tally[name] = tally.get(name, 0) + 1
            if exp.cqe.status != exp.status:
                self.info("%s, %s: %s, model %s", self.describe(ns), label, name, status_name(exp.status))
        self.info("completions by status: %s", ", ".join(f"{k} {v}" for k, v in sorted(tally.items())))
        if self.cfg.pi_en:
            expected = {GUARD_ERROR, APPTAG_ERROR, REFTAG_ERROR}
            self.check(expected <= {e.status for _, _, e in writes + reads},
                       "the case table does not reach every PI error")
        else:
            # Without PI every case succeeds and reads return the metadata as written
            wrong = [label for _, label, e in writes + reads if e.status != SUCCESS]
            self.check(not wrong, f"model predicts an error without PI for {wrong[:4]}")
            checked = sum(1 for _, _, e in reads if any(c["meta_pieces"] for c in e.checks))
            self.info("%d of %d reads return their metadata to the host", checked, len(reads))
            self.check(checked == len(reads), "a read without PI does not return its metadata")
        self.sb.final_check()


# Posted-write errors
@pyuvm.test()
class HostWriteErrorTest(ErrorsTest):
    config = dict(watchdog=200_000)

    async def recover(self):
        await self.host.disable()
        self.check(await self.host.wait_ready(False, 20_000) is not None, "RDY not cleared after CC.EN cleared")
        self.sb.drop_outstanding()
        self.host.forget_queues()
        await self.bring_up(queues=(1,), depth=64, program_tables=False)
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 1 & 1 == 0, "CSTS.CFS still set after the controller reset")

    async def expect_fatal(self, label, count_before):
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 1 & 1 == 1, f"{label}: CSTS.CFS not set")
        events = await self.fw.read_events()
        self.check("host_wr_err" in events, f"{label}: no host_wr_err event (events {sorted(events)})")
        count = (await self.fw.read(R.ERRLOG_COUNT)) & 0x1F
        self.check(count > count_before, f"{label}: no error log record for the posted-write error")

    def posted_records(self, label, records, want):
        """Check the posted-write records against (kind, sqid, cid, index, lba) tuples the test caused."""
        posted = [r for r in records if r["kind"] != 0]
        seen = [(r["kind"], r["sqid"], r["cid"], r["index"], r["lba"]) for r in posted]
        self.info("%s: %d posted-write records of %d", label, len(seen), len(records))
        self.check(bool(seen), f"{label}: no posted-write record")
        self.check(all(r["sct"] == 0 and r["sc"] == 0x04 and r["ns"] == 0 for r in posted),
                   f"{label}: posted-write records without Data Transfer Error {posted}")
        stray = [r for r in seen if r not in want]
        self.check(not stray, f"{label}: posted-write records {[tuple(hex(v) for v in r) for r in stray]} "
                   f"name no write that failed")
        self.check(len(set(seen)) == len(seen), f"{label}: a failed write recorded twice")
        # Records merge only with a command record in the same cycle
        if len(posted) == len(records):
            self.check(len(seen) == min(len(want), 16), f"{label}: {len(seen)} records for {len(want)} "
                       "failed writes")

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        mem = self.p.host_mem
        await self.rw(1, "w", 1, 512, 8)
        await self.fw.read_error_log()
        await self.fw.read_events()

        self.info("SLVERR on the data writes of a read")
        sqe, lists = self.read_cmd(1, 1, 512, 8)
        exp = self.issue(1, sqe, lists)
        exp.alt_status.update({DATA_XFER_ERROR})
        exp.checks = []
        buffers = [(a, a + n) for a, n in exp.buffers]
        mem.write_error = lambda addr, length: overlaps(addr, length, buffers)
        await self.ring(1)
        await self.cycles(6000)
        mem.write_error = lambda addr, length: False
        await self.expect_fatal("data write", 0)
        # Bursts start at each segment and at every 512-byte host boundary, and the
        # record gives the burst address rounded down to 32 bytes
        starts = set()
        for addr, length in exp.buffers:
            starts.add(addr)
            starts.update(range((addr // 512 + 1) * 512, addr + length, 512))
        want = [(R.WRITE_KIND_DATA, 0xFF, 0xFFFF, 0, a & ~31) for a in sorted(starts)]
        self.posted_records("data write", await self.fw.read_error_log(), want)
        await self.recover()
        await self.fw.read_error_log()

        self.info("SLVERR on a CQE write")
        cq = self.host.cqs[1]
        mem.write_error = lambda addr, length: cq.base <= addr < cq.base + 16 * cq.depth
        exp = self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1))
        await self.ring(1)
        await self.cycles(6000)
        mem.write_error = lambda addr, length: False
        await self.expect_fatal("CQE write", 0)
        self.posted_records("CQE write", await self.fw.read_error_log(),
                            [(R.WRITE_KIND_CQE, 1, exp.cid, 1, 0)])
        await self.recover()

        self.info("SLVERR on an MSI-X write")
        vector = self.host.cqs[1].vector
        mem.write_error = lambda addr, length: msix_address(vector) <= addr < msix_address(vector) + 16
        exp = self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1))
        await self.ring(1)
        await self.cycles(6000)
        mem.write_error = lambda addr, length: False
        await self.expect_fatal("MSI-X write", 0)
        self.posted_records("MSI-X write", await self.fw.read_error_log(),
                            [(R.WRITE_KIND_MSIX, 0xFF, 0xFFFF, vector, 0)])
        await self.recover()
        await self.rw(1, "r", 1, 512, 8)
        self.sb.final_check()


# Host read errors on fetches and lists
@pyuvm.test()
class HostReadErrorTest(ErrorsTest):
    config = dict(watchdog=200_000, bar_busy=15, fw_busy=15)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=64)
        mem = self.p.host_mem
        ns1 = self.namespaces[1]
        await self.fw.read_error_log()
        await self.fw.read_events()
        failed = []

        self.info("SLVERR on PRP list reads of a read and a write")
        read_sqe, read_lists = self.read_cmd(1, 1, 1024, 32)
        write_sqe, write_lists = self.write_cmd(1, 1, 2048, 32)
        lists = [(p, p + 4096) for p in read_lists + write_lists]
        mem.read_error = lambda addr, length: overlaps(addr, length, lists)
        for sqe, pages in ((read_sqe, read_lists), (write_sqe, write_lists)):
            exp = self.issue(1, sqe, pages)
            exp.status = DATA_XFER_ERROR
            exp.checks = []
            failed.append(exp)
        for k in range(32):
            self.model.unknown.add(ns1.base + 2048 + k)
        await self.ring(1)
        await self.wait_done(30_000, failed)
        mem.read_error = lambda addr, length: False

        watch = HostWatch(mem)
        dptr1, dptr2, buffers = self.host.build_sgl([(2048, False), (2048, False)])
        exp = self.issue(1, rw_sqe(OP_READ, self.cid(1), 1, 3000, 8, dptr1, dptr2, psdt=1))
        segment = (dptr1, dptr1 + 32)
        mem.read_error = lambda addr, length: overlaps(addr, length, [segment])
        if self.cfg.sgl_en:
            self.info("SLVERR on an SGL segment read")
            exp.status = DATA_XFER_ERROR
            exp.checks = []
        else:
            self.info("SGL read without SGL support: Invalid Field, and its segment is never read")
            self.check(exp.status == INVALID_FIELD, f"model predicts {status_name(exp.status)} for PSDT 01b "
                       "without SGL, expected Invalid Field")
        failed.append(exp)
        await self.ring(1)
        await self.wait_done(30_000, [exp])
        mem.read_error = lambda addr, length: False
        if not self.cfg.sgl_en:
            self.check(not watch.read_touching([segment]), "SGL segment read in a build without SGL")
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 1 & 1 == 0, "CSTS.CFS set by a list read error of a named command")
        await self.expect_records([(1, e.cid, *e.status) for e in failed], "list read errors")
        await self.rw(1, "r", 1, 1024, 32)

        self.info("SLVERR on an SQE fetch")
        sq2 = self.host.sqs[2]
        lost = [self.issue(2, Sqe(OP_FLUSH, self.cid(2), nsid=1)) for _ in range(4)]
        ring = [(sq2.base, sq2.base + 64 * sq2.depth)]
        mem.read_error = lambda addr, length: overlaps(addr, length, ring)
        await self.ring(2)
        await self.cycles(3000)
        mem.read_error = lambda addr, length: False
        self.check(all(e.completed is None for e in lost), "an SQE of a failed fetch completed")
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 1 & 1 == 1, "CSTS.CFS not set by an SQE fetch error")
        events = await self.fw.read_events()
        self.check("host_fetch_err" in events, f"SQE fetch error not reported (events {sorted(events)})")

        # Dropped SQEs leave their SQ with nothing in flight (arbiter interface, BUSY)
        for qid in (1, 2):
            busy = (await self.fw.read(R.SQ_TABLE + 16 * qid + 0xC)) >> 1 & 1
            self.check(busy == 0, f"SQ {qid} BUSY reads {busy} after the failed fetch, expected 0")
        for exp in lost:
            self.sb.expected.pop((exp.sqid, exp.cid), None)
            self.model.retire(exp)
        self.sb.final_check()


# Back-end errors inside multi-unit commands
@pyuvm.test()
class MidUnitErrorTest(ErrorsTest):
    config = dict(watchdog=200_000, be_jitter=400, be_busy=15, bar_busy=15, fw_busy=15)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        ns1 = self.namespaces[1]
        ns2 = self.namespaces[2]
        await self.fw.read_error_log()
        await self.rw(1, "w", 1, 4096, 32)
        await self.rw(1, "w", 2, 64, 4)
        failed = []

        self.info("media error on the second unit of a four-unit read")
        self.p.ftl.inject("media", lambda req: req.op == BE_READ and req.glba == ns1.base + 4104)
        sqe, lists = self.read_cmd(1, 1, 4096, 32)
        exp = self.issue(1, sqe, lists)
        exp.status = UNRECOVERED_READ
        failed.append(exp)

        self.info("write fault on the third unit of a four-unit write and on the last of four 4 KiB blocks")
        self.p.ftl.inject("media", lambda req: req.op == BE_WRITE and req.glba == ns1.base + 8208)
        sqe, lists = self.write_cmd(1, 1, 8192, 32)
        exp = self.issue(1, sqe, lists)
        exp.status = WRITE_FAULT
        failed.append(exp)
        self.p.ftl.inject("media", lambda req: req.op == BE_WRITE and req.glba == ns2.base + 131)
        sqe, lists = self.write_cmd(1, 2, 128, 4)
        exp = self.issue(1, sqe, lists)
        exp.status = WRITE_FAULT
        failed.append(exp)
        for k in range(32):
            self.model.unknown.add(ns1.base + 8192 + k)
        for k in range(4):
            self.model.unknown.add(ns2.base + 128 + k)

        self.info("media error on a middle 4 KiB block of a read")
        self.p.ftl.inject("media", lambda req: req.op == BE_READ and req.glba == ns2.base + 66)
        sqe, lists = self.read_cmd(1, 2, 64, 4)
        exp = self.issue(1, sqe, lists)
        exp.status = UNRECOVERED_READ
        failed.append(exp)
        await self.ring(1)
        await self.wait_done(40_000, failed)
        await self.cycles(2000)
        for exp in failed:
            self.check(self.cqe_count(1, exp.cid) == 1, f"CID {exp.cid}: {self.cqe_count(1, exp.cid)} CQEs")
        await self.expect_records([(1, e.cid, *e.status) for e in failed], "mid-command media errors")
        slots = await self.fw.read(R.SLOTS_IN_USE)
        self.check(slots == 0, f"{slots} slots still in use after the failed commands")
        await self.rw(1, "r", 1, 4096, 32)
        self.sb.final_check()


# Weighted round robin weights, urgent class and burst
@pyuvm.test()
class WrrWeightTest(ErrorsTest):
    config = dict(watchdog=300_000)

    def fetches(self, watch, since):
        """(cycle, qid, SQEs) of every SQE fetch since a cycle."""
        out = []
        for addr, length, cycle in watch.reads:
            if cycle < since:
                continue
            for qid, sq in self.host.sqs.items():
                if qid and sq.base <= addr < sq.base + 64 * sq.depth:
                    out.append((cycle, qid, length // 64))
        return out

    async def create_queues(self):
        for qid, cls in {1: 1, 2: 2, 3: 3, 4: 0}.items():
            cqe = await self.host.create_io_queue_pair(qid, 256, prio=cls)
            self.check(cqe is not None and cqe.status == SUCCESS, f"queue pair {qid} not created")

    async def weighted_round(self, watch):
        """Busy high, medium and low queues, then an urgent one, with BURST 0."""
        weights = {1: 4, 2: 2, 3: 1}
        exps = []
        for qid in (3, 2, 1):
            exps += [self.issue(qid, Sqe(OP_FLUSH, self.cid(qid), nsid=1)) for _ in range(120)]
        rung = []
        for qid in (3, 2, 1):
            rung.append(await self.ring(qid))
        await self.cycles(1200)
        self.info("urgent queue rung with high, medium and low queues busy")
        urgent = [self.issue(4, Sqe(OP_FLUSH, self.cid(4), nsid=1)) for _ in range(16)]
        urgent_rung = await self.ring(4)
        await self.wait_done(60_000, exps + urgent)

        fetches = self.fetches(watch, max(rung) + 20)
        self.check(all(n == 1 for _, _, n in fetches), f"fetch sizes {sorted({n for _, _, n in fetches})} "
                   "with BURST 0, expected 1")
        order = [q for c, q, n in fetches if c < urgent_rung]
        busy_end = next((i for i in range(len(order)) if order[i:].count(3) == 0 or order[i:].count(2) == 0
                         or order[i:].count(1) == 0), len(order))
        window = order[:busy_end]
        runs = []
        for qid in window:
            if runs and runs[-1][0] == qid:
                runs[-1][1] += 1
            else:
                runs.append([qid, 1])
        inner = runs[1:-1]
        wrong = [r for r in inner if r[1] != weights[r[0]]]
        self.info("fetch runs while all three classes had work: %s", " ".join(f"{q}x{n}" for q, n in runs[:24]))
        self.check(len(inner) >= 6, f"only {len(inner)} whole turns observed")
        self.check(not wrong, f"turn lengths {wrong[:6]} differ from weight plus one")
        follows = {1: 2, 2: 3, 3: 1}
        bad_order = [(a[0], b[0]) for a, b in zip(inner, inner[1:]) if follows[a[0]] != b[0]]
        self.check(not bad_order, f"class order broken: {bad_order[:6]}")
        counts = {q: window.count(q) for q in (1, 2, 3)}
        self.info("picks in the window: high %d, medium %d, low %d", counts[1], counts[2], counts[3])

        after = [q for c, q, n in fetches if c >= urgent_rung]
        first_urgent = after.index(4) if 4 in after else None
        self.check(first_urgent is not None and first_urgent <= 2,
                   f"{first_urgent} picks of other classes before the urgent queue")
        if first_urgent is not None:
            run = after[first_urgent:first_urgent + 16]
            self.check(run == [4] * 16, "urgent queue interrupted by another class before it emptied")

    def round_robin_faults(self, fetches, totals, rung):
        """Picks that differ from round robin in queue number order over the queues with SQEs left."""
        left = dict(totals)
        faults = []
        previous = None
        for index, (cycle, qid, count) in enumerate(fetches):
            # The read was picked after the read PICKS_WAITING places earlier was issued, and a doorbell
            # takes up to RING_SLACK cycles to reach the arbiter, so the queues rung by any cutoff in that
            # window give a valid next queue
            earliest = fetches[index - PICKS_WAITING][0] - RING_SLACK if index >= PICKS_WAITING else 0
            cutoffs = {earliest, cycle} | {r for r in rung.values() if earliest <= r <= cycle}
            wants = set()
            for cutoff in cutoffs:
                ready = [q for q in sorted(left) if left[q] > 0 and rung[q] <= cutoff]
                if ready and previous is not None:
                    wants.add(next((q for q in ready if q > previous), ready[0]))
            if wants and qid not in wants:
                faults.append((cycle, previous, qid, sorted(wants)))
            left[qid] = left.get(qid, 0) - count
            previous = qid
        over = {q: -n for q, n in left.items() if n < 0}
        if over:
            faults.append(("fetched beyond the tail", over))
        return faults

    async def round_robin(self):
        """With ARB.WRR clear, or set on a build without WRR_EN, the classes leave plain round robin."""
        wrr = 0 if self.cfg.wrr_en else 1
        await self.fw.write(R.ARB, 0 | wrr << 7 | 0 << 8 | 1 << 16 | 3 << 24)
        arb = await self.fw.read(R.ARB)
        self.check(arb >> 7 & 1 == 0, f"ARB.WRR reads 1 after writing {wrr} (ARB {arb:#x})")
        watch = HostWatch(self.p.host_mem)

        self.info("round robin, burst of one SQE a pick, high, medium and low queues and an urgent queue rung later")
        exps = []
        for qid in (3, 2, 1):
            exps += [self.issue(qid, Sqe(OP_FLUSH, self.cid(qid), nsid=1)) for _ in range(120)]
        rung = {}
        for qid in (3, 2, 1):
            rung[qid] = await self.ring(qid)
        await self.cycles(1200)
        urgent = [self.issue(4, Sqe(OP_FLUSH, self.cid(4), nsid=1)) for _ in range(16)]
        rung[4] = await self.ring(4)
        await self.wait_done(60_000, exps + urgent)

        fetches = self.fetches(watch, min(rung.values()))
        self.check(all(n == 1 for _, _, n in fetches), f"fetch sizes {sorted({n for _, _, n in fetches})} "
                   "with BURST 0, expected 1")
        faults = self.round_robin_faults(fetches, {1: 120, 2: 120, 3: 120, 4: 16}, rung)
        after = [q for c, q, n in fetches if c >= rung[4]]
        first_urgent = after.index(4) if 4 in after else None
        urgent_at = [i for i, q in enumerate(after) if q == 4]
        between = [b - a - 1 for a, b in zip(urgent_at, urgent_at[1:])]
        self.info("%d picks, urgent queue first picked after %s others, other picks between urgent ones: %s",
                  len(fetches), first_urgent, between[:15])
        self.check(not faults, f"{len(faults)} picks break round robin, first {faults[:4]}")
        self.check(len(urgent_at) == 16 and min(between, default=0) >= 1,
                   "urgent queue served ahead of the others instead of in turn")
        return watch

    async def burst_of_two(self, watch):
        self.info("burst of two SQEs a pick")
        await self.fw.write(R.ARB, 1 | 1 << 7)
        since = self.now
        exps = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(16)]
        await self.ring(1)
        await self.wait_done(30_000, exps)
        sizes = [n for _, q, n in self.fetches(watch, since)]
        self.check(sizes and max(sizes) == 2, f"fetch sizes {sizes} with BURST 1, expected 2")

    async def body(self):
        await self.bring_up(queues=(), depth=64, vectors=6)
        await self.create_queues()
        watch = await self.round_robin()
        if not self.cfg.wrr_en:
            await self.burst_of_two(watch)
            self.sb.final_check()
            return
        watch = HostWatch(self.p.host_mem)

        self.info("ARB.WRR set by firmware, burst of one SQE a pick, weights high 4, medium 2, low 1")
        await self.fw.write(R.ARB, 0 | 1 << 7 | 0 << 8 | 1 << 16 | 3 << 24)
        await self.weighted_round(watch)

        await self.burst_of_two(watch)

        self.info("controller reset, ARB.WRR cleared, enable again with CC.AMS 001b")
        await self.host.disable()
        cleared = await self.host.wait_ready(False, 30_000)
        self.check(cleared is not None, "RDY not cleared within 30,000 cycles of clearing CC.EN")
        self.host.forget_queues()
        await self.fw.write(R.ARB, 0 | 0 << 7 | 0 << 8 | 1 << 16 | 3 << 24)
        waited = await self.host.enable(ams=1)
        self.check(waited is not None, "RDY not set after CC.EN with CC.AMS 001b")
        cc = await self.host.read32(R.CC)
        self.check(cc >> 11 & 7 == 1, f"CC.AMS reads {cc >> 11 & 7:#b} after writing 001b")
        arb = await self.fw.read(R.ARB)
        self.check(arb >> 7 & 1 == 0, f"ARB.WRR reads 1 after firmware cleared it (ARB {arb:#x})")
        await self.create_queues()
        await self.weighted_round(HostWatch(self.p.host_mem))
        self.sb.final_check()


# Every tag in use
@pyuvm.test()
class TagLimitTest(ErrorsTest):
    config = dict(watchdog=400_000)

    async def body(self):
        # Spread the tags over up to 16 queues, and hold every slot with a write on SQ 1
        queues = tuple(range(1, min(17, self.cfg.queues)))
        tags, slots = self.cfg.tags, self.cfg.slots
        per_queue = tags // len(queues)
        assert per_queue * len(queues) == tags and per_queue > slots, \
            f"{tags} tags do not split over {len(queues)} queues with {slots} slot writes on one"
        await self.bring_up(queues=queues, depth=2 * per_queue)
        await self.fw.read_error_log()

        self.info("%d slots held by writes, then %d reads queued behind them", slots, tags - slots)
        slot_writes = await self.fill_slots(1, 1 << 20, count=slots)
        queued = []
        for qid in queues:
            count = per_queue - slots if qid == 1 else per_queue
            for index in range(count):
                sqe, lists = self.read_cmd(qid, 1, 8 * (256 * qid + index), 1)
                queued.append(self.issue(qid, sqe, lists))
        for qid in queues:
            await self.ring(qid)
        heads = []
        while True:
            await self.cycles(2000)
            latest = [await self.sq_head(qid) for qid in queues]
            if latest == heads:
                break
            heads = latest
        in_flight = sum(heads) - sum(e.completed is not None for e in slot_writes + queued)
        self.info("fetching stopped with SQ heads %s: %d commands in flight", heads, in_flight)
        self.check(in_flight == tags, f"{in_flight} commands in flight with the back end held, expected {tags}")

        if in_flight == tags:
            self.info("one more SQE on SQ 1 reusing the CID of a queued read")
            last_cid = queued[per_queue - slots - 1].cid
            clash = self.issue(1, Sqe(OP_FLUSH, last_cid, nsid=1))
            clash.status = (0, 0x03)
            clash.error_log = True
            await self.ring(1)
            await self.cycles(3000)
            head = await self.sq_head(1)
            self.check(head == per_queue, f"SQ 1 head {head} with every tag in use, expected {per_queue}")
            self.check(clash.completed is None, "an SQE was taken with every tag in use")

            self.info("one back-end answer frees one tag")
            self.p.ftl.hold(False)
            while not self.p.ftl.answered:
                await self.cycles(1)
            self.p.ftl.hold(True)
            await self.wait_done(5000, [clash])
            await self.expect_records([(1, last_cid, 0, 0x03)], "CID conflict at the tag limit")

        self.info("releasing the back end")
        self.p.ftl.hold(False)
        await self.wait_done(200_000, slot_writes + queued)
        self.sb.final_check()


# More commands than tags and more data than slots
@pyuvm.test()
class SizeLimitTest(ErrorsTest):
    # Shorten the host and back-end waits, because the test checks limits and data and measures no figure
    config = dict(watchdog=400_000, host_latency=100, be_latency=200, be_jitter=200, host_busy=10, be_busy=10)

    def trace_limits(self):
        """Tags and slots seen on the trace port: (bad tags, bad slots, most slots held at once)."""
        held = set()
        most = 0
        bad_tags = set()
        bad_slots = set()
        for _, release, tag, slot in self.env.latency.trace:
            if tag >= self.cfg.tags:
                bad_tags.add(tag)
            if slot >= self.cfg.slots:
                bad_slots.add(slot)
            if release:
                held.discard(slot)
            else:
                held.add(slot)
                most = max(most, len(held))
        return sorted(bad_tags), sorted(bad_slots), most

    async def offer(self, queues, exps, label, hold):
        """Ring every queue at once, optionally with the back end held, and wait for every CQE."""
        if hold:
            self.p.ftl.hold(True)
        for qid in queues:
            await self.ring(qid)
        if hold:
            # Wait for fetching and slot grants to stop, then count the commands taken and the slots held
            seen = None
            while True:
                await self.cycles(1000)
                latest = ([await self.sq_head(qid) for qid in queues], await self.slots_in_use())
                if latest == seen:
                    break
                seen = latest
            heads, slots = seen
            in_flight = sum(heads) - sum(e.completed is not None for e in exps)
            self.info("%s: fetching stopped with %d of %d commands in flight and %d slots in use", label,
                      in_flight, len(exps), slots)
            self.check(in_flight == self.cfg.tags, f"{label}: {in_flight} commands in flight with the back end "
                       f"held, expected {self.cfg.tags}")
            self.check(slots == self.cfg.slots, f"{label}: {slots} slots in use with the back end held, "
                       f"expected {self.cfg.slots}")
            self.p.ftl.hold(False)

        # Report progress every 5,000 cycles until every CQE is in or the time is up
        start = self.now
        while self.now - start < 300_000 and any(e.completed is None for e in exps):
            await self.cycles(250)
            if (self.now - start) % 5000 < 250:
                self.info("%s: %d of %d commands completed by cycle %d", label,
                          sum(e.completed is not None for e in exps), len(exps), self.now)
        await self.wait_done(1000, exps)
        done = sum(e.completed is not None for e in exps)
        self.info("%s: %d of %d commands completed by cycle %d", label, done, len(exps), self.now)

    async def body(self):
        queues = tuple(range(1, self.cfg.queues))
        commands = self.cfg.tags + self.cfg.tags // 8
        per_queue = -(-commands // len(queues))
        depth = 1 << per_queue.bit_length()
        await self.bring_up(queues=queues, depth=depth)
        self.env.latency.start_trace(self.dut, self.dut.clk)

        # Give each command its own 16-block region, of which it writes one or two units. Most commands are
        # short, because every unit takes a slot whatever its length and the host channels would otherwise set
        # the run time
        regions = [(qid, index) for index in range(per_queue) for qid in queues][:commands]
        lengths = [self.rng.choice((1,) * 12 + (2, 3, 8, 16)) for _ in regions]
        units = sum(-(-length // 8) for length in lengths)
        self.info("%d commands of %d units and %d KiB in all on %d queues, against %d tags and %d slots of 4 KiB",
                  commands, units, sum(lengths) // 2, len(queues), self.cfg.tags, self.cfg.slots)

        self.info("writes offered at once with the back end held")
        writes = []
        for (qid, index), length in zip(regions, lengths):
            sqe, lists = self.write_cmd(qid, 1, 16 * (per_queue * qid + index), length,
                                        offset=self.rng.randrange(0, 4096, 4))
            writes.append(self.issue(qid, sqe, lists))
        await self.offer(queues, writes, "writes", hold=True)

        self.info("reads of the same blocks offered at once, in another queue order")
        reads = []
        order = list(zip(regions, lengths))
        self.rng.shuffle(order)
        for (qid, index), length in order:
            sqid = queues[(queues.index(qid) + 1) % len(queues)]
            sqe, lists = self.read_cmd(sqid, 1, 16 * (per_queue * qid + index), length,
                                       offset=self.rng.randrange(0, 4096, 4))
            reads.append(self.issue(sqid, sqe, lists))
        await self.offer(queues, reads, "reads", hold=False)

        bad_tags, bad_slots, most = self.trace_limits()
        self.info("trace: %d events, at most %d slots held at once", len(self.env.latency.trace), most)
        self.check(not bad_tags, f"trace tags {bad_tags[:8]} at or above {self.cfg.tags}")
        self.check(not bad_slots, f"trace slots {bad_slots[:8]} at or above {self.cfg.slots}")
        self.check(most == self.cfg.slots, f"at most {most} slots held at once, expected {self.cfg.slots}")
        failed = [e for e in writes + reads if e.completed is not None and e.status != SUCCESS]
        self.check(not failed, f"{len(failed)} commands expected to fail, first {failed[:2]}")
        self.sb.final_check()


# A full key set while SQEs keep arriving behind it
@pyuvm.test()
class KeySetStallTest(ErrorsTest):
    # Shorten the host and back-end waits, because the test checks progress and data and measures no figure.
    # The watchdog allows bring-up and the largest bound that the stimulus below can give
    config = dict(watchdog=KEY_STALL_BRING_UP + KEY_STALL_MAX_BOUND, host_latency=KEY_STALL_HOST_LATENCY,
                  dram_latency=KEY_STALL_DRAM_LATENCY, be_latency=KEY_STALL_BE_LATENCY)

    def watch_fetches(self):
        """Peak SQE fetch reads and all reads at the host at once, as the host model sees them."""
        queues = self.cfg.queues
        peak = {"fetch": 0, "all": 0}
        open_reads = {"fetch": 0, "all": 0}

        def is_fetch(addr):
            return IO_SQ_BASE <= addr < IO_SQ_BASE + (queues << 23)

        def started(addr, length, arid, cycle):
            for kind in ("fetch", "all") if is_fetch(addr) else ("all",):
                open_reads[kind] += 1
                peak[kind] = max(peak[kind], open_reads[kind])

        def finished(addr, length, arid, cycle):
            for kind in ("fetch", "all") if is_fetch(addr) else ("all",):
                open_reads[kind] -= 1

        self.p.host_mem.read_hooks.append(started)
        self.p.host_mem.read_done_hooks.append(finished)
        return peak

    def small_cmd(self, qid, cid, region):
        """A read of written blocks or a write of fresh ones, one to four blocks in an 8-block region."""
        self.next_cid[qid] = cid
        nblocks = self.rng.randint(1, KEY_STALL_SMALL_BLOCKS)
        if self.rng.random() < 0.5:
            return self.read_cmd(qid, 1, KEY_STALL_READ_BASE + 8 * region, nblocks,
                                 offset=self.rng.randrange(0, 4096, 4))
        return self.write_cmd(qid, 1, KEY_STALL_WRITE_BASE + 8 * region, nblocks,
                              offset=self.rng.randrange(0, 4096, 4))

    async def body(self):
        queues = tuple(range(1, 9))
        self.info("format: %d blocks of namespace 1 for the reads", 8 * KEY_STALL_OTHERS)
        self.preformat(1, range(KEY_STALL_READ_BASE, KEY_STALL_READ_BASE + 8 * KEY_STALL_OTHERS),
                       lambda lba: (lba | 0xA5 << 24).to_bytes(4, "little") * 128)
        await self.bring_up(queues=queues, depth=64, reload=True)
        peak = self.watch_fetches()

        # Fill one key set with eight large writes on SQ 1, then send a ninth command of that set
        self.info("SQ 1: eight writes of 128 KiB with CIDs %s, then CID %#05x of the same set",
                  ", ".join(f"{cid:#05x}" for cid in KEY_SET_WRITES), KEY_SET_NINTH)
        large = []
        for index, cid in enumerate(KEY_SET_WRITES):
            self.next_cid[1] = cid
            sqe, lists = self.write_cmd(1, 1, KEY_STALL_LARGE_BLOCKS * index, KEY_STALL_LARGE_BLOCKS)
            large.append(self.issue(1, sqe, lists))
        self.next_cid[1] = KEY_SET_NINTH
        sqe, lists = self.write_cmd(1, 1, KEY_STALL_NINTH_LBA, 8)
        ninth = self.issue(1, sqe, lists)

        # Spread the other commands over every queue with CIDs outside that set, each CID used once
        others = []
        cids = (cid for cid in range(1, 1 << 16) if key_set(cid) != key_set(KEY_SET_NINTH))
        for region in range(KEY_STALL_OTHERS):
            qid = queues[region % len(queues)]
            sqe, lists = self.small_cmd(qid, next(cids), region)
            others.append(self.issue(qid, sqe, lists))
        exps = large + [ninth] + others
        failing = [e for e in exps if e.status != SUCCESS]
        self.check(not failing, f"the model expects {len(failing)} commands to fail, first {failing[:2]}")

        # Bound the run by the data moved at one beat a cycle and two rounds of host, DRAM and back-end waits
        moved = sum(n for e in exps for _, n in e.buffers) + len(exps) * (64 + 16)
        moved += sum(8 * (KEY_STALL_LARGE_BLOCKS // 8 - 1) for _ in large)
        bound = key_stall_bound(moved, self.cfg.host_latency + self.cfg.dram_latency + self.cfg.be_latency)
        self.info("%d commands moving %d bytes: completion bound %d cycles from the first doorbell", len(exps),
                  moved, bound)

        # Ring every queue at once and report progress every 10,000 cycles until the bound
        self.info("ringing SQs %d to %d at once", queues[0], queues[-1])
        first = None
        for qid in queues:
            cycle = await self.ring(qid)
            first = cycle if first is None else first
        while self.now - first < bound and any(e.completed is None for e in exps):
            await self.cycles(250)
            if (self.now - first) % 10_000 < 250:
                self.info("%d of %d commands completed by cycle %d (%d large writes, fetch reads at most %d)",
                          sum(e.completed is not None for e in exps), len(exps), self.now,
                          sum(e.completed is not None for e in large), peak["fetch"])

        done = [e for e in exps if e.completed is not None]
        self.info("%d of %d commands completed, at most %d SQE fetch reads and %d reads in all at the host at "
                  "once (host read tags %d)", len(done), len(exps), peak["fetch"], peak["all"],
                  int(os.environ.get("BNV_RD_TAGS", FULL_SIZES["RD_TAGS"])))
        if self.check(len(done) == len(exps), f"{len(exps) - len(done)} of {len(exps)} commands without a CQE "
                      f"{bound} cycles after the first doorbell, {len(large) - sum(e in done for e in large)} "
                      f"of them large writes"):
            last = max(e.completed for e in exps)
            self.info("last completion at cycle %d, %d cycles after the first doorbell (bound %d)", last,
                      last - first, bound)
            self.check(last - first <= bound, f"last completion {last - first} cycles after the first doorbell, "
                       f"bound {bound}")

            # Check that the ninth command took no way before a command of its set had ended
            if self.cfg.tags == 256:
                ended = min(e.completed for e in large)
                self.info("first large write completed at cycle %d, CID %#05x at cycle %d", ended, KEY_SET_NINTH,
                          ninth.completed)
                self.check(ninth.completed > ended, f"CID {KEY_SET_NINTH:#05x} completed at cycle "
                           f"{ninth.completed}, before any command of its full set (first at {ended})")
            else:
                self.info("set geometry of %d tags not modelled: the order of CID %#05x is not checked",
                          self.cfg.tags, KEY_SET_NINTH)
        self.sb.final_check()


# Reads waiting for the back end
@pyuvm.test()
class HeldReadTest(ErrorsTest):
    config = dict(watchdog=100_000)

    async def body(self):
        self.preformat_units(2, range(0, 64))
        await self.bring_up(queues=(1, 2), depth=128, reload=True)

        self.info("64 reads of written blocks held by the back end")
        self.p.ftl.hold(True)
        held = []
        for lba in range(64):
            sqe, lists = self.read_cmd(1, 2, lba, 1)
            held.append(self.issue(1, sqe, lists))
        await self.ring(1)
        await self.cycles(6000)
        slots = await self.slots_in_use()
        self.info("%d slots in use, %d back-end reads outstanding", slots, len(self.p.ftl.outstanding))
        self.check(slots == 64, f"{slots} slots in use with 64 read units waiting for the back end")

        self.info("a read of deallocated blocks and a flush on another queue while they wait")
        sqe, lists = self.read_cmd(2, 1, 4096, 8)
        passing = [self.issue(2, sqe, lists), self.issue(2, Sqe(OP_FLUSH, self.cid(2), nsid=1))]
        await self.ring(2)
        await self.wait_done(8000, passing[:1])
        self.check(self.p.ftl.holding and all(e.completed is None for e in held),
                   "the held reads completed before the check")
        self.p.ftl.hold(False)
        await self.wait_done(30_000, held + passing)
        self.sb.final_check()


# CC.EN cleared while write data is being placed
@pyuvm.test()
class DisableWriteTest(ErrorsTest):
    config = dict(watchdog=150_000, host_busy=10, be_busy=10)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=256)
        ns1 = self.namespaces[1]
        self.info("128 one-unit writes, CC.EN cleared while their host data is being read")
        exps = []
        for index in range(128):
            sqe, lists = self.write_cmd(1 + index % 2, 1, 8 * index, 8)
            exps.append(self.issue(1 + index % 2, sqe, lists))
        await self.ring(1)
        await self.ring(2)
        await self.cycles(1500)
        self.info("clearing CC.EN with %d host reads and %d back-end requests outstanding",
                  self.p.host_mem.outstanding_reads, len(self.p.ftl.outstanding))
        await self.host.disable()
        start = self.now
        cleared = await self.host.wait_ready(False, 30_000)
        self.check(cleared is not None, "RDY not cleared within 30,000 cycles of clearing CC.EN")
        last_rsp = max([r.answered for r in self.p.ftl.answered] + [start])
        if cleared is not None:
            self.info("RDY cleared %d cycles after CC.EN cleared, %d after the last back-end response",
                      cleared, start + cleared - last_rsp)
            self.check(start + cleared - last_rsp <= 5000, "RDY cleared more than 5,000 cycles after the last "
                       "back-end response")
        self.check(self.p.host_mem.outstanding_reads == 0, "host reads outstanding after RDY cleared")
        self.check(not self.p.ftl.outstanding, "back-end requests outstanding after RDY cleared")
        dropped = self.sb.drop_outstanding()
        for exp in dropped:
            for k in range(8):
                self.model.unknown.add(ns1.base + exp.sqe.slba + k)
        self.info("%d writes completed, %d dropped", len(exps) - len(dropped), len(dropped))

        self.info("enable again and read back")
        self.host.forget_queues()
        await self.bring_up(queues=(1,), depth=64, program_tables=False)
        for index in range(0, 128, 16):
            await self.rw(1, "r", 1, 8 * index, 8)
        self.sb.final_check()



# More commands than tags
@pyuvm.test()
class TagReuseTest(ErrorsTest):
    config = dict(watchdog=250_000)

    async def body(self):
        queues = tuple(range(1, 17))
        await self.bring_up(queues=queues, depth=512)
        self.info("4,224 reads of deallocated blocks on 16 queues, so tags come from the free list")
        exps = []
        for qid in queues:
            for index in range(264):
                sqe, lists = self.read_cmd(qid, 1, 8 * (300 * qid + index), 1)
                exps.append(self.issue(qid, sqe, lists))
        for qid in queues:
            await self.ring(qid)
        start = self.now
        while self.now - start < 200_000:
            await self.cycles(10_000)
            done = sum(e.completed is not None for e in exps)
            self.info("%d of %d reads completed", done, len(exps))
            if done == len(exps):
                break
        self.check(all(e.completed is not None for e in exps), "reads without CQE 200,000 cycles after the doorbells")
        self.sb.final_check()


# Transfers on every port as a hard reset ends
@pyuvm.test()
class ResetFirstCycleTest(ErrorsTest):
    config = dict(watchdog=150_000, host_busy=10, be_busy=10, dram_busy=10)

    HANDSHAKES = [("bar_axi_arvalid", "bar_axi_arready"), ("fw_axil_arvalid", "fw_axil_arready"),
                  ("bar_axi_awvalid", "bar_axi_awready"), ("bar_axi_wvalid", "bar_axi_wready"),
                  ("be_rsp_valid", "be_rsp_ready"), ("be_rdata_valid", "be_rdata_ready"),
                  ("host_axi_rvalid", "host_axi_rready"), ("dram_axi_rvalid", "dram_axi_rready"),
                  ("host_axi_bvalid", "host_axi_bready"), ("dram_axi_bvalid", "dram_axi_bready")]

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        ns1 = self.namespaces[1]
        self.info("reads and writes in flight, then a hard reset with the partner models")
        for index in range(16):
            sqe, lists = self.read_cmd(1, 1, 8 * index, 8) if index % 2 else self.write_cmd(1, 1, 8 * index, 8)
            self.issue(1, sqe, lists)
        await self.ring(1)
        await self.cycles(900)
        for exp in self.sb.drop_outstanding():
            if exp.sqe.opcode != OP_READ:
                for k in range(8):
                    self.model.unknown.add(ns1.base + exp.sqe.slba + k)
        self.dut.rst_n.value = 0
        await self.cycles(1)
        self.p.partner_reset()
        self.host.forget_queues()
        self.fw.stop()
        await self.cycles(8)

        self.info("one transfer queued on every input port while reset is held")
        bar_read = cocotb.start_soon(self.host.read32(R.CSTS))
        fw_read = cocotb.start_soon(self.fw.read(R.FW_ID))
        bar_write = cocotb.start_soon(self.host.bar.write(0x38, (1).to_bytes(4, "little")))
        self.p.ftl.send_stale_response(5, 3)
        self.p.ftl.rdata.send_nowait(BeRdataTransaction(data=0, slot=9, gen=2, last=1, nodata=0))
        self.p.host_mem.send_stale_read(77)
        self.p.dram.send_stale_read(13)
        self.p.host_mem.send_stale_write_response(0)
        self.p.dram.send_stale_write_response(5)
        await self.cycles(4)
        self.dut.rst_n.value = 1

        # Judge the block's readies rather than the cycle a partner model first presents its
        # transfer: every ready must be high by the second cycle, and a presented transfer is
        # never refused after that
        handshake = {}
        refused = {}
        for cycle in range(1, 13):
            await FallingEdge(self.dut.clk)
            for valid, name in self.HANDSHAKES:
                if valid in handshake:
                    continue
                ready = int(getattr(self.dut, name).value)
                # W ready may wait for its AW, so it may rise one cycle later
                first = 3 if valid.endswith("wvalid") else 2
                if not ready and (cycle <= first or int(getattr(self.dut, valid).value)) and cycle >= first:
                    refused.setdefault(valid, cycle)
                if ready and int(getattr(self.dut, valid).value):
                    handshake[valid] = cycle
        self.check(len(handshake) == len(self.HANDSHAKES) and not refused,
                   f"transfers at reset release refused or ready low in the first cycles: {refused}, "
                   f"{len(self.HANDSHAKES) - len(handshake)} never taken")
        self.info("first transfer cycle per port: %s", handshake)
        await self.cycles(300)
        self.check(all(t.done() for t in (bar_read, fw_read, bar_write)),
                   "BAR0 or firmware access issued at reset release not answered")
        events = await self.fw.read(R.EVENT_STATUS)
        seen = {name for name, bit in R.EVENT.items() if events & bit}
        missing = {"stale_be_rsp", "stale_be_data", "stale_host_rsp", "stale_dram_rsp"} - seen
        self.check(not missing, f"stale transfers at reset release not reported: {sorted(missing)}")
        await self.fw.write(R.EVENT_STATUS, events)

        self.info("enable again after a level 3 reload, then write and read back")
        self.next_cid = {}
        await self.bring_up(queues=(1,), depth=64, reload=True)
        await self.rw(1, "w", 1, 4096, 8)
        await self.rw(1, "r", 1, 4096, 8)
        await self.rw(1, "r", 1, 8, 8)
        self.sb.final_check()
