"""Controller reset under large reads"""

import random
import warnings

import pyuvm

from cocotb_top import NvmeTest
from env import regmap as R
from env.axi_mem import ready_pattern
from model import OP_READ, rw_sqe

warnings.filterwarnings("ignore", category=DeprecationWarning)

LARGE_BLOCKS = 256
SMALL_LBAS = 512


# CC.EN cleared while 4 KiB and 128 KiB reads stream to the host
@pyuvm.test()
class DisableLargeReadTest(NvmeTest):
    """A controller reset while many Read units have their data in the slot and wait for the host.

    The host write channel is held back at random, so the back end runs ahead of
    the DMA engine and slots queue with data that the engine has still to read.
    """

    config = dict(watchdog=600_000)
    large_per_queue = 2
    small_per_queue = 8
    w_busy = 40

    def large_read(self, qid, slba):
        ns = self.namespaces[1]
        length = LARGE_BLOCKS * ns.block_bytes
        buf, _, prp2, lists = self.host.build_prp(length, 0)
        self.host.fill(buf, b"\x5a" * length)
        return rw_sqe(OP_READ, self.cid(qid), 1, slba, LARGE_BLOCKS, buf, prp2), lists

    def issue_reads(self, queues, large_lbas, small_lbas):
        exps = []
        for qid in queues:
            for index in range(self.large_per_queue + self.small_per_queue):
                if index % 5 == 0 and large_lbas:
                    sqe, lists = self.large_read(qid, large_lbas.pop())
                else:
                    sqe, lists = self.read_cmd(qid, 2, small_lbas.pop(), 1)
                exps.append(self.issue(qid, sqe, lists))
        return exps

    async def body(self):
        queues = tuple(range(1, 9))
        large_count = len(queues) * self.large_per_queue
        self.info("format: %d commands of 128 KiB in namespace 1, %d blocks of 4 KiB in namespace 2",
                  2 * large_count, SMALL_LBAS)
        self.preformat(1, range(2 * large_count * LARGE_BLOCKS), lambda lba: lba.to_bytes(4, "little") * 128)
        self.preformat(2, range(SMALL_LBAS), lambda lba: (lba | 1 << 20).to_bytes(4, "little") * 1024)
        await self.bring_up(queues=queues, depth=32, reload=True)

        large_lbas = [LARGE_BLOCKS * k for k in range(2 * large_count)]
        small_lbas = list(range(SMALL_LBAS))
        self.rng.shuffle(large_lbas)
        self.rng.shuffle(small_lbas)

        # Hold the host write channel back so that sent data trails the back end
        self.info("host W channel held back %d%% of cycles", self.w_busy)
        self.p.host_mem.w.set_pause_generator(ready_pattern(random.Random(self.rng.random()), self.w_busy))

        self.info("%d reads of 128 KiB and %d of 4 KiB on %d queues", large_count,
                  len(queues) * self.small_per_queue, len(queues))
        exps = self.issue_reads(queues, large_lbas, small_lbas)
        for qid in queues:
            await self.ring(qid)

        # Wait until data has streamed for a while and the back end is still busy
        start = self.now
        while self.now - start < 60_000 and len(self.env.latency.data_bursts) < 800:
            await self.cycles(100)
        answered = sum(1 for r in self.p.ftl.answered if r.answered >= start)
        self.info("clearing CC.EN after %d data bursts to the host, %d back-end reads answered, %d outstanding",
                  len(self.env.latency.data_bursts), answered, len(self.p.ftl.outstanding))
        self.check(len(self.env.latency.data_bursts) >= 800, "reads did not stream 800 bursts within 60,000 cycles")
        self.check(answered * 8 > len(self.env.latency.data_bursts),
                   "back end not ahead of the host writes when CC.EN was cleared")
        self.check(any(e.completed is None for e in exps), "every read completed before CC.EN was cleared")
        cleared = self.now
        await self.host.disable()

        waited = await self.host.wait_ready(False, 80_000)
        self.check(waited is not None, "RDY not cleared within 80,000 cycles of clearing CC.EN")
        last_rsp = max([r.answered for r in self.p.ftl.answered] + [cleared])
        self.info("RDY cleared %d cycles after CC.EN cleared, %d after the last back-end response",
                  self.now - cleared, self.now - last_rsp)
        self.check(self.p.host_mem.outstanding_reads == 0, "host reads still outstanding after RDY cleared")
        self.check(not self.p.ftl.outstanding, "back-end requests still outstanding after RDY cleared")
        slots = await self.fw.read(R.SLOTS_IN_USE)
        self.check(slots == 0, f"SLOTS_IN_USE {slots} after the controller reset, expected 0")
        dropped = self.sb.drop_outstanding()
        self.info("%d of %d reads completed before the reset, %d dropped", len(exps) - len(dropped), len(exps),
                  len(dropped))

        self.info("CC.EN set again, queues created again, the same mix read to completion")
        # Clear the pause flag too, since removing the generator can leave it set
        self.p.host_mem.w.clear_pause_generator()
        self.p.host_mem.w.pause = False
        self.host.forget_queues()
        await self.bring_up(queues=queues, depth=32, program_tables=False)
        large_lbas = [LARGE_BLOCKS * k for k in range(2 * large_count)]
        small_lbas = list(range(SMALL_LBAS))
        self.rng.shuffle(large_lbas)
        self.rng.shuffle(small_lbas)
        exps = self.issue_reads(queues, large_lbas, small_lbas)
        for qid in queues:
            await self.ring(qid)
        await self.wait_done(200_000, exps)
        self.sb.final_check()
