"""Format pieces whose deallocates wait on the back end at a hard reset"""

import warnings

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from cocotb_top import BITMAP_BASE, NvmeTest
from env import regmap as R
from env.firmware import Namespace
from env.streams import BE_DEALLOC, BE_READ

warnings.filterwarnings("ignore", category=DeprecationWarning)

PIECE = R.FMT_PIECE_BLOCKS


@pyuvm.test()
class FormatResetTest(NvmeTest):
    """A format of four pieces whose back end takes two deallocates, then a hard reset with DRAM kept.

    Pieces whose BE_DEALLOC the back end accepted read as deallocated after the reset, and the
    later pieces keep their contents, so a written block of the third piece returns its data from
    the back end. The level 3 bits of the held pieces must still be set in DRAM at the reset.
    """

    config = dict(watchdog=300_000)
    NSID = 8
    ACCEPTED = 2
    HOLD_CYCLES = 300

    def pieces(self, ns):
        return [(slba, min(PIECE, ns.nsze - slba)) for slba in range(0, ns.nsze, PIECE)]

    def level3_bit(self, glba):
        """Whether the level 3 bit of a global block is set in DRAM."""
        index = glba >> 24
        byte = self.p.dram.mem.read(BITMAP_BASE + 32 * (index >> 8) + (index & 0xFF) // 8, 1)[0]
        return bool(byte >> (index & 7) & 1)

    async def hold_after(self, count):
        """Let the back end take count deallocate requests, then hold be_req_ready low.

        The sink applies a pause one cycle late, so the ready input is also driven low at the falling
        edge of every cycle after the last allowed request is taken.
        """
        dut = self.dut
        taken = 0
        while not self.released:
            await FallingEdge(dut.clk)
            if self.released:
                break
            if taken >= count:
                dut.be_req_ready.value = 0
                continue
            if int(dut.be_req_valid.value) and int(dut.be_req_ready.value) and int(dut.be_req_op.value) == BE_DEALLOC:
                taken += 1
                if taken == count:
                    self.p.ftl.req.pause = True
                    self.held_from = self.now + 1

    async def read_blocks(self, ns, lbas):
        """Read each block alone; returns the back-end reads of those blocks."""
        mark = len(self.p.ftl.stream)
        exps = [self.issue(1, *self.read_cmd(1, ns.nsid, lba, 1)) for lba in lbas]
        await self.ring(1)
        await self.wait_done(40_000, exps)
        return {r.glba - ns.base for r in self.p.ftl.stream[mark:] if r.op == BE_READ}

    async def body(self):
        ns = Namespace(self.NSID, nsze=3 * PIECE + 100, base=1 << 33, drb=1)
        self.namespaces[self.NSID] = ns
        await self.bring_up(queues=(1,), depth=64)
        pieces = self.pieces(ns)
        written = [slba + offset for slba, _ in pieces for offset in (40, 77)]
        self.info("namespace %d: %d blocks at global block %#x in %d pieces, writes to LBAs %s", ns.nsid, ns.nsze,
                  ns.base, len(pieces), [hex(lba) for lba in written])
        exps = [self.issue(1, *self.write_cmd(1, ns.nsid, lba, 1)) for lba in written]
        await self.ring(1)
        await self.wait_done(40_000, exps)
        self.check(await self.fw.flush_bitmap(), "tracker FLUSH after the writes did not finish")
        held = [lba for lba in written if lba >= pieces[self.ACCEPTED][0]]
        self.check(all(self.level3_bit(ns.base + lba) for lba in written),
                   "level 3 bits of the written blocks not set in DRAM after the FLUSH")

        self.info("format of the whole namespace, back end takes %d deallocates and then holds its ready low",
                  self.ACCEPTED)
        self.released = False
        self.held_from = None
        hold = cocotb.start_soon(self.hold_after(self.ACCEPTED))
        mark = len(self.p.ftl.stream)
        await self.fw.write64(R.FMT_SLBA_LO, 0)
        await self.fw.write64(R.FMT_NLB_LO, 0)
        await self.fw.write(R.FMT_CTRL, ns.nsid | R.FMT_START)
        begin = self.now
        while self.held_from is None and self.now - begin < 5_000:
            await self.cycles(8)
        if not self.check(self.held_from is not None, f"back end took fewer than {self.ACCEPTED} deallocates"):
            return
        await self.cycles(self.HOLD_CYCLES - (self.now - self.held_from))
        taken = [(r.glba - ns.base, r.nblocks) for r in self.p.ftl.stream[mark:] if r.op == BE_DEALLOC]
        want = [(slba, n) for slba, n in pieces[:self.ACCEPTED]]
        self.check(taken == want, f"deallocates taken before the hold {taken}, expected {want}")
        status = await self.fw.read(R.FMT_STATUS)
        self.check(status & R.FMT_BUSY, f"FMT_STATUS {status:#x} with deallocates held, BUSY expected")
        cleared = [hex(lba) for lba in held if not self.level3_bit(ns.base + lba)]
        self.info("%d cycles after the hold began: level 3 bits of held written blocks cleared in DRAM: %s",
                  self.now - self.held_from, cleared or "none")
        self.check(not cleared, f"level 3 bits of LBAs {cleared} cleared in DRAM before their deallocate was "
                   "accepted")

        self.info("hard reset with DRAM and back-end contents kept, then BITMAP_BASE, RELOAD and enable")
        ready_high = await self.hard_reset()
        self.released = True
        await hold
        self.p.ftl.req.pause = False
        self.check(not ready_high, f"ready asserted while rst_n was low: {sorted(ready_high)}")
        self.host.forget_queues()
        self.fw.stop()
        self.next_cid = {}
        for slba, n in pieces[:self.ACCEPTED]:
            self.model.deallocate_range(ns, slba, n)
        await self.bring_up(queues=(1,), depth=64, reload=True)

        self.info("reads of every written block: pieces 1 and 2 fill, pieces 3 and 4 return the written data")
        back_end = await self.read_blocks(ns, written)
        missing = [hex(lba) for lba in held if lba not in back_end]
        self.info("back-end reads of %d written blocks in the held pieces: %d, of the others: %d", len(held),
                  len(held) - len(missing), len(back_end - set(held)))
        self.check(not missing, f"written blocks {missing} of the held pieces read without a back-end read")

        self.info("the same format again deallocates every piece")
        error = await self.fw.format_namespace(ns.nsid)
        expect, _ = self.model.format_namespace(ns.nsid)
        self.check(error == expect, f"repeated format ERROR {error}, model gives {expect}")
        await self.read_blocks(ns, written)
        self.sb.final_check()
