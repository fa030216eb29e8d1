"""Namespace rewrites under held commands and bitmap write faults"""

import warnings

import pyuvm

from cocotb_errors import ErrorsTest
from env import regmap as R
from env.backend import NODATA_PATTERN
from env.streams import BE_WRITE
from model import INVALID_NAMESPACE, OP_FLUSH, SUCCESS, WRITE_FAULT, Sqe, status_name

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
    """The DRAM write of a level 0 line that holds a fresh mark fails, then the line is evicted and read again.

    A line of set s is evicted by reads of EVICTING_LINES other lines of the set. A control line in another
    set first shows that those reads evict a line and that its next lookup reads it from DRAM again.
    """

    config = dict(watchdog=400_000)
    persistent = False
    control_line = 6
    target_line = 5

    def on_dram_read(self, addr, length, arid, cycle):
        self.dram_reads.append((addr, cycle))

    def reads_of(self, line_address, since):
        return [c for a, c in self.dram_reads if a <= line_address < a + LINE_BYTES and c >= since]

    def evicting_lbas(self, line):
        return [(line + LEVEL0_SETS * k) * BLOCKS_PER_LINE + 17 for k in range(1, EVICTING_LINES + 1)]

    async def csts_cfs(self):
        return (await self.host.read32(R.CSTS)) >> 1 & 1

    def judge_block(self, exp, label):
        """Let a read end with the model's data, or with an error kept for the CFS check."""
        def judge(cqe, read):
            if cqe.status != SUCCESS:
                self.failed_commands.append((label, exp, cqe))
                return []
            texts = []
            for check in exp.checks:
                host = b"".join(read(a, n) for a, n, bucket in check["data_pieces"] if not bucket)
                if host == check["data"]:
                    continue
                fill = bytes([self.model.fill_pattern(check["ns"], check["glba"])]) * len(host)

                # A write that ended with an error leaves its blocks undefined
                if self.write_failed and host == fill and check["glba"] in self.target_glbas:
                    continue
                kind = "the deallocated fill" if host == fill else \
                    "the back end's no-data pattern" if host == bytes([NODATA_PATTERN]) * len(host) else "other data"
                texts.append(f"{label}: block {check['glba']:#x} returned {kind} ({host[:8].hex()}...), "
                             f"expected {check['data'][:8].hex()}...")
            return texts
        exp.judge = judge

    def judge_write(self, exp):
        """Let a write end with an error, kept for the CFS check."""
        def judge(cqe, read):
            if cqe.status != SUCCESS:
                self.failed_commands.append(("write", exp, cqe))
            return []
        exp.judge = judge

    async def evict(self, line, label):
        """Read one block of each of EVICTING_LINES lines of the line's set, all under one doorbell."""
        exps = []
        for lba in self.evicting_lbas(line):
            sqe, lists = self.read_cmd(1, 1, lba, 1)
            exp = self.issue(1, sqe, lists)
            if self.persistent:
                self.judge_block(exp, f"{label} read of LBA {lba:#x}")
            exps.append(exp)
        await self.ring(1)
        await self.wait_done(60_000, exps)
        return exps

    async def body(self):
        self.dram_reads = []
        self.failed_commands = []
        self.write_failed = False
        self.target_glbas = set()
        self.p.dram.read_hooks.append(self.on_dram_read)
        await self.bring_up(queues=(1,), depth=256)
        ns = self.namespaces[1]
        await self.fw.read_error_log()
        await self.fw.read_events()

        # Show on a line without a fault that the reads evict it
        control_lba = self.control_line * BLOCKS_PER_LINE + 40
        control_address = level0_line_address(ns.base + control_lba)
        self.info("control: write of LBA %#x, then %d reads of its level 0 set", control_lba, EVICTING_LINES)
        await self.rw(1, "w", 1, control_lba, 8)
        await self.evict(self.control_line, "control")
        refetch = self.now
        await self.rw(1, "r", 1, control_lba, 8)
        control_reads = self.reads_of(control_address, refetch)
        self.info("control: line %#x read from DRAM %d times by the read after the evicting reads",
                  control_address, len(control_reads))
        if not self.check(bool(control_reads), f"control line {control_address:#x} was not read from DRAM again "
                          f"after {EVICTING_LINES} reads of its set, so the stimulus does not evict a line"):
            return

        # Fail the target line's writes
        target_lba = self.target_line * BLOCKS_PER_LINE + 80
        target_glba = ns.base + target_lba
        self.target_glbas = set(range(target_glba, target_glba + 8))
        address = level0_line_address(target_glba)
        kind = "every write" if self.persistent else "the first write"
        self.info("SLVERR on %s of level 0 line %#x, then a write of LBA %#x", kind, address, target_lba)
        fault = self.p.dram.fail_writes(address, LINE_BYTES, None if self.persistent else 1)
        sqe, lists = self.write_cmd(1, 1, target_lba, 8)
        write = self.issue(1, sqe, lists)
        if self.persistent:
            self.judge_write(write)
        await self.ring(1)
        await self.wait_done(60_000, [write])
        self.write_failed = write.completed is not None and write.cqe.status != SUCCESS
        failed = sum(1 for _, hit in fault["writes"] if hit)
        self.info("write of LBA %#x ended with %s, line written %d times, %d failed", target_lba,
                  status_name(write.cqe.status) if write.completed else "no CQE", len(fault["writes"]), failed)
        if not self.check(failed >= 1, f"no DRAM write of line {address:#x} was failed, so the fault was never "
                          "applied"):
            return

        # Evict the line and read the block again
        self.info("%d reads of the set of line %#x", EVICTING_LINES, address)
        await self.evict(self.target_line, "evicting")
        refetch = self.now
        sqe, lists = self.read_cmd(1, 1, target_lba, 8)
        read = self.issue(1, sqe, lists)
        self.judge_block(read, f"read of LBA {target_lba:#x} after the failed line write")
        await self.ring(1)
        await self.wait_done(60_000, [read])
        again = self.reads_of(address, refetch)
        self.info("line %#x read from DRAM %d times since the evicting reads, written %d times in all, %d failed",
                  address, len(again), len(fault["writes"]), sum(1 for _, hit in fault["writes"] if hit))
        if read.completed is not None:
            self.info("read of LBA %#x ended with %s", target_lba, status_name(read.cqe.status))

        # Judge the outcome against CSTS.CFS
        cfs = await self.csts_cfs()
        self.info("CSTS.CFS %d, %d commands failed", cfs, len(self.failed_commands))
        for label, exp, cqe in self.failed_commands:
            self.check(cfs == 1, f"{label} ended with {status_name(cqe.status)} while CSTS.CFS is clear")
        if not self.persistent:
            self.check(write.completed is not None and write.cqe.status == SUCCESS,
                       "write under a single failed line write did not succeed")
            self.check(bool(again), f"line {address:#x} was not read from DRAM again after the evicting reads")
            self.check(cfs == 0, "CSTS.CFS set by a single failed line write")

        # Check the event and the error record of the failed write
        events = await self.fw.read_events()
        self.check("dram_err" in events, f"no dram_err event after a failed bitmap write (events {sorted(events)})")
        records = await self.fw.read_error_log()
        faults = [r for r in records if (r["sct"], r["sc"]) == WRITE_FAULT and r["lba"] == address]
        self.info("%d error log records, %d Write Fault records of line %#x", len(records), len(faults), address)
        self.check(bool(faults), f"no Write Fault record naming line {address:#x}")

        # Check the bitmap in DRAM after a flush of the transient fault
        if not self.persistent:
            self.p.dram.clear_write_faults()
            self.check(await self.fw.flush_bitmap(), "tracker FLUSH did not finish")
            line = self.p.dram.mem.read(address, LINE_BYTES)
            clear = [g for g in sorted(self.target_glbas)
                     if not line[(g % BLOCKS_PER_LINE) // 8] >> (g % 8) & 1]
            self.check(not clear, f"level 0 bits of {len(clear)} written blocks from {target_glba:#x} clear in "
                       "DRAM after the tracker FLUSH")
        self.sb.final_check()


@pyuvm.test()
class BitmapWriteTransientTest(BitmapWriteFaultBase):
    persistent = False


@pyuvm.test()
class BitmapWritePersistentTest(BitmapWriteFaultBase):
    persistent = True
