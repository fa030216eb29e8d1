"""Front-end tests: SQE fetch return order and the command ramp"""

import warnings

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from cocotb_top import NvmeTest
from model import SUCCESS, status_name

warnings.filterwarnings("ignore", category=DeprecationWarning)

# Rate that every front-end stage must keep while it has work: one command every two cycles,
# the rate of SQEs on the 256-bit read channel
STAGE_RATE = 0.5

# Streams from the SQE return to the back-end request, in pipeline order: label, valid, transfer.
# A stream whose transfer is a pulse with no ready names no valid.
STAGES = [
    ("SQE hand-off to the command table", "sqe_valid", "sqe_valid & sqe_ready"),
    ("tag and key insert", "u_cmd_table.s1_valid_r", "u_cmd_table.s1_move"),
    ("validation", "u_cmd_table.check_valid", "u_cmd_table.check_valid & u_cmd_table.check_ready_out"),
    ("dispatch queue", "disp_valid", "disp_valid & disp_ready"),
    ("unit split", "u_be_sched.u_ctl.o_unit_valid",
     "u_be_sched.u_ctl.o_unit_valid & u_be_sched.u_lookahead.o_unit_ready"),
    ("tracker lookup", "u_be_sched.u_lookahead.o_lk_valid",
     "u_be_sched.u_lookahead.o_lk_valid & u_be_sched.u_lookahead.i_lk_ready"),
    ("lookup answer", None, "u_be_sched.u_lookahead.i_lk_rsp_valid"),
    ("slot bind", "u_be_sched.u_lookahead.head_valid & ~u_be_sched.u_lookahead.head_none",
     "u_be_sched.u_lookahead.bind_fire"),
    ("tracker operation", "u_be_sched.u_trk.o_trk_valid",
     "u_be_sched.u_trk.o_trk_valid & u_be_sched.u_trk.i_trk_ready"),
    ("back-end request", "o_be_req_valid", "o_be_req_valid & i_be_req_ready"),
]


def resolve(root, path):
    handle = root
    for part in path.split("."):
        handle = getattr(handle, part)
    return handle


class StageProbe:
    """Per-cycle valid and transfer counts of the front-end streams."""

    def __init__(self, top):
        self.stages = []
        for label, valid, xfer in STAGES:
            self.stages.append((label, self._term(top, valid), self._term(top, xfer)))
        self.valid_cycles = [0] * len(STAGES)
        self.transfers = [[] for _ in STAGES]
        self.running = False

    @staticmethod
    def _term(top, expr):
        if expr is None:
            return None
        factors = []
        for part in expr.split("&"):
            part = part.strip()
            inverted = part.startswith("~")
            factors.append((resolve(top, part.lstrip("~")), inverted))
        return factors

    @staticmethod
    def _value(term):
        for handle, inverted in term:
            bit = int(handle.value) & 1
            if bit == inverted:
                return 0
        return 1

    async def run(self, clock, cycles):
        self.running = True
        edge = RisingEdge(clock)
        while self.running:
            await edge
            now = cycles.now
            for index, (_label, valid, xfer) in enumerate(self.stages):
                if valid is not None and self._value(valid):
                    self.valid_cycles[index] += 1
                if self._value(xfer):
                    self.transfers[index].append(now)

    def results(self):
        """Per stage: label, transfers, rate while offered work, and rate over its span."""
        rows = []
        for index, (label, valid, _xfer) in enumerate(self.stages):
            times = self.transfers[index]
            count = len(times)
            offered = count / self.valid_cycles[index] if valid is not None and self.valid_cycles[index] else None
            span = (count - 1) / (times[-1] - times[0]) if count > 1 and times[-1] > times[0] else None
            rows.append((label, count, offered, span))
        return rows


class FrontendTest(NvmeTest):
    """Bring-up and helpers for the front-end tests."""

    async def spread_reads(self, queues, per_queue, stride=256):
        """Queue reads on namespace 2 whose blocks each sit in a level-0 bitmap line of their own."""
        lbas = [index * stride for index in range(len(queues) * per_queue)]
        self.preformat(2, lbas, lambda lba: lba.to_bytes(4, "little") * 1024)
        await self.bring_up(queues=queues, depth=64, vectors=max(queues) + 2, reload=True, parallel=8)
        exps = []
        for position, qid in enumerate(queues):
            for index in range(per_queue):
                lba = lbas[position * per_queue + index]
                sqe, lists = self.read_cmd(qid, 2, lba, 1)
                exps.append(self.issue(qid, sqe, lists))
        return exps


# Burst of 128 SQEs from 16 queues, every lookup a cold miss
@pyuvm.test()
class FrontendBurstTest(FrontendTest):
    config = dict(watchdog=400_000)

    async def body(self):
        queues = tuple(range(1, 17))
        exps = await self.spread_reads(queues, 8)
        await self.cycles(2000)
        probe = StageProbe(self.dut.dut)
        task = cocotb.start_soon(probe.run(self.dut.clk, self.p.cycles))
        self.info("16 queues x 8 reads on cold bitmap lines, doorbells back to back")
        for qid in queues:
            await self.ring(qid)
        if not await self.wait_done(200_000, exps):
            probe.running = False
            return
        probe.running = False
        await task
        self.check(all(e.status == SUCCESS for e in exps), "a burst read did not complete with success")

        # Every unit must reach the back end, so every stage carries the whole burst
        for label, count, offered, span in probe.results():
            offered_text = f"{offered:.3f}" if offered is not None else "n/a"
            span_text = f"{span:.3f}" if span is not None else "n/a"
            self.info("stage %-36s %4d transfers, %s a cycle while offered, %s over its span",
                      label, count, offered_text, span_text)
            self.check(count >= len(exps), f"{label}: {count} transfers for {len(exps)} commands")
            if offered is not None:
                self.check(offered >= STAGE_RATE,
                           f"{label}: {offered:.3f} transfers a cycle while offered, under {STAGE_RATE}")

        # The ramp as a whole: last SQE hand-off to last back-end request
        sqe_times = probe.transfers[0]
        be_times = probe.transfers[-1]
        ramp = (len(be_times) - 1) / max(1, be_times[-1] - be_times[0])
        self.info("back-end requests: %d in %d cycles (%.3f a cycle), last one %d cycles after the last SQE",
                  len(be_times), be_times[-1] - be_times[0], ramp, be_times[-1] - sqe_times[-1])
        self.sb.final_check()


# SQEs of one queue in two host reads that return in reverse order
@pyuvm.test()
class FetchOrderTest(FrontendTest):
    config = dict(watchdog=300_000)

    async def body(self):
        queues = (1, 2, 3)
        await self.bring_up(queues=queues, depth=64, vectors=8)
        mem = self.p.host_mem

        # Delay the first host read of queue 1 so that its second read and the other queues pass it
        sq = self.host.sqs[1]
        first_page = sq.base
        delayed = []

        def delay(addr, length):
            if addr == first_page and not delayed:
                delayed.append(addr)
                return 1500
            return 0

        mem.read_delay = delay
        await self.fw.write(0x1FF0, 2)
        self.info("burst of 4 SQEs a pick, so queue 1 needs two reads for its 8 SQEs")
        exps = {qid: [] for qid in queues}
        for qid in queues:
            for index in range(8):
                sqe, lists = self.read_cmd(qid, 1, 64 * qid + 8 * index, 8)
                exps[qid].append(self.issue(qid, sqe, lists))
        order = []
        table = self.dut.dut

        async def watch():
            edge = RisingEdge(self.dut.clk)
            while True:
                await edge
                if int(table.sqe_valid.value) and int(table.sqe_ready.value):
                    raw = int(table.sqe.value)
                    order.append((raw >> 512 & 0xFF, raw >> 16 & 0xFFFF, self.now))

        watcher = cocotb.start_soon(watch())
        for qid in queues:
            await self.ring(qid)
        await self.wait_done(100_000, [e for items in exps.values() for e in items])
        watcher.cancel()
        mem.read_delay = lambda addr, length: 0
        self.check(bool(delayed), "the first read of queue 1 was never delayed")

        # Queue 1's SQEs reach the command table in CID order, after queues 2 and 3 have passed them
        per_queue = {qid: [cid for q, cid, _ in order if q == qid] for qid in queues}
        for qid in queues:
            expect = [e.sqe.cid for e in exps[qid]]
            self.check(per_queue[qid] == expect, f"queue {qid} SQEs in CID order {per_queue[qid]}, expected {expect}")
        first_q1 = min(t for q, _, t in order if q == 1)
        last_other = max(t for q, _, t in order if q != 1)
        self.check(first_q1 > last_other, "queue 1 SQEs did not wait for the delayed read while others passed")
        self.info("queue 1 SQEs taken from cycle %d, other queues done by cycle %d", first_q1, last_other)
        for qid in queues:
            bad = [e for e in exps[qid] if e.status != SUCCESS]
            self.check(not bad, f"queue {qid}: {len(bad)} reads failed, first {status_name(bad[0].status) if bad else ''}")
        self.sb.final_check()


class HeldFetchTest(FrontendTest):
    """One SQ with three fetches of eight: the first read delayed, the others held behind it."""

    QID = 7

    async def three_fetches(self, delay_first, error_second=False):
        await self.bring_up(queues=(self.QID,), depth=64, vectors=10)
        await self.fw.read_events()
        mem = self.p.host_mem
        base = self.host.sqs[self.QID].base
        mem.read_delay = lambda addr, length: delay_first if addr == base else 0
        if error_second:
            mem.read_error = lambda addr, length: addr == base + 512
        self.handed = []
        table = self.dut.dut

        async def watch():
            edge = RisingEdge(self.dut.clk)
            while True:
                await edge
                if int(table.sqe_valid.value) and int(table.sqe_ready.value):
                    self.handed.append((int(table.sqe.value) >> 16 & 0xFFFF, self.now))

        self.watcher = cocotb.start_soon(watch())
        exps = []
        for index in range(24):
            sqe, lists = self.read_cmd(self.QID, 1, 256 + 8 * index, 8)
            exps.append(self.issue(self.QID, sqe, lists))
        await self.ring(self.QID)
        return exps

    def restore(self):
        self.watcher.cancel()
        self.p.host_mem.read_delay = lambda addr, length: 0
        self.p.host_mem.read_error = lambda addr, length: False

    async def sq_busy(self):
        return (await self.fw.read(0x1000 + 16 * self.QID + 0xC)) >> 1 & 1

    async def disable_and_wait(self, label):
        await self.host.disable()
        start = self.now
        cleared = await self.host.wait_ready(False, 60_000)
        self.check(cleared is not None, f"{label}: RDY not cleared within 60,000 cycles of clearing CC.EN")
        last_rsp = max([r.answered for r in self.p.ftl.answered] + [start])
        self.info("%s: RDY cleared %d cycles after CC.EN cleared, %d after the last back-end response",
                  label, self.now - start, self.now - last_rsp)
        self.check(self.now - last_rsp <= 5000, f"{label}: RDY cleared {self.now - last_rsp} cycles after "
                   "the last back-end response, target 5,000")
        self.check(self.p.host_mem.outstanding_reads == 0, f"{label}: host reads outstanding after RDY cleared")


# A failed fetch read between two good reads of one SQ, returned last, failed, first
@pyuvm.test()
class FetchErrorOrderTest(HeldFetchTest):
    config = dict(watchdog=300_000)

    async def body(self):
        exps = await self.three_fetches(1000, error_second=True)
        first, second, third = exps[:8], exps[8:16], exps[16:]
        await self.wait_done(60_000, first + third)
        self.restore()
        await self.cycles(500)
        self.check(all(e.completed is None for e in second), "an SQE of the failed fetch completed")
        handed = [cid for cid, _ in self.handed]
        expect = [e.sqe.cid for e in first + third]
        self.check(handed == expect, f"SQEs handed over as CIDs {handed}, expected {expect}")
        self.check(all(e.status == SUCCESS for e in first + third), "a command of a good fetch failed")
        head = (await self.fw.read(0x1000 + 16 * self.QID + 0xC)) >> 16
        self.check(head == 24, f"SQ head {head} after all three fetches, expected 24")
        csts = await self.host.read32(0x1C)
        self.check(csts >> 1 & 1 == 1, "CSTS.CFS not set by the failed fetch")
        events = await self.fw.read_events()
        self.check("host_fetch_err" in events, f"SQE fetch error not reported (events {sorted(events)})")
        self.check(await self.sq_busy() == 0, "BUSY still set after the failed fetch")
        for exp in second:
            self.sb.expected.pop((exp.sqid, exp.cid), None)
            self.model.retire(exp)
        await self.disable_and_wait("after the failed fetch")
        self.sb.final_check()


# CC.EN cleared while the later fetches of an SQ are held behind its first
@pyuvm.test()
class FetchResetHeldTest(HeldFetchTest):
    config = dict(watchdog=300_000)

    async def body(self):
        exps = await self.three_fetches(2000)
        await self.cycles(900)
        self.check(not self.handed, f"{len(self.handed)} SQEs handed over before the first read returned")
        self.info("clearing CC.EN with the second and third fetches held behind the first")
        await self.disable_and_wait("held fetches")
        self.restore()
        self.check(not self.handed, f"{len(self.handed)} SQEs of dropped fetches reached the command table")
        self.check(all(e.completed is None for e in exps), "a command of a dropped fetch completed")
        self.sb.drop_outstanding()
        self.host.forget_queues()
        self.info("enabling again and reading through a new SQ")
        await self.bring_up(queues=(1,), depth=64, program_tables=False)
        exp = await self.rw(1, "r", 1, 64, 8)
        self.check(exp.status == SUCCESS, f"read after the controller reset ended with {status_name(exp.status)}")
        self.sb.final_check()
