"""Controller reset with every slot held by a filled Read"""

import warnings

import cocotb
import pyuvm

from cocotb_top import NvmeTest
from env import regmap as R
from env.firmware import Namespace
from env.ports import AxiPortMonitor

warnings.filterwarnings("ignore", category=DeprecationWarning)

READS_PER_QUEUE = 32
TARGET = 5000
CLEAR_AFTER = (3000, 6000)
RDY_TIMEOUT = 60_000


# 32 Reads of never-written 4 KiB blocks on every queue, CC.EN cleared while the fills hold every slot
@pyuvm.test()
class ResetFilledReadsTest(NvmeTest):
    config = dict(watchdog=400_000)

    def build_phase(self):
        super().build_phase()
        self.namespaces = {1: Namespace(1, nsze=1 << 20, base=0, lbads4k=True, drb=1)}

    async def body(self):
        queues = tuple(range(1, min(128, self.cfg.queues - 1) + 1))
        count = min(len(queues) * READS_PER_QUEUE, self.cfg.tags)
        ns = self.namespaces[1]
        await self.bring_up(queues=queues, depth=64, vectors=len(queues) + 2, parallel=8)
        host = AxiPortMonitor(self.dut, self.dut.clk, self.p.cycles, "host_axi")
        dram = AxiPortMonitor(self.dut, self.dut.clk, self.p.cycles, "dram_axi")
        host.start()
        dram.start()

        # Issue distinct never-written blocks, one doorbell a queue
        lbas = self.rng.sample(range(ns.nsze), count)
        exps = []
        for index, lba in enumerate(lbas):
            qid = queues[index % len(queues)]
            sqe, lists = self.read_cmd(qid, 1, lba, 1)
            exps.append(self.issue(qid, sqe, lists))
        self.info("%d Reads of never-written 4 KiB blocks, %d on each of %d queues", count,
                  count // len(queues), len(queues))
        rings = [cocotb.start_soon(self.ring(qid)) for qid in queues]
        for ring in rings:
            await ring
        delay = self.rng.randint(*CLEAR_AFTER)
        await self.cycles(delay)

        # The case needs most Reads in flight and every slot held
        in_flight = sum(e.completed is None for e in exps)
        slots = await self.fw.read(R.SLOTS_IN_USE)
        self.info("%d cycles after the doorbells: %d of %d Reads in flight, %d of %d slots in use, %d back-end "
                  "requests sent", delay, in_flight, count, slots, self.cfg.slots, len(self.p.ftl.stream))
        self.check(2 * in_flight > count, f"only {in_flight} of {count} Reads in flight when CC.EN was cleared")
        self.check(slots == self.cfg.slots, f"{slots} of {self.cfg.slots} slots in use when CC.EN was cleared")

        # Clear CC.EN and wait for RDY
        clear = self.now
        await self.host.disable()
        self.info("CC.EN cleared at cycle %d", clear)
        rdy_clear = None
        report = clear + 2000
        while self.now - clear < RDY_TIMEOUT:
            if not (await self.host.read32(R.CSTS)) & 1:
                rdy_clear = self.now
                break
            await self.cycles(16)
            if self.now >= report:
                report += 2000
                self.info("RDY still set %d cycles after the CC write, %d Reads without a CQE", self.now - clear,
                          sum(e.completed is None for e in exps))
        if not self.check(rdy_clear is not None, f"RDY still set {RDY_TIMEOUT} cycles after the CC write"):
            return

        # Nothing may be outstanding at any port once RDY reads clear
        answered = [r.answered for r in self.p.ftl.answered if r.answered is not None]
        last_rsp = max(answered, default=None)
        start = clear if last_rsp is None else max(clear, last_rsp)
        self.info("RDY clear %d cycles after the CC write, last back-end response %s, %d cycles after the later of the "
                  "two (target %d)", rdy_clear - clear,
                  "none" if last_rsp is None else f"{clear - last_rsp} cycles before the CC write",
                  rdy_clear - start, TARGET)
        self.check(rdy_clear - start <= TARGET, f"RDY clear {rdy_clear - start} cycles after the later of the CC "
                   f"write and the last back-end response, target {TARGET}")
        for name, port in (("host", host), ("DRAM", dram)):
            self.check(port.reads_outstanding == 0 and port.writes_outstanding == 0,
                       f"{name} port: {port.reads_outstanding} reads and {port.writes_outstanding} writes outstanding "
                       "when RDY read clear")
        self.check(not self.p.ftl.outstanding, f"{len(self.p.ftl.outstanding)} back-end requests outstanding when RDY "
                   "read clear")

        # The block stays quiet
        await self.cycles(2000)
        late = [item for port in (host, dram) for item in port.ar + port.aw if item[0] > rdy_clear]
        self.check(not late, f"{len(late)} AXI requests after RDY read clear, first at cycle {late[0][0] if late else 0}")
        dropped = self.sb.drop_outstanding()
        self.info("%d Reads completed, %d dropped without a CQE", count - len(dropped), len(dropped))
        self.sb.final_check()
