"""Controller reset and shutdown: slots under fill, the drain flush and the bitmap at SHST 10b"""

import warnings

import pyuvm

from cocotb_top import BITMAP_BASE, NvmeTest
from env import regmap as R
from env.streams import BE_FLUSH
from model import OP_WRITE_ZEROES, rw_sqe

warnings.filterwarnings("ignore", category=DeprecationWarning)

CC_IO_SIZES = 6 << 16 | 4 << 20
CC_SHN_NORMAL = 1 << 14

WD_TIMEOUT_RESET = 0x0100_0000

# Bitmap levels in DRAM: offset of each level from BITMAP_BASE, 32-byte lines of 256 bits
LEVEL_OFFSETS = (0x0400_0000, 0x0100_0000, 0x0010_0000, 0)
LINE_BYTES = 32

# Resends of a bitmap line write before the tracker gives it up
WRITE_RETRIES = 4


def bit_address(glba, level):
    """DRAM byte and bit of a block's bit at one bitmap level."""
    index = glba >> (8 * level)
    return BITMAP_BASE + LEVEL_OFFSETS[level] + LINE_BYTES * (index >> 8) + (index & 0xFF) // 8, index & 7


class StopDrainTest(NvmeTest):
    """Shutdown and controller reset helpers."""

    async def shut_down(self, timeout=40_000):
        """Write CC.SHN 01b and poll SHST. Returns the cycles to SHST 10b, or None."""
        requested = self.now
        await self.host.write32(R.CC, 1 | CC_SHN_NORMAL | CC_IO_SIZES)
        while self.now - requested < timeout:
            csts = await self.host.read32(R.CSTS)
            if csts >> 2 & 3 == 2:
                return self.now - requested
            await self.cycles(16)
        return None

    async def disable_and_enable(self, queues):
        """Clear CC.EN, wait for RDY to clear, then enable again and create the queues."""
        await self.host.disable()
        waited = await self.host.wait_ready(False, 40_000)
        self.check(waited is not None, "RDY not cleared within 40,000 cycles of clearing CC.EN")
        self.info("RDY cleared %s cycles after CC.EN was cleared", waited)
        self.sb.drop_outstanding()
        self.host.forget_queues()
        await self.bring_up(queues=queues, depth=64, program_tables=False)

    def check_drain_fields(self, flush, step):
        """The drain flush carries namespace 0 and zero in every other field."""
        fields = dict(ns=flush.ns, glba=flush.glba, nblocks=flush.nblocks, lbads4k=int(flush.lbads4k),
                      meta8=int(flush.meta8), fua=int(flush.fua), deac=int(flush.deac))
        self.info("%s: drain flush on slot %d with %s", step, flush.slot, fields)
        wrong = {name: value for name, value in fields.items() if value}
        self.check(not wrong, f"{step}: drain flush carries {wrong}, expected namespace 0 and zero fields")


# The drain flush of a shutdown after a hard reset, and after a wrapped unit ring
@pyuvm.test()
class DrainFlushFieldsTest(StopDrainTest):
    """A shutdown with no command since the hard reset, and one after more Write Zeroes units than the
    scheduler's unit ring has entries, all on NSID 2 (4 KiB blocks) with FUA. Both drain flushes must
    carry namespace 0 and zero in every other field, whatever the units before them held.
    """

    config = dict(watchdog=200_000)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        self.info("CC.SHN 01b with no command since the hard reset")
        waited = await self.shut_down()
        self.check(waited is not None, "SHST not 10b within 40,000 cycles of CC.SHN")
        flushes = [r for r in self.p.ftl.stream if r.op == BE_FLUSH]
        self.check(len(flushes) == 1, f"{len(flushes)} back-end flushes after the first shutdown, expected 1")
        if flushes:
            self.check_drain_fields(flushes[-1], "first shutdown")

        self.info("controller reset, enable, Write Zeroes units past the ring's %d entries", self.cfg.slots)
        await self.disable_and_enable((1,))
        commands = self.cfg.slots // 8 + 2
        exps = [self.issue(1, rw_sqe(OP_WRITE_ZEROES, self.cid(1), 2, 8 * k, 8, fua=True)) for k in range(commands)]
        await self.ring(1)
        await self.wait_done(60_000, exps)
        self.info("%d Write Zeroes of 8 blocks done, CC.SHN 01b", commands)
        before = len(self.p.ftl.stream)
        waited = await self.shut_down()
        self.check(waited is not None, "SHST not 10b within 40,000 cycles of the second CC.SHN")
        flushes = [r for r in self.p.ftl.stream[before:] if r.op == BE_FLUSH]
        self.check(len(flushes) == 1, f"{len(flushes)} back-end flushes after the second shutdown, expected 1")
        if flushes:
            self.check_drain_fields(flushes[-1], "second shutdown")
        self.sb.final_check()


# CC.EN cleared while Read units of never-written blocks have their fill written into the slot
@pyuvm.test()
class DisableFillTest(StopDrainTest):
    """Twelve Reads of 64 blocks on two SQs, every unit filled, CC.EN cleared soon after the doorbells.

    A dropped Read keeps its slot until its fill is in the slot and the DMA
    engine is done with it, so no fill beat may be written to a freed slot
    (the data buffer's a_write_to_allocated) and every slot is free once RDY
    clears.
    """

    config = dict(watchdog=300_000)
    delays = (100, 250, 400, 600)

    def reads(self, queues, first):
        exps = []
        for index in range(12):
            qid = queues[index % len(queues)]
            sqe, lists = self.read_cmd(qid, 1, first + 64 * index, 64)
            exps.append(self.issue(qid, sqe, lists))
        return exps

    async def body(self):
        queues = (1, 2)
        await self.bring_up(queues=queues, depth=64)
        for round_index, delay in enumerate(self.delays):
            self.reads(queues, 4096 * round_index)
            for qid in queues:
                await self.ring(qid)
            await self.cycles(delay)
            self.info("round %d: CC.EN cleared %d cycles after the doorbells", round_index, delay)
            await self.host.disable()
            waited = await self.host.wait_ready(False, 40_000)
            self.check(waited is not None, f"round {round_index}: RDY not cleared within 40,000 cycles")
            slots = await self.fw.read(R.SLOTS_IN_USE)
            self.check(slots == 0, f"round {round_index}: SLOTS_IN_USE {slots} after RDY cleared, expected 0")
            dropped = self.sb.drop_outstanding()
            self.info("round %d: RDY cleared after %s cycles, %d of 12 reads dropped", round_index, waited,
                      len(dropped))
            self.host.forget_queues()
            await self.bring_up(queues=queues, depth=64, program_tables=False)

        self.info("the same reads to completion")
        exps = self.reads(queues, 0)
        for qid in queues:
            await self.ring(qid)
        await self.wait_done(60_000, exps)
        self.sb.final_check()


# SHST 10b only once the drain flush's bitmap write-back has landed in DRAM
@pyuvm.test()
class DrainWritebackTest(StopDrainTest):
    """Written blocks deallocated by whole level-0 lines leave a walker-cleared level-1 line dirty in the cache.

    The drain flush of the shutdown writes it back while DRAM holds AWREADY low for longer than the back
    end takes to answer the BE_FLUSH. When SHST reads 10b the bitmap in DRAM must show the range
    deallocated. In four rounds the write-back lands at once after the hold, fails twice and lands on its
    third attempt, lands while the BE_FLUSH has timed out in the watchdog, and fails every attempt, which
    the tracker gives up with CSTS.CFS set.
    """

    config = dict(watchdog=300_000)
    hold_cycles = 3500
    flush_timeout = 1000

    # Level-1 line of each round, DRAM write failures of that line, and whether the BE_FLUSH times out
    rounds = ((0, 0, False), (1, 2, False), (2, 0, True), (3, 5, False))

    def written_in_dram(self, glba):
        """Whether every bitmap level in DRAM marks the block written."""
        dram = self.p.dram.mem
        for level in range(4):
            addr, bit = bit_address(glba, level)
            if not dram.read(addr, 1)[0] >> bit & 1:
                return False
        return True

    async def table_empty(self, timeout=40_000):
        start = self.now
        while self.now - start < timeout:
            if not (await self.fw.read(R.TRK_STATUS)) >> 8 & 0x1FF:
                return True
            await self.cycles(64)
        return self.check(False, f"pending-deallocate table not empty {timeout} cycles after the DSM")

    async def dirty_level1(self, line):
        """Write eight blocks in level-0 line 0x8A and eight outside the range, then deallocate level-0
        lines 0x80 to 0xFF. Returns the blocks inside and outside the range."""
        first = line << 16
        inside = [first + 0x8AC0 + k for k in range(8)]
        outside = [first + 0x2000 + k for k in range(8)]
        exps = []
        for lbas in (inside, outside):
            sqe, lists = self.write_cmd(1, 1, lbas[0], len(lbas))
            exps.append(self.issue(1, sqe, lists))
        await self.ring(1)
        await self.wait_done(30_000, exps)
        exp = self.issue(1, self.dsm_cmd(1, 1, [(0, 0x8000, first + 0x8000)]))
        await self.ring(1)
        await self.wait_done(30_000, [exp])
        await self.table_empty()
        self.check(all(self.written_in_dram(lba) for lba in inside + outside),
                   f"line {line}: written blocks not marked in DRAM before the shutdown")
        return inside, outside

    async def run_round(self, line, failures, flush_timeout):
        inside, outside = await self.dirty_level1(line)
        level1, _ = bit_address(inside[0], 1)
        level1 -= (level1 - BITMAP_BASE) % LINE_BYTES
        fault = self.p.dram.fail_writes(level1, LINE_BYTES, failures) if failures else None
        if flush_timeout:
            await self.fw.write(R.WD_TIMEOUT, self.flush_timeout)
            self.p.ftl.inject("timeout", lambda req: req.op == BE_FLUSH)
        given_up = failures > WRITE_RETRIES
        self.p.dram.hold_writes(self.hold_cycles)
        self.info("line %d: CC.SHN 01b with DRAM writes held %d cycles, %d write failures of the level-1 line at "
                  "%#x%s", line, self.hold_cycles, failures, level1,
                  f", BE_FLUSH timed out after {self.flush_timeout} cycles" if flush_timeout else "")
        waited = await self.shut_down()
        self.check(waited is not None, f"line {line}: SHST not 10b within 40,000 cycles of CC.SHN")
        still = [lba for lba in inside if self.written_in_dram(lba)]
        lost = [lba for lba in outside if not self.written_in_dram(lba)]
        csts = await self.host.read32(R.CSTS)
        flushes = [r for r in self.p.ftl.stream if r.op == BE_FLUSH]
        self.info("line %d: SHST 10b %s cycles after CC.SHN, drain BE_FLUSH accepted at %s and answered at %s, "
                  "now %d", line, waited, flushes[-1].accepted if flushes else None,
                  flushes[-1].answered if flushes else None, self.now)
        if fault is not None:
            self.info("line %d: level-1 line writes (cycle, failed): %s", line, fault["writes"])
        if given_up:
            self.check(csts >> 1 & 1 == 1, f"line {line}: CSTS.CFS clear after the write-back was given up")
            self.check(bool(still), f"line {line}: DRAM shows the range clean although every write failed")
        else:
            self.check(csts >> 1 & 1 == 0, f"line {line}: CSTS.CFS set, CSTS {csts:#x}")
            self.check(not still, f"line {line}: SHST 10b while DRAM still marks {len(still)} deallocated blocks "
                       f"written, first {still[0] if still else 0:#x}")
        self.check(not lost, f"line {line}: {len(lost)} written blocks outside the range marked deallocated")

        # A timed-out drain keeps its slot fenced until the late response
        if flush_timeout:
            fenced = await self.fw.read(R.FENCED_COUNT)
            self.check(fenced == 1, f"line {line}: FENCED_COUNT {fenced} after the drain timed out, expected 1")
            self.p.ftl.release_late()
            await self.cycles(200)
            fenced = await self.fw.read(R.FENCED_COUNT)
            self.check(fenced == 0, f"line {line}: FENCED_COUNT {fenced} after the late response, expected 0")
            await self.fw.write(R.WD_TIMEOUT, WD_TIMEOUT_RESET)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        for index, (line, failures, flush_timeout) in enumerate(self.rounds):
            if index:
                await self.disable_and_enable((1,))
            await self.run_round(line, failures, flush_timeout)
        self.sb.final_check()
