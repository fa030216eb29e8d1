"""Front-end tests: SQE fetch return order and the command ramp"""

import struct
import warnings

import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge

from cocotb_top import NvmeTest
from env import regmap as R
from model import ABORT_REQUESTED, CID_CONFLICT, INVALID_OPCODE, SUCCESS, Sqe, status_name

warnings.filterwarnings("ignore", category=DeprecationWarning)

# Opcode outside the NVM command set, failed at decode
BAD_OPCODE = 0x7E

# Admin opcode that the firmware model answers with Invalid Command Opcode
ADMIN_GET_LOG = 0x02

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
    # The queue's own rate: dispatches in cycles in which the scheduler is ready and the queue
    # holds a command
    ("dispatch queue supply", "disp_ready & ~u_cmd_table.queue_idle", "disp_valid & disp_ready"),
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

    def watch_fetches(self, qids):
        """Record the cycle and SQ of every host read that lands in one of the given SQs."""
        fetches = []

        def hook(addr, length, arid, cycle):
            for qid in qids:
                sq = self.host.sqs[qid]
                if sq.base <= addr < sq.base + 64 * sq.depth:
                    fetches.append((cycle, qid, length // 64))

        self.p.host_mem.read_hooks.append(hook)
        return fetches, hook

    def watch_handoff(self):
        """Record (SQID, CID, cycle) of every SQE taken by the command table."""
        handed = []
        top = self.dut.dut

        async def watch():
            edge = RisingEdge(self.dut.clk)
            while True:
                await edge
                if int(top.sqe_valid.value) and int(top.sqe_ready.value):
                    raw = int(top.sqe.value)
                    handed.append((raw >> 512 & 0xFF, raw >> 16 & 0xFFFF, self.now))

        return handed, cocotb.start_soon(watch())

    async def advance(self, qids, count):
        """Move the fetch pointer of each SQ on by count entries with commands that fail at decode."""
        exps = []
        for qid in qids:
            for _ in range(count):
                exps.append(self.issue(qid, Sqe(BAD_OPCODE, self.cid(qid), nsid=1)))
            await self.ring(qid)
        await self.wait_done(100_000, exps)
        self.check(all(e.status == INVALID_OPCODE for e in exps), "a filler command did not fail at decode")

    async def ring_together(self, qids):
        """Write the tail doorbells of several SQs as back-to-back BAR0 writes."""
        writes = []
        async with self.host.bar_lock:
            for qid in qids:
                sq = self.host.sqs[qid]
                sq.rung_tail = sq.tail
                sq.unrung = []
                data = sq.tail.to_bytes(4, "little")
                writes.append(cocotb.start_soon(self.host.bar.write(R.sq_doorbell(qid), data)))
            start = self.now
            for write in writes:
                await write
        written = self.now
        for qid in qids:
            self.host.doorbell_log.append((start, qid, self.host.sqs[qid].tail))
            for exp in self.pending_ring.pop(qid, []):
                exp.doorbell = start
        self.info("%d doorbells written in %d cycles", len(qids), written - start)
        return written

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


# Ring wrap on a 16-entry SQ with its second read returned first, and two fetches of 8 on a second SQ
@pyuvm.test()
class SqWrapOrderTest(FrontendTest):
    config = dict(watchdog=300_000)

    async def body(self):
        await self.bring_up(queues=(10,), depth=64, vectors=12)
        cqe = await self.host.create_io_queue_pair(9, 16)
        self.check(cqe is not None and cqe.status == SUCCESS, "SQ 9 with 16 entries not created")
        self.info("moving the fetch pointer of SQ 9 to entry 12")
        await self.advance((9,), 12)
        sq9 = self.host.sqs[9]
        sq10 = self.host.sqs[10]
        self.check(sq9.tail == 12, f"SQ 9 tail {sq9.tail}, expected 12")
        cq9_before = len(self.host.cqs[9].entries)
        cq10_before = len(self.host.cqs[10].entries)

        # Delay the first read of each SQ so that the read after it returns first
        delayed = {sq9.slot_address(12): 1000, sq10.slot_address(0): 1000}
        seen = []

        def delay(addr, length):
            if addr in delayed:
                seen.append(addr)
                return delayed.pop(addr)
            return 0

        self.p.host_mem.read_delay = delay
        fetches, hook = self.watch_fetches((9, 10))
        handed, watcher = self.watch_handoff()

        # Entries 12 to 15 and 0 to 3 of SQ 9: entry 1 repeats the CID of entry 14, entry 0 is bad
        self.info("SQ 9 entries 12 to 3 across the ring end, SQ 10 two fetches of 8")
        entries = {}
        for index in (12, 13, 14, 15):
            sqe, lists = self.read_cmd(9, 1, 1000 + 8 * index, 8)
            entries[index] = self.issue(9, sqe, lists)
        entries[0] = self.issue(9, Sqe(BAD_OPCODE, self.cid(9), nsid=1))
        sqe, lists = self.read_cmd(9, 1, 1200, 8)
        sqe.cid = entries[14].sqe.cid
        entries[1] = self.issue(9, sqe, lists)
        for index in (2, 3):
            sqe, lists = self.read_cmd(9, 1, 1200 + 8 * index, 8)
            entries[index] = self.issue(9, sqe, lists)
        self.check(entries[1].status == CID_CONFLICT, "model does not predict the CID conflict of entry 1")
        exps10 = []
        for index in range(16):
            sqe, lists = self.read_cmd(10, 1, 2000 + 8 * index, 8)
            exps10.append(self.issue(10, sqe, lists))

        # Sample RREADY on the host port every cycle
        rready_low = []
        top = self.dut

        async def sample():
            edge = RisingEdge(self.dut.clk)
            while True:
                await edge
                if int(top.rst_n.value) and not int(top.host_axi_rready.value):
                    rready_low.append(self.now)

        sampler = cocotb.start_soon(sample())
        await self.ring(9)
        await self.ring(10)
        await self.wait_done(60_000, list(entries.values()) + exps10)
        sampler.cancel()
        watcher.cancel()
        self.p.host_mem.read_hooks.remove(hook)
        self.p.host_mem.read_delay = lambda addr, length: 0
        self.check(len(seen) == 2, f"{len(seen)} of the two first reads were delayed")
        self.info("fetch reads: %s", [(qid, count) for _, qid, count in fetches])

        # Entry 14 runs and entry 1 is the conflicting one
        self.check(entries[14].status == SUCCESS, f"entry 14 ended with {status_name(entries[14].status)}")
        got = entries[1].cqe.status if entries[1].cqe is not None else None
        self.check(got == CID_CONFLICT, f"entry 1 ended with {status_name(got) if got else 'no CQE'}, "
                   "expected Command ID Conflict")
        self.check(rready_low == [], f"RREADY low in {len(rready_low)} cycles, first {rready_low[:3]}")

        # SQHD moves forward in ring order and never passes an entry not yet taken
        for qid, start, depth, before in ((9, 12, 16, cq9_before), (10, 0, 64, cq10_before)):
            taken = [t for q, _, t in handed if q == qid]
            last = 0
            for cqe in self.host.cqs[qid].entries[before:]:
                moved = (cqe.sqhd - start) % depth
                count = sum(1 for t in taken if t <= cqe.cycle)
                self.check(moved >= last, f"SQ {qid}: SQHD {cqe.sqhd} moved back in ring order")
                self.check(moved <= count, f"SQ {qid}: SQHD {cqe.sqhd} at cycle {cqe.cycle} passes "
                           f"entries not taken ({count} taken)")
                last = max(last, moved)
            self.info("SQ %d: last SQHD %d after %d SQEs", qid, (start + last) % depth, len(taken))
        self.sb.final_check()


# Firmware stops popping the mailbox while admin and I/O SQEs are rung
@pyuvm.test()
class AdminMailboxStallTest(FrontendTest):
    config = dict(watchdog=400_000)
    STALL = 20_000

    async def body(self):
        queues = tuple(range(1, 17))
        await self.bring_up(queues=queues, depth=64, vectors=18, parallel=8)
        await self.cycles(500)

        # Let the firmware loop finish its pass rather than cancel it inside a register access
        self.fw.serving = False
        await self.fw._task
        self.fw._task = None
        log_before = len(self.fw.admin_log)
        admin_reads, hook = self.watch_fetches((0,))
        self.info("firmware stopped, ringing 6 admin SQEs and then 16 SQs of 8 reads")
        admin_cids = []
        for _ in range(6):
            cid = self.host.admin_cid
            self.host.admin_cid = (cid + 1) & 0xFFFF
            self.host.admin_done[cid] = Event()
            words = [ADMIN_GET_LOG | cid << 16] + [0] * 15
            self.host.submit(0, struct.pack("<16I", *words))
            admin_cids.append(cid)
        stall_start = self.now
        await self.ring(0)
        exps = []
        for qid in queues:
            for index in range(8):
                sqe, lists = self.read_cmd(qid, 1, 4096 * qid + 8 * index, 8)
                exps.append(self.issue(qid, sqe, lists))
        for qid in queues:
            await self.ring(qid)
        done = await self.wait_done(self.STALL - (self.now - stall_start), exps)
        posted = sum(1 for e in exps if e.completed is not None)
        self.info("%d of 128 I/O CQEs posted %d cycles into the firmware stall", posted, self.now - stall_start)
        if done:
            last = max(e.completed for e in exps)
            self.info("last I/O CQE %d cycles after the admin doorbell", last - stall_start)
        read_before = sum(count for _, _, count in admin_reads)
        self.check(read_before <= 4, f"{read_before} admin SQEs read from host memory before the first pop")
        await self.cycles(max(0, self.STALL - (self.now - stall_start)))

        self.info("firmware resumes after %d cycles", self.now - stall_start)
        self.fw.start()
        for cid in admin_cids:
            event = self.host.admin_done.get(cid)
            if event is not None:
                start = self.now
                while not event.is_set() and self.now - start < 40_000:
                    await self.cycles(16)
        self.p.host_mem.read_hooks.remove(hook)
        popped = [entry["cid"] for entry in self.fw.admin_log[log_before:]]
        self.check(popped == admin_cids, f"admin SQEs reached firmware as CIDs {popped}, expected {admin_cids}")
        self.info("admin SQEs read from host memory: %d", sum(count for _, _, count in admin_reads))
        self.check(all(e.status == SUCCESS for e in exps), "an I/O read did not complete with success")
        self.sb.final_check()


# Fetch-rate targets from the specification's budgets, at 575 MHz with a 400-cycle host latency.
#
# SQEs cross the 256-bit read channel at one every two cycles (64 bytes, two beats), the rate that the
# front end takes them at (STAGE_RATE). Reads of n SQEs carry that rate at 0.5 / n reads a cycle, so a
# burst of fetch reads must bring 0.5 SQEs a cycle, and one-SQE reads 0.5 reads a cycle.
#
# A burst of one-SQE reads cannot last, because outstanding reads are rate times round trip (Little's
# law): 0.5 a cycle over 400 cycles is 200 reads, above the 128 host reads that the specification
# provides. The 32 fetch table entries allow a burst of 32 one-SQE reads before the first returns, and
# about 32 / 400 = 0.08 reads a cycle after that.
#
# Sustained, fetches must carry the command rate of the host link. At 15.75 GB/s with 4 KiB reads that
# is 15.75e9 / 4096 = 3.85 million commands a second, 0.00669 a cycle, and the loaded case needs 90 %
# of it for its host-write utilization. One-SQE reads must reach that rate.
#
# Each rate is measured from the cycle when the last doorbell of the offered work has been written,
# because the doorbells themselves take about three cycles each through BAR0.
SQE_BURST_RATE = STAGE_RATE
LINK_COMMAND_RATE = 15.75e9 / 4096 / 575e6
BURST_ENTRIES = 32


class SmallFetchRate(FrontendTest):
    """Fetch read rate with fetches of fewer than five SQEs."""

    QUEUES = tuple(range(1, 17))

    async def reads_per_queue(self, count, first_lba):
        exps = []
        for qid in self.QUEUES:
            for index in range(count):
                sqe, lists = self.read_cmd(qid, 1, first_lba + 4096 * qid + 8 * index, 8)
                exps.append(self.issue(qid, sqe, lists))
        return exps

    async def measure(self, label, exps):
        """Ring the SQs together; returns the fetch reads and the cycle when all doorbells are written."""
        fetches, hook = self.watch_fetches(self.QUEUES)
        present = await self.ring_together(self.QUEUES)
        await self.wait_done(100_000, exps)
        self.p.host_mem.read_hooks.remove(hook)
        self.check(all(e.status == SUCCESS for e in exps), f"{label}: a read did not complete with success")
        times = [t for t, _, _ in fetches]
        sizes = sorted({count for _, _, count in fetches})
        early = sum(1 for t in times if t <= present)
        self.info("%s: %d fetch reads of %s SQEs in %d cycles, %d of them before the last doorbell", label,
                  len(times), sizes, times[-1] - times[0] if times else 0, early)
        gaps = {}
        for before, after in zip(times[:32], times[1:32]):
            gaps[after - before] = gaps.get(after - before, 0) + 1
        self.info("%s: cycles between the first 32 fetch reads and how often: %s", label, dict(sorted(gaps.items())))
        return fetches, present

    def rate_from(self, label, fetches, present, unit):
        """Reads or SQEs a cycle from the cycle when the work is present to the last read given."""
        later = [(t, count) for t, _, count in fetches if t > present]
        if not later:
            self.check(False, f"{label}: no fetch read after the last doorbell")
            return 0.0
        amount = sum(count if unit == "SQEs" else 1 for _, count in later)
        rate = amount / (later[-1][0] - present)
        self.info("%s: %d %s over the %d cycles from the last doorbell, %.4f a cycle", label, amount, unit,
                  later[-1][0] - present, rate)
        return rate


# Fetches of four SQEs split at the page end, and a burst of one-SQE fetches with ARB.BURST 0
@pyuvm.test()
class FetchSmallBurstRateTest(SmallFetchRate):
    config = dict(watchdog=600_000)

    async def body(self):
        await self.bring_up(queues=self.QUEUES, depth=128, vectors=18, parallel=8)
        self.info("moving every fetch pointer to entry 60")
        await self.advance(self.QUEUES, 60)

        # Eight SQEs from entry 60 are fetched as 4 + 4 across the 4 KiB page end
        fetches, present = await self.measure("page split", await self.reads_per_queue(8, 0))
        self.check(len(fetches) == 32, f"page split: {len(fetches)} fetch reads, expected 32")
        rate = self.rate_from("page split", fetches, present, "SQEs")
        self.check(rate >= SQE_BURST_RATE, f"page split: {rate:.3f} SQEs a cycle, under {SQE_BURST_RATE}")

        # One SQE a fetch, over the reads that the fetch table entries allow in flight at once
        await self.fw.write(R.ARB, 0)
        fetches, present = await self.measure("burst 0", await self.reads_per_queue(8, 100_000))
        self.check(len(fetches) == 128, f"burst 0: {len(fetches)} fetch reads, expected 128")
        rate = self.rate_from("burst 0, first 32", fetches[:BURST_ENTRIES], present, "reads")
        self.check(rate >= SQE_BURST_RATE,
                   f"burst 0: first {BURST_ENTRIES} fetch reads at {rate:.3f} a cycle, under {SQE_BURST_RATE}")
        self.sb.final_check()


# One-SQE fetches sustained over 128 SQEs with ARB.BURST 0
@pyuvm.test()
class FetchOneSqeSustainTest(SmallFetchRate):
    config = dict(watchdog=400_000)

    async def body(self):
        await self.bring_up(queues=self.QUEUES, depth=64, vectors=18, parallel=8)
        await self.fw.write(R.ARB, 0)
        fetches, present = await self.measure("burst 0", await self.reads_per_queue(8, 0))
        self.check(len(fetches) == 128, f"{len(fetches)} fetch reads, expected 128")
        rate = self.rate_from("burst 0, all", fetches, present, "reads")
        self.check(rate >= LINK_COMMAND_RATE,
                   f"{rate:.4f} one-SQE fetch reads a cycle, under the link's {LINK_COMMAND_RATE:.5f} 4 KiB commands")
        self.sb.final_check()


# Abort of an I/O command whose SQE fetch is outstanding or racing the Abort
@pyuvm.test()
class AbortFetchRaceTest(FrontendTest):
    config = dict(watchdog=300_000)

    async def abort_pair(self, delay):
        sqe, lists = self.read_cmd(9, 1, 3000 + 64 * len(self.results), 8)
        target = self.issue(9, sqe, lists)
        target.alt_status.add(ABORT_REQUESTED)
        addr = target.sqe_addr
        self.p.host_mem.read_delay = lambda a, length: delay if a <= addr < a + length else 0
        await self.ring(9)
        cqe = await self.host.admin(0x08, 9 | target.cid << 16, timeout=60_000)
        await self.wait_done(60_000, [target])
        self.p.host_mem.read_delay = lambda a, length: 0
        self.check(cqe is not None, f"no CQE for the Abort of CID {target.cid}")
        if cqe is None or target.cqe is None:
            return None
        not_aborted = cqe.dw0 & 1
        status = target.cqe.status
        self.info("fetch delay %d: NOT_ABORTED %d, CID %d ended with %s", delay, not_aborted, target.cid,
                  status_name(status))
        self.check(status == (SUCCESS if not_aborted else ABORT_REQUESTED),
                   f"NOT_ABORTED {not_aborted} but the command ended with {status_name(status)}")
        self.results.append((delay, not_aborted, status))
        return not_aborted, status

    async def body(self):
        await self.bring_up(queues=(9,), depth=64, vectors=11)
        self.results = []

        # The SQE is still in host memory when the Abort runs
        result = await self.abort_pair(1000)
        self.check(result is not None and result[0] == 1, "Abort of a command not yet fetched reported aborted")

        # No delay: either outcome, with one CQE each
        for _ in range(4):
            await self.abort_pair(0)
        counts = {}
        for cqe in self.host.cqs[9].entries:
            counts[cqe.cid] = counts.get(cqe.cid, 0) + 1
        self.check(all(n == 1 for n in counts.values()), f"more than one CQE for a CID: {counts}")
        self.sb.final_check()
