"""Controller reset and shutdown: slots under fill, the drain flush and the bitmap at SHST 10b"""

import warnings

import pyuvm

from cocotb_top import NvmeTest
from env import regmap as R
from env.streams import BE_FLUSH
from model import OP_WRITE_ZEROES, rw_sqe

warnings.filterwarnings("ignore", category=DeprecationWarning)

CC_IO_SIZES = 6 << 16 | 4 << 20
CC_SHN_NORMAL = 1 << 14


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
