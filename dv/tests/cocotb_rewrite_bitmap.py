"""Namespace rewrites under held commands, bitmap write faults and writeback order"""

import warnings

import pyuvm

from cocotb_errors import ErrorsTest
from env import regmap as R
from env.streams import BE_WRITE
from model import (INVALID_NAMESPACE, OP_FLUSH, SUCCESS, UNRECOVERED_READ, WRITE_FAULT, Sqe,
                   status_name)

warnings.filterwarnings("ignore", category=DeprecationWarning)

# Bitmap layout and cache geometry (allocation tracker, Bitmap and Cache)
BITMAP_BASE = 0x1000_0000
LEVEL0_OFFSET = 0x0400_0000
LINE_BYTES = 32
BLOCKS_PER_LINE = 256
LEVEL0_SETS = 32
CACHE_WAYS = 4

# Lines of one level 0 set read after the mark, three times the ways
EVICTING_LINES = 3 * CACHE_WAYS

# Block of NSID 1 whose write sets the path bits over the evicting reads, in a set of its own
PATH_LBA = 0x8000

# Attempts of one bitmap line write, RETRIES of the tracker's DRAM master being 4 in every build
WRITE_RETRIES = 4
WRITE_ATTEMPTS = WRITE_RETRIES + 1

# Error log record of a bitmap DRAM error, which names the line and no command
RECORD_SQID = 0xFF
RECORD_CID = 0xFFFF

# Flushes ahead of the held commands, well past the scheduler's 256 contexts
REWRITE_FILLERS = 400


def level0_line_address(glba):
    return BITMAP_BASE + LEVEL0_OFFSET + LINE_BYTES * (glba // BLOCKS_PER_LINE)


class NamespaceRewriteBase(ErrorsTest):
    """A read and a write of NSID 1 wait in the dispatch queue while the entry of NSID 1 is written N times."""

    config = dict(watchdog=500_000)
    writes = 256

    async def rewrite_entry(self, ns, count):
        """Write the entry's counted words with their own values, count writes in turn."""
        base = R.NS_TABLE + 32 * (ns.nsid - 1)
        words = [(0x0, ns.nsze & 0xFFFF_FFFF), (0x4, ns.nsze >> 32 & 0xFF), (0x8, ns.base & 0xFFFF_FFFF),
                 (0xC, ns.base >> 32 & 0xF), (0x10, ns.format_word())]
        for index in range(count):
            offset, value = words[index % len(words)]
            await self.fw.write(base + offset, value)

    async def body(self):
        await self.bring_up(queues=(1,), depth=1024)
        ns = self.namespaces[1]
        read_lba, write_lba, later_lba = 0x2000, 0x2100, 0x2200

        # Write the blocks of the held read and write
        self.info("blocks of the held read and write written first")
        await self.rw(1, "w", 1, read_lba, 8)
        await self.rw(1, "w", 1, write_lba, 8)
        await self.fw.read_error_log()

        # Hold the back end and queue flushes ahead of the targets
        self.info("back end held, %d flushes of NSID 2 ahead of a read and a write of NSID 1", REWRITE_FILLERS)
        self.p.ftl.hold(True)
        held_from = self.now
        fillers = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=2)) for _ in range(REWRITE_FILLERS)]
        targets = []
        for kind, lba in (("r", read_lba), ("w", write_lba)):
            sqe, lists = (self.read_cmd if kind == "r" else self.write_cmd)(1, 1, lba, 8)
            exp = self.issue_cancellable(1, sqe, lists)
            self.model.cancel(exp, INVALID_NAMESPACE)
            targets.append(exp)
        await self.ring(1)
        await self.wait_head(1, self.host.sqs[1].tail)

        # Give the validator time to pass every fetched SQE into the dispatch queue
        await self.cycles(2000)
        done_early = [e for e in fillers + targets if e.completed is not None]
        self.check(not done_early, f"{len(done_early)} commands completed while the back end was held")
        flushes = [r for r in self.p.ftl.stream if r.accepted >= held_from]
        self.info("%d flush requests reached the back end before the entry writes", len(flushes))

        # Write the entry N times
        start = self.now
        await self.rewrite_entry(ns, self.writes)
        self.info("entry of NSID 1 written %d times in %d cycles", self.writes, self.now - start)

        # Queue commands validated after the last write
        later = []
        for kind, lba in (("r", read_lba), ("r", write_lba), ("w", later_lba)):
            sqe, lists = (self.read_cmd if kind == "r" else self.write_cmd)(1, 1, lba, 8)
            later.append(self.issue(1, sqe, lists))
        later.append(self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)))
        await self.ring(1)
        await self.wait_head(1, self.host.sqs[1].tail)
        await self.cycles(500)

        self.info("back end released")
        self.p.ftl.hold(False)
        await self.wait_done(150_000, fillers + targets + later)

        # Judge the held read and write
        for exp, label in zip(targets, ("read", "write")):
            if exp.completed is None:
                continue
            self.info("held %s of NSID 1 after %d entry writes: %s", label, self.writes,
                      status_name(exp.cqe.status))
            self.check(exp.cqe.status == INVALID_NAMESPACE,
                       f"held {label} of NSID 1, validated before {self.writes} writes of its namespace entry, "
                       f"ended with {status_name(exp.cqe.status)}, expected Invalid Namespace or Format (0Bh)")
        glbas = [(ns.base + write_lba, ns.base + write_lba + 8)]
        written = self.be_requests(glbas, since=held_from, ops=(BE_WRITE,))
        self.check(not written, f"{len(written)} back-end writes of the held write's blocks, which must never "
                   "be dispatched")
        wrong = [e for e in fillers + later if e.completed is not None and e.cqe.status != SUCCESS]
        self.info("%d flushes and %d later commands completed, %d of them not successful",
                  sum(e.completed is not None for e in fillers), sum(e.completed is not None for e in later),
                  len(wrong))

        # Compare the error log with the two 0Bh completions
        want = [(1, e.cid) + INVALID_NAMESPACE for e in targets]
        records = await self.expect_records(want, f"{self.writes} entry writes")
        self.check(all(r["ns"] == 0 for r in records), f"error log records name another namespace: {records}")

        # Read back the held write's blocks and the later write
        self.info("reads of the held write's blocks and of the later write")
        await self.rw(1, "r", 1, write_lba, 8)
        await self.rw(1, "r", 1, later_lba, 8)
        await self.rw(1, "r", 1, read_lba, 8)
        self.sb.final_check()


@pyuvm.test()
class NamespaceRewrite255Test(NamespaceRewriteBase):
    writes = 255


@pyuvm.test()
class NamespaceRewrite256Test(NamespaceRewriteBase):
    writes = 256


@pyuvm.test()
class NamespaceRewrite257Test(NamespaceRewriteBase):
    writes = 257


@pyuvm.test()
class NamespaceRewrite512Test(NamespaceRewriteBase):
    writes = 512


class BitmapWriteFaultBase(ErrorsTest):
    """Writes of a level 0 line that holds a fresh mark fail a given number of times.

    The line is then evicted and read again, some of its blocks are deallocated, and the flush of the walker's
    clears fails under the same count. The test keeps the line's bits as the tracker must hold them and judges
    every block, record, event and CSTS.CFS against them. A line of set s is evicted by reads of EVICTING_LINES
    other lines of the set, which a control line in another set shows first.
    """

    config = dict(watchdog=600_000)

    # Failed attempts of the target line's writes in all, None for every attempt
    failures = 1
    nsid = 4
    control_line = 6
    target_line = 5
    written_offset = 80
    written_count = 8
    deallocated_offset = 84
    deallocated_count = 4
    probe_offsets = (200, 201)
    conflicting_reads = False

    def on_dram_read(self, addr, length, arid, cycle):
        self.dram_reads.append((addr, cycle))

    def on_dram_write(self, written, cycle, awid):
        if any(a < self.address + LINE_BYTES and self.address < a + len(d) for a, d in written):
            self.line_writes.append(cycle)

    def reads_of(self, line_address, since):
        return [c for a, c in self.dram_reads if a <= line_address < a + LINE_BYTES and c >= since]

    def evicting_lbas(self, line):
        return [(line + LEVEL0_SETS * k) * BLOCKS_PER_LINE + 17 for k in range(1, EVICTING_LINES + 1)]

    async def csts_cfs(self):
        return (await self.host.read32(R.CSTS)) >> 1 & 1

    def issue(self, sqid, sqe, list_pages=()):
        exp = super().issue(sqid, sqe, list_pages)
        self.issued.append(exp)
        return exp

    async def evict(self, line):
        """Read one block of each of EVICTING_LINES lines of the line's set in NSID 1, all under one doorbell.

        NSID 1 has no DULBE, so these reads leave no error log records. Namespace bases are multiples of
        LEVEL0_SETS lines, so a line of NSID 1 with the same index falls in the same set.
        """
        exps = []
        for lba in self.evicting_lbas(line):
            sqe, lists = self.read_cmd(1, 1, lba, 1)
            exps.append(self.issue(1, sqe, lists))
        await self.ring(1)
        await self.wait_done(60_000, exps)

    def expected_attempts(self):
        """Attempts and failed attempts of the next write of the line, from the fault count left."""
        left = self.failures_left
        failed = WRITE_ATTEMPTS if left is None else min(left, WRITE_ATTEMPTS)
        if left is not None:
            self.failures_left -= failed
        given_up = failed == WRITE_ATTEMPTS
        return failed + (0 if given_up else 1), failed, given_up

    def record(self, status):
        return (RECORD_SQID, RECORD_CID) + status + (0, 0, self.address)

    async def check_dram_errors(self, label, pulses, want):
        """Compare the dram_err pulses, the events and the error log since the last call."""
        await self.cycles(200)
        count = await self.fw.read(R.EVENT_COUNT)
        delta, self.event_count = count - self.event_count, count
        self.check(delta == pulses, f"{label}: EVENT_COUNT rose by {delta}, expected {pulses} dram_err pulses")
        events = await self.fw.read_events()
        expected_events = {"dram_err"} if pulses else set()
        self.check(events == expected_events, f"{label}: events {sorted(events)}, expected {sorted(expected_events)}")
        records = await self.fw.read_error_log()
        seen = sorted((r["sqid"], r["cid"], r["sct"], r["sc"], r["ns"], r["kind"], r["lba"]) for r in records
                      if r["sqid"] == RECORD_SQID)
        self.check(seen == sorted(want), f"{label}: bitmap error records {[tuple(hex(v) for v in r) for r in seen]}, "
                   f"expected {[tuple(hex(v) for v in r) for r in sorted(want)]}")

        # Match the records of error completions with the model's statuses
        commands = self.issued[self.records_checked:]
        self.records_checked = len(self.issued)
        want_commands = sorted((e.sqid, e.cid) + e.status for e in commands
                               if getattr(e, "judge", None) is None and e.status != SUCCESS)
        seen_commands = sorted((r["sqid"], r["cid"], r["sct"], r["sc"]) for r in records if r["sqid"] != RECORD_SQID)
        self.check(seen_commands == want_commands, f"{label}: command records {seen_commands}, expected "
                   f"{want_commands}")
        self.info("%s: %d dram_err pulses, events %s, %d error log records", label, delta, sorted(events),
                  len(records))

    async def check_cfs(self, label):
        cfs = await self.csts_cfs()
        want = int(self.fatal)
        self.check(cfs == want, f"{label}: CSTS.CFS {cfs}, expected {want}"
                   + (" because a line write was given up" if want else " because no line write was given up"))

    async def write_line(self, label):
        """Let the line's next write run under the fault and check its attempts, records, events and CFS."""
        attempts, failed, given_up = self.expected_attempts()
        seen = self.line_writes[self.writes_checked:]
        self.writes_checked = len(self.line_writes)
        self.info("%s: line %#x written %d times, expected %d with %d failed", label, self.address, len(seen),
                  attempts, failed)
        self.check(len(seen) == attempts, f"{label}: line {self.address:#x} written {len(seen)} times, expected "
                   f"{attempts} ({failed} failed attempts of at most {WRITE_ATTEMPTS})")
        if given_up:
            self.fatal = True
            self.line_failed = True
        else:
            self.line_failed = False
            self.dram_bits = set(self.line_bits)
        await self.check_dram_errors(label, failed, [self.record(WRITE_FAULT)] if given_up else [])
        await self.check_cfs(label)

    async def read_line(self, label):
        """Read each written, deallocated and probe block of the line alone after evicting it.

        A failed line comes back filled with ones, so its deallocated blocks read as written in the tracker
        and the back end flags them as holding no data, which ends a DULBE read with 87h as the model
        predicts. Only the tests with conflicting_reads set read those blocks.
        """
        await self.evict(self.target_line)
        ns = self.namespaces[self.nsid]
        if self.line_failed:
            self.line_bits = set(range(BLOCKS_PER_LINE))
        else:
            self.check(self.line_bits == self.dram_bits, "test model: cached and DRAM bits differ on a clean line")
        since = self.now
        exps = []
        skipped = []
        offsets = list(range(self.written_offset, self.written_offset + self.written_count)) + \
            list(self.probe_offsets)
        for offset in offsets:
            lba = self.target_line * BLOCKS_PER_LINE + offset
            conflicting = ns.dulbe and ns.base + lba not in self.model.blocks and offset in self.line_bits
            if conflicting and not self.conflicting_reads:
                skipped.append(lba)
                continue
            sqe, lists = self.read_cmd(1, self.nsid, lba, 1)
            exp = self.issue(1, sqe, lists)
            exps.append(exp)
        self.info("%s: %d single-block reads of the line, %d deallocated blocks under set bits left out", label,
                  len(exps), len(skipped))
        await self.ring(1)
        await self.wait_done(60_000, exps)
        reads = self.reads_of(self.address, since)
        self.info("%s: line %#x read from DRAM %d times, %s", label, self.address, len(reads),
                  "as failed" if self.line_failed else "normally")
        self.check(bool(reads), f"{label}: line {self.address:#x} was not read from DRAM again after "
                   f"{EVICTING_LINES} reads of its set")
        pulses = len(reads) if self.line_failed else 0
        await self.check_dram_errors(label, pulses, [self.record(UNRECOVERED_READ)] * pulses)

    async def controller_reset(self):
        """Clear and set CC.EN, which must keep the tracker's fatal state."""
        await self.host.disable()
        self.check(await self.host.wait_ready(False, 20_000) is not None, "RDY not cleared after CC.EN cleared")
        self.sb.drop_outstanding()
        self.host.forget_queues()
        await self.bring_up(queues=(1,), depth=256, program_tables=False)
        await self.check_cfs("after a controller reset")

    async def body(self):
        self.dram_reads = []
        self.line_writes = []
        self.issued = []
        self.records_checked = 0
        self.writes_checked = 0
        self.fatal = False
        self.line_failed = False
        self.failures_left = self.failures
        ns = self.namespaces[self.nsid]
        target_glba = ns.base + self.target_line * BLOCKS_PER_LINE
        self.address = level0_line_address(target_glba)
        self.line_bits = set()
        self.dram_bits = set()
        self.p.dram.read_hooks.append(self.on_dram_read)
        self.p.dram.write_hooks.append(self.on_dram_write)
        await self.bring_up(queues=(1,), depth=256)
        await self.fw.read_error_log()
        await self.fw.read_events()
        self.event_count = await self.fw.read(R.EVENT_COUNT)

        # Set the level 3 bit over the evicting lines, without which their lookups read no line
        self.info("write of NSID 1 LBA %#x under the level 3 bit of the evicting reads", PATH_LBA)
        await self.rw(1, "w", 1, PATH_LBA, 1)

        # Show on a line without a fault that the reads evict it
        control_lba = self.control_line * BLOCKS_PER_LINE + 40
        control_address = level0_line_address(ns.base + control_lba)
        self.info("control: write of LBA %#x, then %d reads of its level 0 set", control_lba, EVICTING_LINES)
        await self.rw(1, "w", self.nsid, control_lba, 8)
        await self.evict(self.control_line)
        refetch = self.now
        await self.rw(1, "r", self.nsid, control_lba, 8)
        control_reads = self.reads_of(control_address, refetch)
        self.info("control: line %#x read from DRAM %d times by the read after the evicting reads",
                  control_address, len(control_reads))
        if not self.check(bool(control_reads), f"control line {control_address:#x} was not read from DRAM again "
                          f"after {EVICTING_LINES} reads of its set, so the stimulus does not evict a line"):
            return
        await self.check_dram_errors("control", 0, [])

        # Fail the target line's writes and mark it
        kind = "every write" if self.failures is None else f"the first {self.failures} writes"
        written_lba = self.target_line * BLOCKS_PER_LINE + self.written_offset
        self.info("SLVERR on %s of level 0 line %#x, then a write of LBA %#x", kind, self.address, written_lba)
        self.p.dram.fail_writes(self.address, LINE_BYTES, self.failures)
        self.writes_checked = len(self.line_writes)
        await self.rw(1, "w", self.nsid, written_lba, self.written_count)
        self.line_bits |= set(range(self.written_offset, self.written_offset + self.written_count))
        await self.write_line("mark")

        # Evict the line and read its blocks
        await self.read_line("first read")
        await self.controller_reset()

        # Deallocate some written blocks and flush the walker's clears
        dealloc_lba = self.target_line * BLOCKS_PER_LINE + self.deallocated_offset
        self.info("deallocate %d blocks from LBA %#x, then a tracker FLUSH", self.deallocated_count, dealloc_lba)
        exp = self.issue(1, self.dsm_cmd(1, self.nsid, [(0, self.deallocated_count, dealloc_lba)]))
        await self.ring(1)
        await self.wait_done(60_000, [exp])
        self.writes_checked = len(self.line_writes)
        self.check(await self.fw.flush_bitmap(), "tracker FLUSH did not finish")
        self.line_bits -= set(range(self.deallocated_offset, self.deallocated_offset + self.deallocated_count))
        await self.write_line("walker clear")

        # Evict and read the line again
        await self.read_line("second read")

        # Compare the line in DRAM after a flush
        self.check(await self.fw.flush_bitmap(), "tracker FLUSH did not finish")
        line = self.p.dram.mem.read(self.address, LINE_BYTES)
        bits = {b for b in range(BLOCKS_PER_LINE) if line[b // 8] >> (b % 8) & 1}
        self.info("line %#x in DRAM holds %d set bits, expected %d", self.address, len(bits), len(self.dram_bits))
        self.check(bits == self.dram_bits, f"line {self.address:#x} in DRAM: bits {sorted(bits ^ self.dram_bits)} "
                   "differ from the last write of it that landed")
        await self.check_dram_errors("final flush", 0, [])
        await self.check_cfs("at the end")
        self.sb.final_check()


@pyuvm.test()
class BitmapWriteTransientTest(BitmapWriteFaultBase):
    failures = 1


@pyuvm.test()
class BitmapWriteRetryLimitTest(BitmapWriteFaultBase):
    failures = WRITE_RETRIES


@pyuvm.test()
class BitmapWriteGiveUpTest(BitmapWriteFaultBase):
    failures = WRITE_ATTEMPTS


@pyuvm.test()
class BitmapWritePersistentTest(BitmapWriteFaultBase):
    failures = None


@pyuvm.test()
class BitmapGiveUpDulbeTest(BitmapWriteFaultBase):
    failures = None
    conflicting_reads = True


class WritebackOrderBase(ErrorsTest):
    """A dirty level 0 line is written back while DRAM holds AWREADY low, and written again meanwhile.

    Every way of the line's set holds a line with walker clears, so the misses of a burst of reads in the
    set must evict dirty lines. A write of the target line during the hold needs the line again, which may
    be read from DRAM only after its writeback has landed. Every block of the line is then read alone.
    """

    config = dict(watchdog=600_000)
    nsid = 1
    target_line = 9
    hold_cycles = 4000

    # Blocks of the target line written, deallocated and written again during the hold
    written = ((0, 8), (8, 8), (16, 8), (24, 8))
    deallocated = ((8, 4), (20, 8))
    rewritten = (10, 2)
    read_blocks = 40

    # Other lines of the set, first to dirty every way, then to evict during and after the hold
    dirty_sets = (1, 2, 3)
    first_round = range(4, 12)
    second_round = range(12, 24)

    def on_dram_read(self, addr, length, arid, cycle):
        if addr <= self.address < addr + length:
            self.line_reads.append(cycle)

    def on_dram_write(self, written, cycle, awid):
        for addr, data in written:
            if addr <= self.address < addr + len(data):
                offset = self.address - addr
                line = data[offset:offset + LINE_BYTES]
                self.line_writes.append((cycle, {b for b in range(BLOCKS_PER_LINE) if line[b // 8] >> (b % 8) & 1}))

    def lba(self, line, offset=0):
        return line * BLOCKS_PER_LINE + offset

    async def table_empty(self, timeout=50_000):
        start = self.now
        while self.now - start < timeout:
            if not (await self.fw.read(R.TRK_STATUS)) >> 8 & 0x1FF:
                return True
            await self.cycles(64)
        return self.check(False, f"pending-deallocate table not empty {timeout} cycles after the DSM commands")

    async def dirty(self, line, written, deallocated):
        """Write and deallocate blocks of one line, so that the walker leaves it dirty."""
        exps = []
        for offset, count in written:
            sqe, lists = self.write_cmd(1, self.nsid, self.lba(line, offset), count)
            exps.append(self.issue(1, sqe, lists))
        await self.ring(1)
        await self.wait_done(60_000, exps)
        if line == self.target_line:
            self.line_writes.clear()
        ranges = [(0, count, self.lba(line, offset)) for offset, count in deallocated]
        exp = self.issue(1, self.dsm_cmd(1, self.nsid, ranges))
        await self.ring(1)
        await self.wait_done(60_000, [exp])

    async def read_set(self, lines):
        """Read one block of each line of the target's set in NSID 1, under one doorbell."""
        exps = []
        for k in lines:
            sqe, lists = self.read_cmd(1, 1, self.lba(self.target_line + LEVEL0_SETS * k, 17), 1)
            exps.append(self.issue(1, sqe, lists))
        await self.ring(1)
        return exps

    async def body(self):
        self.line_reads = []
        self.line_writes = []
        ns = self.namespaces[self.nsid]
        self.address = level0_line_address(ns.base + self.lba(self.target_line))
        self.p.dram.read_hooks.append(self.on_dram_read)
        self.p.dram.write_hooks.append(self.on_dram_write)
        await self.bring_up(queues=(1,), depth=256)

        # Set the level 3 bit over the reads of the set
        await self.rw(1, "w", 1, PATH_LBA, 1)

        # Dirty every way of the set
        self.info("NSID %d: line %#x and %d more lines of its set written, deallocated in part and walked",
                  self.nsid, self.address, len(self.dirty_sets))
        await self.dirty(self.target_line, self.written, self.deallocated)
        for k in self.dirty_sets:
            await self.dirty(self.target_line + LEVEL0_SETS * k, ((0, 8),), ((2, 4),))
        await self.table_empty()
        bits = set()
        for offset, count in self.written:
            bits |= set(range(offset, offset + count))
        for offset, count in self.deallocated:
            bits -= set(range(offset, offset + count))
        walked = set(bits)
        self.check(not self.line_writes, f"line {self.address:#x} written to DRAM {len(self.line_writes)} times "
                   "after its marks and before its eviction, though only walker clears changed it")
        self.line_writes.clear()

        # Hold AWREADY, evict the set and write the target line meanwhile
        self.info("AWREADY held for %d cycles, %d reads of the set, then a write of %d blocks of line %#x",
                  self.hold_cycles, len(self.first_round), self.rewritten[1], self.address)
        hold_start = self.now
        self.p.dram.hold_writes(self.hold_cycles)
        reads = await self.read_set(self.first_round)
        await self.cycles(300)
        offset, count = self.rewritten
        sqe, lists = self.write_cmd(1, self.nsid, self.lba(self.target_line, offset), count)
        write = self.issue(1, sqe, lists)
        await self.ring(1)
        await self.wait_done(60_000, reads + [write])
        hold_end = hold_start + self.hold_cycles
        bits |= set(range(offset, offset + count))
        if write.completed is not None:
            self.info("write answered at cycle %d, hold ended at cycle %d", write.completed, hold_end)
            self.check(write.completed > hold_end, f"write of line {self.address:#x} completed at cycle "
                       f"{write.completed}, inside the AWREADY hold that ends at {hold_end}, before its bitmap "
                       "write could be acknowledged")

        # Check the writeback, the refetch and the write-through of the line
        self.info("line %#x since the hold began at cycle %d: DRAM writes at cycles %s, reads at cycles %s",
                  self.address, hold_start, [c for c, _ in self.line_writes],
                  [c for c in self.line_reads if c >= hold_start])
        contents = [written_bits for _, written_bits in self.line_writes]
        self.check(contents == [walked, bits], f"line {self.address:#x} written to DRAM with "
                   f"{[sorted(c) for c in contents]}, expected its writeback {sorted(walked)} and then its "
                   f"write-through {sorted(bits)}")
        if self.line_writes:
            writeback = self.line_writes[0][0]
            early = [c for c in self.line_reads if hold_start <= c <= writeback]
            self.check(not early, f"line {self.address:#x} read from DRAM at cycles {early}, before its writeback "
                       f"at cycle {writeback} landed")

        # Evict the line again and read every block alone
        self.info("%d more reads of the set, then %d single-block reads of line %#x", len(self.second_round),
                  self.read_blocks, self.address)
        self.line_writes.clear()
        reads = await self.read_set(self.second_round)
        await self.wait_done(60_000, reads)
        refetch = self.now
        exps = []
        for offset in range(self.read_blocks):
            sqe, lists = self.read_cmd(1, self.nsid, self.lba(self.target_line, offset), 1)
            exps.append(self.issue(1, sqe, lists))
        await self.ring(1)
        await self.wait_done(60_000, exps)
        refetched = [c for c in self.line_reads if c >= refetch]
        self.check(bool(refetched), f"line {self.address:#x} was not read from DRAM again after "
                   f"{len(self.second_round)} reads of its set")
        self.check(not self.line_writes, f"clean line {self.address:#x} written to DRAM on its second eviction")

        # Compare the line in DRAM after a flush
        self.check(await self.fw.flush_bitmap(), "tracker FLUSH did not finish")
        line = self.p.dram.mem.read(self.address, LINE_BYTES)
        seen = {b for b in range(BLOCKS_PER_LINE) if line[b // 8] >> (b % 8) & 1}
        self.check(seen == bits, f"line {self.address:#x} in DRAM: bits {sorted(seen ^ bits)} differ from the "
                   "written blocks")
        self.sb.final_check()


@pyuvm.test()
class WritebackOrderTest(WritebackOrderBase):
    nsid = 1


@pyuvm.test()
class WritebackOrderDulbeTest(WritebackOrderBase):
    nsid = 4
