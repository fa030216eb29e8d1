"""Controller reset and shutdown: slots under fill, the drain flush, its watchdog and the bitmap at SHST 10b"""

import warnings

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from cocotb_top import BITMAP_BASE, NvmeTest
from env import regmap as R
from env.firmware import Namespace
from env.streams import BE_DEALLOC, BE_FLUSH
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
        requested = await self.request_shutdown()
        done = await self.wait_shst_done(timeout)
        return None if done is None else done - requested

    async def request_shutdown(self):
        """Write CC.SHN 01b; returns the cycle of the write."""
        requested = self.now
        await self.host.write32(R.CC, 1 | CC_SHN_NORMAL | CC_IO_SIZES)
        return requested

    async def shst(self):
        return (await self.host.read32(R.CSTS)) >> 2 & 3

    async def wait_shst_done(self, timeout):
        """Poll SHST; returns the cycle in which it read 10b, or None."""
        start = self.now
        while self.now - start < timeout:
            if await self.shst() == 2:
                return self.now
            await self.cycles(16)
        return None

    def drain_flushes(self, since):
        return [r for r in self.p.ftl.stream if r.op == BE_FLUSH and r.accepted >= since]

    async def first_tracker_op(self):
        """Cycle in which the tracker takes its next operation from the scheduler."""
        trk = self.dut.dut.u_be_sched.u_trk
        while True:
            await RisingEdge(self.dut.clk)
            if int(trk.o_trk_valid.value) and int(trk.i_trk_ready.value):
                return self.now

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

    A dropped Read whose fill has started keeps its slot until the fill is
    in the slot and the DMA engine is done with it, and one whose fill has
    not started is never filled, so no fill beat may be written to a freed
    slot (the data buffer's a_write_to_allocated) and every slot is free
    once RDY clears.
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
    third attempt, lands before a BE_FLUSH that the back end holds is timed out in the watchdog, and fails
    every attempt, which the tracker gives up with CSTS.CFS set. The timed-out drain keeps SHST at 01b
    until its late response. In the other rounds WD_TIMEOUT is longer than the back end's answer and shorter
    than the hold plus WD_TIMEOUT, so a watchdog armed by the tracker's answer after the back end's would
    expire: none may.
    """

    config = dict(watchdog=300_000)
    hold_cycles = 3500
    flush_timeout = 1000
    answer_timeout = 2500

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
        else:
            await self.fw.write(R.WD_TIMEOUT, self.answer_timeout)
        await self.fw.read_events()
        given_up = failures > WRITE_RETRIES
        self.p.dram.hold_writes(self.hold_cycles)
        self.info("line %d: CC.SHN 01b with DRAM writes held %d cycles, %d write failures of the level-1 line at "
                  "%#x%s", line, self.hold_cycles, failures, level1,
                  f", BE_FLUSH timed out after {self.flush_timeout} cycles" if flush_timeout else "")
        requested = await self.request_shutdown()

        # A timed-out drain leaves SHST at 01b, with the write-back already landed, until its late response
        if flush_timeout:
            fenced = 0
            while not fenced and self.now - requested < 40_000:
                await self.cycles(64)
                fenced = await self.fw.read(R.FENCED_COUNT)
            self.check(fenced == 1, f"line {line}: FENCED_COUNT {fenced} 40,000 cycles after CC.SHN, expected 1")
            shst = await self.shst()
            self.check(shst == 1, f"line {line}: SHST {shst:02b}b with the drain flush timed out, expected 01b")
            still = [lba for lba in inside if self.written_in_dram(lba)]
            self.check(not still, f"line {line}: drain flush timed out while DRAM still marks {len(still)} "
                       "deallocated blocks written")
            await self.cycles(self.flush_timeout)
            shst = await self.shst()
            self.check(shst == 1, f"line {line}: SHST {shst:02b}b {self.flush_timeout} cycles after the drain flush "
                       "timed out, expected 01b")
            self.info("line %d: drain flush timed out, SHST 01b, late response given", line)
            self.p.ftl.release_late()
        done = await self.wait_shst_done(40_000)
        waited = None if done is None else done - requested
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

        # The late response frees the fenced slot, and an answered drain leaves nothing armed
        if flush_timeout:
            fenced = await self.fw.read(R.FENCED_COUNT)
            self.check(fenced == 0, f"line {line}: FENCED_COUNT {fenced} after the late response, expected 0")
        else:
            await self.cycles(2 * self.answer_timeout)
            events = await self.fw.read_events()
            self.check("be_timeout" not in events, f"line {line}: be_timeout after the drain flush was answered")
        await self.fw.write(R.WD_TIMEOUT, WD_TIMEOUT_RESET)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        for index, (line, failures, flush_timeout) in enumerate(self.rounds):
            if index:
                await self.disable_and_enable((1,))
            await self.run_round(line, failures, flush_timeout)
        self.sb.final_check()


class DrainWatchdogTest(StopDrainTest):
    """Shutdown helpers for a drain flush that the back end answers late or never."""

    wd_timeout = 1000

    async def fence_drain(self, label):
        """CC.SHN with the drain's BE_FLUSH held back by the back end until the watchdog times it out.

        SHST must read 01b throughout and after the timeout. Returns the BE_FLUSH, or None.
        """
        await self.fw.write(R.WD_TIMEOUT, self.wd_timeout)
        await self.fw.read_events()
        self.p.ftl.inject("timeout", lambda req: req.op == BE_FLUSH)
        requested = await self.request_shutdown()
        timed_out = None
        states = set()
        while self.now - requested < 30_000:
            states.add(await self.shst())
            if "be_timeout" in await self.fw.read_events():
                timed_out = self.now
                break
            await self.cycles(32)
        flushes = self.drain_flushes(requested)
        self.info("%s: BE_FLUSH on slot %s accepted at %s, be_timeout seen at %s, SHST read %s", label,
                  flushes[0].slot if flushes else None, flushes[0].accepted if flushes else None, timed_out,
                  sorted(states))
        self.check(len(flushes) == 1, f"{label}: {len(flushes)} back-end flushes after CC.SHN, expected 1")
        self.check(timed_out is not None, f"{label}: no be_timeout within 30,000 cycles of CC.SHN")
        self.check(2 not in states, f"{label}: SHST read 10b although the back end never answered the drain flush")
        await self.cycles(3 * self.wd_timeout)
        shst = await self.shst()
        self.check(shst == 1, f"{label}: SHST {shst:02b}b {3 * self.wd_timeout} cycles after the drain flush timed "
                   "out, expected 01b")
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 1, f"{label}: FENCED_COUNT {fenced} after the drain flush timed out, expected 1")
        await self.fw.write(R.WD_TIMEOUT, WD_TIMEOUT_RESET)
        return flushes[0] if flushes else None

    def release(self, reqs):
        """Answer the given requests held back by a timeout fault, and no others."""
        for req in reqs:
            self.p.ftl.late_rsp.remove(req)
            req.fault = None
            req.due = self.now
            self.p.ftl.outstanding.append(req)
        self.p.ftl.wake.set()

    async def disable(self, label):
        """Clear CC.EN and wait for RDY to clear; SHST must read 00b then."""
        cleared = self.now
        await self.host.disable()
        waited = await self.host.wait_ready(False, 20_000)
        self.check(waited is not None, f"{label}: RDY not cleared within 20,000 cycles of clearing CC.EN")
        shst = await self.shst()
        self.info("%s: RDY cleared %s cycles after CC.EN was cleared, SHST %02b", label,
                  None if waited is None else self.now - cleared, shst)
        self.check(shst == 0, f"{label}: SHST {shst:02b}b after the controller reset, expected 00b")


# A full pending-deallocate table at CC.SHN with a watchdog shorter than the walker's work
@pyuvm.test()
class DrainWalkTimeTest(StopDrainTest):
    """A deallocate of 256 unaligned ranges fills the pending-deallocate table, and CC.SHN follows its CQE at
    once, with WD_TIMEOUT 2,000 and a back end that answers in 800 cycles. The walker needs longer than
    WD_TIMEOUT to empty the table before the drain's BE_FLUSH leaves, and none of that is back-end time. No
    be_timeout may be raised and no slot fenced, and SHST must read 10b only once the back end has answered
    the BE_FLUSH.
    """

    config = dict(watchdog=400_000, be_latency=800)
    NSID = 8
    RANGES = 256
    STEP = 1 << 24
    wd_timeout = 2000

    def build_phase(self):
        super().build_phase()
        self.namespaces[self.NSID] = Namespace(self.NSID, nsze=1 << 35, base=1 << 35, drb=1)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        steps = self.rng.sample(range((1 << 35) // self.STEP), self.RANGES)
        ranges = [(0, self.rng.randrange(1 << 17, 1 << 20), step * self.STEP + self.rng.randrange(1, 1 << 16))
                  for step in steps]
        exp = self.issue(1, self.dsm_cmd(1, self.NSID, ranges))
        await self.ring(1)
        await self.wait_done(40_000, [exp])
        entries = (await self.fw.read(R.TRK_STATUS)) >> 8 & 0x1FF
        await self.fw.write(R.WD_TIMEOUT, self.wd_timeout)
        await self.fw.read_events()
        self.info("%d-range deallocate done, %d table entries pending, CC.SHN 01b with WD_TIMEOUT %d", self.RANGES,
                  entries, self.wd_timeout)

        taken = cocotb.start_soon(self.first_tracker_op())
        requested = await self.request_shutdown()
        done = await self.wait_shst_done(100_000)
        flushes = self.drain_flushes(requested)
        answered = flushes[0].answered if flushes else None
        self.check(done is not None, "SHST not 10b within 100,000 cycles of CC.SHN")
        if not self.check(len(flushes) == 1, f"{len(flushes)} back-end flushes after CC.SHN, expected 1"):
            return
        walk = flushes[0].accepted - requested
        self.info("CC.SHN at %d, drain flush taken by the tracker at %s, its BE_FLUSH on the stream at %d, answered "
                  "at %s, SHST read 10b at %s", requested, taken.result() if taken.done() else None,
                  flushes[0].accepted, answered, done)
        self.check(walk > self.wd_timeout, f"the walker emptied the table {walk} cycles after CC.SHN, within "
                   f"WD_TIMEOUT {self.wd_timeout}, so the case is not reached")
        self.check(answered is not None, f"SHST read 10b at {done} before the back end answered the drain flush")
        events = await self.fw.read_events()
        self.check("be_timeout" not in events, f"be_timeout raised for the drain flush (events {sorted(events)})")
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 0, f"FENCED_COUNT {fenced} after the shutdown, expected 0")
        await self.fw.write(R.WD_TIMEOUT, WD_TIMEOUT_RESET)
        self.sb.final_check()


# A drain flush that the back end never answers leaves SHST at 01b until the controller reset
@pyuvm.test()
class DrainNoResponseTest(DrainWatchdogTest):
    """The back end never answers the drain's BE_FLUSH. The watchdog times it out, and SHST stays 01b with the
    slot fenced. Clearing CC.EN then clears RDY with the slot still fenced, and SHST reads 00b. The late
    response of that drain, given while the next shutdown's drain waits for its own response, frees the
    fenced slot and must not end the next shutdown.
    """

    config = dict(watchdog=300_000)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        await self.fence_drain("first shutdown")
        await self.disable("first shutdown")
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 1, f"FENCED_COUNT {fenced} after the controller reset, expected 1")

        self.info("enable, then a second shutdown whose drain flush the back end holds")
        first_late = list(self.p.ftl.late_rsp)
        self.host.forget_queues()
        await self.bring_up(queues=(1,), depth=64, program_tables=False)
        self.p.ftl.inject("timeout", lambda req: req.op == BE_FLUSH)
        requested = await self.request_shutdown()
        while not self.drain_flushes(requested) and self.now - requested < 5_000:
            await self.cycles(16)
        await self.cycles(1000)
        self.info("late response of the first drain flush given")
        self.release(first_late)
        await self.cycles(300)
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 0, f"FENCED_COUNT {fenced} after the first drain's late response, expected 0")
        shst = await self.shst()
        self.check(shst == 1, f"SHST {shst:02b}b after the first drain's late response, while the second drain "
                   "waits for its own, expected 01b")

        self.info("second drain flush answered")
        self.p.ftl.release_late()
        done = await self.wait_shst_done(5_000)
        self.check(done is not None, "SHST not 10b within 5,000 cycles of the second drain flush's response")
        self.sb.final_check()


# A timed-out drain flush completes the shutdown with its late response, and SLOT_RELEASE gives it up
@pyuvm.test()
class DrainLateResponseTest(DrainWatchdogTest):
    """The watchdog times out the drain's BE_FLUSH and SHST stays 01b. The back end then answers late, and SHST
    must read 10b. After a controller reset, a second timed-out drain flush is given up with SLOT_RELEASE, which
    frees its slot and leaves SHST at 01b until CC.EN is cleared.
    """

    config = dict(watchdog=300_000)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        flush = await self.fence_drain("first shutdown")
        self.info("late response of the drain flush given")
        released = self.now
        self.p.ftl.release_late()
        done = await self.wait_shst_done(5_000)
        self.check(done is not None, "SHST not 10b within 5,000 cycles of the drain flush's late response")
        if flush is not None and done is not None:
            self.info("late response at %s, SHST read 10b %d cycles after it was given", flush.answered,
                      done - released)
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 0, f"FENCED_COUNT {fenced} after the late response, expected 0")

        await self.disable_and_enable((1,))
        flush = await self.fence_drain("second shutdown")
        if flush is not None:
            self.info("SLOT_RELEASE of slot %d", flush.slot)
            await self.fw.write(R.SLOT_RELEASE, flush.slot)
        self.p.ftl.late_rsp.clear()
        await self.cycles(1000)
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 0, f"FENCED_COUNT {fenced} after SLOT_RELEASE, expected 0")
        shst = await self.shst()
        self.check(shst == 1, f"SHST {shst:02b}b after SLOT_RELEASE of the timed-out drain flush, expected 01b")
        await self.disable("second shutdown")
        self.sb.final_check()


# A format started once the shutdown's drain flush is on its way is refused
@pyuvm.test()
class FormatShutdownTest(StopDrainTest):
    """Firmware writes FMT_CTRL.START for namespace 5 as soon as the drain's BE_FLUSH of a shutdown is on the
    stream. The format must end with ERROR 3 and send no BE_DEALLOC or hint record, and SHST must still read
    10b. After a controller reset the same format runs.
    """

    config = dict(watchdog=300_000)
    NSID = 5

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        await self.fw.write64(R.FMT_SLBA_LO, 0)
        await self.fw.write64(R.FMT_NLB_LO, 0)
        hints = len(self.p.ftl.hints)
        requested = await self.request_shutdown()
        while not self.drain_flushes(requested) and self.now - requested < 5_000:
            await self.cycles(1)
        flushes = self.drain_flushes(requested)
        if not self.check(len(flushes) == 1, f"{len(flushes)} back-end flushes within 5,000 cycles of CC.SHN"):
            return
        await self.fw.write(R.FMT_CTRL, self.NSID | R.FMT_START)
        started = self.now
        error = None
        while self.now - started < 5_000:
            status = await self.fw.read(R.FMT_STATUS)
            if status & R.FMT_DONE and not status & R.FMT_BUSY:
                error = status >> R.FMT_ERROR_SHIFT & 3
                break
            await self.cycles(8)
        self.info("START written %d cycles after the drain's BE_FLUSH was taken, ERROR %s", started - flushes[0].accepted,
                  error)
        self.check(error == 3, f"format started during the shutdown ended with ERROR {error}, expected 3")
        done = await self.wait_shst_done(40_000)
        self.check(done is not None, "SHST not 10b within 40,000 cycles of CC.SHN")
        await self.cycles(500)
        late = [(r.glba, r.nblocks) for r in self.p.ftl.stream if r.op == BE_DEALLOC and r.accepted > flushes[0].accepted]
        self.check(not late, f"BE_DEALLOC {late} after the drain's BE_FLUSH")
        sent = self.p.ftl.hints[hints:]
        self.check(not sent, f"{len(sent)} hint records sent for the refused format")

        self.info("controller reset, then the same format")
        await self.disable_and_enable((1,))
        mark = len(self.p.ftl.stream)
        error = await self.fw.format_namespace(self.NSID)
        expect, pieces = self.model.format_namespace(self.NSID, 0, 0)
        self.check(error == expect, f"format after the controller reset: ERROR {error}, model gives {expect}")
        seen = [(r.glba, r.nblocks) for r in self.p.ftl.stream[mark:] if r.op == BE_DEALLOC]
        self.check(seen == [(g, n) for g, _, n in pieces], f"format after the controller reset: deallocates {seen}, "
                   f"model gives {[(g, n) for g, _, n in pieces]}")
        self.sb.final_check()
