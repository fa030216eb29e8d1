"""Format, scattered SGLs, SQE burst rate and resets at the ports"""

import time
import warnings

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from cocotb_top import NvmeTest
from cocotb_traffic import SGL_BUCKET, SGL_DATA, SglMixin
from env import regmap as R
from env.host import ADMIN_CQ_BASE, DATA_BASE, IO_CQ_BASE, IO_SQ_BASE, MSIX_BASE
from env.ports import HostPortMonitor
from env.streams import BE_DEALLOC, BE_READ, BE_WRITE
from model import ABORT_SQ_DELETED, OP_FLUSH, OP_READ, OP_WRITE, SUCCESS, Sqe, status_name

warnings.filterwarnings("ignore", category=DeprecationWarning)

PAGE = 4096


class HostImage:
    """Expected bytes of every read buffer, checked on each host data write."""

    def __init__(self, test):
        self.test = test
        self.pages = {}
        self.writes = 0
        self.stray = []
        self.wrong = []
        test.p.host_mem.write_hooks.append(self.on_write)

    def expect(self, exp):
        for check in exp.checks:
            for pieces, content in ((check["data_pieces"], check["data"]), (check["meta_pieces"], check["meta"])):
                pos = 0
                for addr, length, bucket in pieces:
                    if not bucket:
                        self._add(addr, content[pos:pos + length])
                    pos += length

    def _add(self, addr, content):
        for page in range(addr // PAGE, (addr + len(content) - 1) // PAGE + 1):
            self.pages.setdefault(page, []).append((addr, content))

    def on_write(self, written, cycle, awid):
        for addr, data in written:
            if addr < DATA_BASE and (IO_CQ_BASE <= addr or ADMIN_CQ_BASE <= addr < IO_SQ_BASE):
                continue
            if MSIX_BASE <= addr < MSIX_BASE + 4096:
                continue
            self.writes += 1
            covered = 0
            for page in range(addr // PAGE, (addr + len(data) - 1) // PAGE + 1):
                for start, content in self.pages.get(page, ()):
                    lo = max(addr, start)
                    hi = min(addr + len(data), start + len(content))
                    if lo >= hi:
                        continue
                    covered += hi - lo
                    if data[lo - addr:hi - addr] != content[lo - start:hi - start]:
                        self.wrong.append((cycle, lo))
            if covered < len(data):
                self.stray.append((cycle, addr, len(data)))

    def report(self):
        self.test.info("host image: %d data writes checked, %d with wrong bytes, %d outside every read buffer",
                       self.writes, len(self.wrong), len(self.stray))
        self.test.check(not self.wrong, f"host data writes with bytes the model does not give: {self.wrong[:4]}")
        self.test.check(not self.stray, f"host data writes outside every read buffer: {self.stray[:4]}")


class VerifyTest(NvmeTest):
    """Port monitor and wall-time report."""

    def build_phase(self):
        super().build_phase()
        self.started_wall = time.monotonic()

    def connect_phase(self):
        self.ports = HostPortMonitor(self.dut, self.dut.clk, self.p.cycles)

    def check_phase(self):
        self.info("%s: %d cycles simulated, %.1f s wall time", type(self).__name__, self.now,
                  time.monotonic() - self.started_wall)
        super().check_phase()

    def first_requests(self, exps, ns):
        """Cycle of the first back-end read or write accepted for each command's blocks."""
        by_block = {}
        for req in self.p.ftl.stream:
            if req.op in (BE_READ, BE_WRITE):
                for block in range(req.glba, req.glba + req.nblocks):
                    by_block.setdefault(block, []).append(req.accepted)
        out = []
        for exp in exps:
            base = ns.base + exp.sqe.slba
            cycles = [c for block in range(base, base + exp.sqe.nlb + 1) for c in by_block.get(block, ())
                      if c >= exp.doorbell]
            out.append(min(cycles) if cycles else None)
        return out

    def sqe_arrival(self, exp):
        """Cycle the second beat of the command's SQE was taken on the R channel."""
        cycles = [c for c in self.ports.arrival(exp.sqe_addr + 32) if c >= exp.doorbell]
        return cycles[0] if cycles else None

    async def poll_ready(self, value, timeout=60_000):
        start = self.now
        while self.now - start < timeout:
            if bool((await self.host.read32(R.CSTS)) & 1) == value:
                return self.now
            await self.cycles(16)
        return None


# SQE burst rate
@pyuvm.test()
class SqeBurstTest(VerifyTest):
    """128 cold reads on 16 queues rung together, judged against a rate-latency bound.

    Arrival A(n) is the cycle of the n-th SQE to complete on the host R
    channel and departure D(n) the cycle of the n-th first back-end request
    of these commands, both sorted. Every n must meet
    D(n) <= max over m <= n of A(m) + LATENCY + 2 (n - m), which holds for
    any path that sustains one command per two cycles after a latency of
    LATENCY cycles.
    """

    config = dict(watchdog=300_000)

    # The idle read target (150 cycles in the controller) plus one 60-cycle DRAM read for the cold lookup
    LATENCY = 210
    CYCLES_PER_COMMAND = 2

    async def body(self):
        queues = list(range(1, 17))
        ns = self.namespaces[2]

        # Place every read on its own level-0 bitmap line, so that each lookup misses
        lbas = [256 * k for k in range(128)]
        self.info("format: 128 written 4 KiB blocks, one a bitmap line")
        self.preformat(2, lbas, lambda lba: (lba // 256).to_bytes(4, "little") * 1024)
        await self.bring_up(queues=queues, depth=16, vectors=18, reload=True, parallel=4)
        await self.cycles(2000)
        self.ports.start()
        self.env.latency.start_trace(self.dut, self.dut.clk)
        dram_reads = []
        self.p.dram.read_hooks.append(lambda addr, length, arid, cycle: dram_reads.append(cycle))

        self.rng.shuffle(lbas)
        exps = []
        for qid in queues:
            for _ in range(8):
                sqe, lists = self.read_cmd(qid, 2, lbas.pop(), 1)
                exps.append(self.issue(qid, sqe, lists))
        self.info("ringing 16 doorbells of 8 reads each")
        rings = [cocotb.start_soon(self.ring(qid)) for qid in queues]
        for ring in rings:
            await ring
        self.info("doorbells written from cycle %d to %d", min(e.doorbell for e in exps),
                  max(e.doorbell for e in exps))
        await self.wait_done(60_000, exps)

        # Pair arrivals and departures in sorted order
        arrivals = [self.sqe_arrival(e) for e in exps]
        departures = self.first_requests(exps, ns)
        missing = sum(a is None for a in arrivals) + sum(d is None for d in departures)
        if not self.check(not missing, f"{missing} SQE arrivals or first back-end requests not seen"):
            return
        arrivals.sort()
        departures.sort()
        excess = []
        for n, depart in enumerate(departures):
            bound = max(arrivals[m] + self.LATENCY + self.CYCLES_PER_COMMAND * (n - m) for m in range(n + 1))
            excess.append(depart - bound)
        worst = max(range(len(excess)), key=lambda n: excess[n])
        arrive_span = arrivals[-1] - arrivals[0]
        depart_span = departures[-1] - departures[0]
        self.info("SQEs arrived over %d cycles (%.2f cycles a command)", arrive_span, arrive_span / 127)
        self.info("first back-end requests over %d cycles (%.2f cycles a command), first %d cycles after the first "
                  "SQE, last %d cycles after the last SQE", depart_span, depart_span / 127,
                  departures[0] - arrivals[0], departures[-1] - arrivals[-1])
        for n in (0, 31, 63, 95, 127):
            self.info("command %3d: arrival %d, first request %d, bound %d", n, arrivals[n], departures[n],
                      departures[n] - excess[n])
        grants = sorted(cycle for cycle, release, _, _ in self.env.latency.trace if not release)[:128]
        if len(grants) == 128:
            self.info("slot grants on the trace port over %d cycles (%.2f cycles a command), first %d cycles after the "
                      "first SQE", grants[-1] - grants[0], (grants[-1] - grants[0]) / 127, grants[0] - arrivals[0])
        misses = [cycle for cycle in dram_reads if arrivals[0] <= cycle <= departures[-1]]
        if len(misses) > 1:
            self.info("%d bitmap line reads on DRAM over %d cycles (%.2f cycles a read)", len(misses),
                      misses[-1] - misses[0], (misses[-1] - misses[0]) / (len(misses) - 1))
        self.info("worst command %d: %d cycles past the bound of one command per %d cycles after %d cycles",
                  worst, excess[worst], self.CYCLES_PER_COMMAND, self.LATENCY)
        late = sum(1 for e in excess if e > 0)
        self.check(late == 0, f"{late} of 128 first back-end requests later than the rate-latency bound, worst "
                   f"{excess[worst]} cycles (command {worst})")
        self.sb.final_check()


# Controller reset while reads stream to the host
@pyuvm.test()
class DisableStreamTest(VerifyTest):
    config = dict(watchdog=600_000, host_busy=10, be_jitter=400)

    async def body(self):
        queues = list(range(1, 9))
        ns = self.namespaces[1]
        pool = list(range(0, 4096, 8))
        self.info("format: %d written units of eight blocks", len(pool))
        self.preformat(1, [lba + k for lba in pool for k in range(8)], lambda lba: lba.to_bytes(4, "little") * 128)
        await self.bring_up(queues=queues, depth=64, reload=True, parallel=4)
        image = HostImage(self)
        self.ports.start()

        self.info("8 queues of 16 reads of two units")
        exps = []
        for qid in queues:
            for _ in range(16):
                sqe, lists = self.read_cmd(qid, 1, self.rng.choice(pool[:-1]), 16, offset=self.rng.randrange(0, PAGE, 4))
                exp = self.issue(qid, sqe, lists)
                image.expect(exp)
                exps.append(exp)
        for qid in queues:
            await self.ring(qid)

        # Clear CC.EN once the first reads have completed and the others stream their data
        start = self.now
        while self.now - start < 40_000 and sum(e.completed is not None for e in exps) < 24:
            await self.cycles(8)
        data_bursts = sum(1 for _, addr, _ in self.ports.aw if addr >= DATA_BASE)
        recent = sum(1 for cycle, addr, _ in self.ports.aw if addr >= DATA_BASE and cycle > self.now - 200)
        done_before = sum(e.completed is not None for e in exps)
        self.check(recent >= 8, f"only {recent} host data bursts in the 200 cycles before CC.EN was cleared")
        self.check(done_before < len(exps) // 2, f"{done_before} reads completed before CC.EN was cleared")
        clear = self.now
        await self.host.disable()
        self.info("CC.EN cleared at cycle %d with %d data bursts written (%d in the last 200 cycles), %d of %d "
                  "reads complete, %d back-end requests outstanding", clear, data_bursts, recent, done_before,
                  len(exps), len(self.p.ftl.outstanding))

        ready_off = await self.poll_ready(False)
        if not self.check(ready_off is not None, "CSTS.RDY not clear 60,000 cycles after CC.EN was cleared"):
            return
        last_rsp = max([r.answered for r in self.p.ftl.answered if r.answered is not None] + [clear])
        self.info("RDY clear %d cycles after CC.EN, %d after the last back-end response", ready_off - clear,
                  ready_off - last_rsp)

        # Nothing may be outstanding once RDY reads clear
        self.check(self.ports.reads_outstanding == 0, f"{self.ports.reads_outstanding} host reads outstanding "
                   "at RDY clear")
        self.check(self.ports.writes_outstanding == 0, f"{self.ports.writes_outstanding} host writes without "
                   "a response at RDY clear")
        self.check(self.p.dram.outstanding_reads == 0, "DRAM reads outstanding at RDY clear")
        self.check(not self.p.ftl.outstanding, f"{len(self.p.ftl.outstanding)} back-end requests outstanding at "
                   "RDY clear")
        await self.cycles(3000)
        late_ar = [item for item in self.ports.ar if item[0] > ready_off]
        late_aw = [item for item in self.ports.aw if item[0] > ready_off]
        self.check(not late_ar and not late_aw, f"host transfers after RDY cleared: {len(late_ar)} reads, "
                   f"{len(late_aw)} writes")

        # A command with no back-end request before the reset must be dropped without a CQE
        firsts = self.first_requests(exps, ns)
        after = [e for e in exps if e.completed is not None and e.completed > clear]
        unstarted = [e for e, first in zip(exps, firsts) if e.completed is not None and e.completed > clear
                     and (first is None or first > clear)]
        self.check(not unstarted, f"{len(unstarted)} commands without a back-end request at the reset completed "
                   f"after it, first {unstarted[:2]}")
        dropped = self.sb.drop_outstanding()
        self.info("%d reads completed before the reset, %d after it, %d dropped", done_before, len(after),
                  len(dropped))
        image.report()

        self.info("enable again and read back")
        self.host.forget_queues()
        await self.bring_up(queues=queues[:2], depth=64)
        for qid in queues[:2]:
            await self.run_commands(qid, [self.read_cmd(qid, 1, self.rng.choice(pool), 8)[0] for _ in range(8)])
        self.sb.final_check()


# Hard reset with SQE fetches outstanding
@pyuvm.test()
class HardResetFetchTest(VerifyTest):
    config = dict(watchdog=400_000, host_busy=10, be_busy=10, dram_busy=10)

    FETCH_DELAY = 3000

    async def body(self):
        queues = list(range(1, 7))
        await self.bring_up(queues=queues, depth=64)
        self.ports.start()
        self.info("writes to read back after the reset")
        written = [(self.rng.randrange(0, 1 << 16) * 8, 8) for _ in range(4)]
        for lba, n in written:
            await self.rw(1, "w", 1, lba, n)

        # Hold the returns of every I/O SQ fetch
        self.p.host_mem.read_delay = lambda addr, length: self.FETCH_DELAY if IO_SQ_BASE <= addr < IO_CQ_BASE else 0
        self.info("16 reads on each of %d queues, fetch returns held %d cycles", len(queues), self.FETCH_DELAY)
        exps = []
        for qid in queues:
            for _ in range(16):
                sqe, lists = self.read_cmd(qid, 1, self.rng.choice(written)[0], 8)
                exps.append(self.issue(qid, sqe, lists))
        rung = self.now
        for qid in queues:
            await self.ring(qid)
        sq_reads = []
        while self.now - rung < 2000:
            sq_reads = [item for item in self.ports.ar if item[0] >= rung and IO_SQ_BASE <= item[2] < IO_CQ_BASE]
            if len({(item[2] - IO_SQ_BASE) >> 23 for item in sq_reads}) >= len(queues):
                break
            await self.cycles(16)
        fetch_queues = {(item[2] - IO_SQ_BASE) >> 23 for item in sq_reads}
        fetch_ids = sorted({item[1] for item in sq_reads})
        self.info("%d SQE fetches outstanding for queues %s at the reset (IDs %s)", len(sq_reads),
                  sorted(fetch_queues), fetch_ids)
        self.check(len(fetch_queues) >= 2, f"SQE fetches outstanding for {len(fetch_queues)} queues only")
        self.check(not any(e.completed is not None for e in exps), "a command completed before its fetch returned")

        self.sb.drop_outstanding()
        ready_high = await self.hard_reset()
        self.check(not ready_high, f"ready asserted while rst_n was low: {sorted(ready_high)}")
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.check(int(self.dut.host_axi_rready.value) == 1, "host RREADY low in the first cycle after reset")
        await RisingEdge(self.dut.clk)
        reset_end = self.now
        self.ports.forget_outstanding()
        self.p.host_mem.read_delay = lambda addr, length: 0
        self.host.forget_queues()
        self.fw.stop()

        self.info("late fetch data for the IDs cut by the reset")
        await self.fw.read_events()
        for arid in fetch_ids:
            self.p.host_mem.send_stale_read(arid)
        await self.cycles(self.FETCH_DELAY)
        events = await self.fw.read_events()
        self.check("stale_host_rsp" in events, f"stale fetch data not reported (events {sorted(events)})")
        late_ar = [item for item in self.ports.ar if item[0] >= reset_end]
        late_aw = [item for item in self.ports.aw if item[0] >= reset_end]
        self.check(not late_ar and not late_aw, f"host transfers after the reset before enable: {len(late_ar)} "
                   f"reads, {len(late_aw)} writes")

        self.info("bring-up with a level 3 reload, then the written blocks read back")
        self.next_cid = {}
        await self.bring_up(queues=queues, depth=64, reload=True)
        for index, (lba, n) in enumerate(written):
            qid = queues[index % len(queues)]
            await self.rw(qid, "r", 1, lba, n)
        self.sb.final_check()


# SQ deletion while its fetch is in flight
@pyuvm.test()
class SqDeleteFetchTest(VerifyTest):
    """Firmware deletes SQ 2 while the host holds the fetch data of most of its SQEs.

    Firmware clears ENABLE itself rather than on a Delete I/O SQ command,
    because an admin SQE fetched behind the held reads would only be
    delivered after them.
    """

    config = dict(watchdog=400_000, host_busy=10, be_busy=10, dram_busy=10)

    FETCH_DELAY = 4000

    def fetch_in_flight(self, exp, since, cycle):
        issued = self.ports.reads_touching(exp.sqe_addr, exp.sqe_addr + 64, since=since)
        arrival = self.sqe_arrival(exp)
        return bool(issued) and issued[0][0] <= cycle and (arrival is None or arrival > cycle)

    async def body(self):
        # Give every read a unit of its own, so that back-end requests name their command
        units = list(range(0, 8 * 72, 8))
        self.preformat(1, [lba + k for lba in units for k in range(8)], lambda lba: lba.to_bytes(4, "little") * 128)
        await self.bring_up(queues=(1, 2), depth=64, reload=True)
        self.ports.start()

        # Hold the fetches of entries 16 and up of SQ 2
        sq = self.host.sqs[2]
        held = (sq.slot_address(16), sq.slot_address(64))
        self.p.host_mem.read_delay = lambda addr, length: self.FETCH_DELAY if held[0] <= addr < held[1] else 0
        exps = []
        for index in range(48):
            sqe, lists = self.read_cmd(2, 1, units[index], 8)
            exp = self.issue(2, sqe, lists)
            exp.alt_status.add(ABORT_SQ_DELETED)
            exps.append(exp)
        rung = await self.ring(2)
        self.info("48 reads rung on SQ 2, fetches of entries 16 to 47 held %d cycles", self.FETCH_DELAY)
        while self.now - rung < 2000 and not self.ports.reads_touching(*held, since=rung):
            await self.cycles(8)
        self.check(bool(self.ports.reads_touching(*held, since=rung)), "no held fetch of SQ 2 issued")

        # Let the unheld reads start, so that the deletion meets started and unstarted commands
        while self.now - rung < 3000 and sum(1 for f in self.first_requests(exps[:16], self.namespaces[1]) if f) < 8:
            await self.cycles(16)

        self.info("reads on SQ 1 while SQ 2 is deleted")
        background = [self.issue(1, self.read_cmd(1, 1, lba, 8)[0]) for lba in units[56:]]
        await self.ring(1)
        await self.fw.read_events()
        delete = cocotb.start_soon(self.fw.delete_sq(2))
        while not self.fw.deletions or self.fw.deletions[-1]["qid"] != 2:
            await self.cycles(1)
        record = self.fw.deletions[-1]
        cleared = record["cleared"]
        in_flight = [e for e in exps if self.fetch_in_flight(e, rung, cleared)]
        firsts = self.first_requests(exps, self.namespaces[1])
        started = [e for e, first in zip(exps, firsts) if first is not None and first < cleared]
        self.info("ENABLE cleared at cycle %d with the fetches of %d SQEs in flight and %d reads started", cleared,
                  len(in_flight), len(started))
        self.check(len(in_flight) >= 8, f"only {len(in_flight)} SQEs of SQ 2 in flight at the deletion")
        self.check(len(started) >= 8, f"only {len(started)} reads of SQ 2 started before the deletion")

        self.info("8 more SQEs rung on SQ 2 after ENABLE cleared")
        late = [self.issue(2, self.read_cmd(2, 1, lba, 8)[0]) for lba in units[48:56]]
        await self.ring(2)
        idle = await delete
        self.check(idle, "SQ 2 BUSY still set after the deletion")
        self.info("SQ 2 BUSY clear %d cycles after ENABLE cleared", (record["idle"] or self.now) - cleared)

        # A completion taken after BUSY clears is written after every CQE of the deleted SQ
        marker = self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1))
        await self.ring(1)
        await self.wait_done(20_000, background + [marker])
        await self.cycles(1000)
        events = await self.fw.read_events()
        self.check("inv_sq_db" in events, f"doorbell of the deleted SQ raised no event (events {sorted(events)})")

        # Judge every SQE of SQ 2 by whether it was fetched
        fetched = [e for e in exps + late if self.ports.reads_touching(e.sqe_addr, e.sqe_addr + 64, since=rung)]
        never = [e for e in exps + late if e not in fetched]
        aborted = [e for e in fetched if e.completed is not None and e.cqe.status == ABORT_SQ_DELETED]
        self.info("SQ 2: %d SQEs fetched (%d ended with 08h), %d never fetched", len(fetched), len(aborted),
                  len(never))
        self.check(not any(e in fetched for e in late), "an SQE rung after the deletion was fetched")
        for exp in fetched:
            if not self.check(exp.completed is not None, f"fetched {exp!r} has no CQE"):
                continue
            if marker.completed is not None:
                self.check(exp.completed < marker.completed, f"{exp!r} CQE at {exp.completed} after the CQE at "
                           f"{marker.completed} of a flush rung once BUSY read clear")
            arrival = self.sqe_arrival(exp)
            if arrival is not None and arrival > cleared:
                self.check(exp.cqe.status == ABORT_SQ_DELETED, f"{exp!r} arrived at {arrival} after ENABLE cleared "
                           f"and ended with {status_name(exp.cqe.status)}")
        for exp in started:
            if exp.completed is not None:
                self.check(exp.cqe.status == SUCCESS, f"{exp!r} started before the deletion and ended with "
                           f"{status_name(exp.cqe.status)}")
        for exp in never:
            self.check(exp.completed is None, f"{exp!r} never fetched but completed")
            self.sb.expected.pop((exp.sqid, exp.cid), None)
            self.model.retire(exp)
        self.p.host_mem.read_delay = lambda addr, length: 0
        self.info("queue pair 1 still works")
        await self.rw(1, "r", 1, 0, 8)
        self.sb.final_check()


# Namespace format under traffic
@pyuvm.test()
class FormatTest(VerifyTest):
    """Namespace 2 formatted through the tracker while namespaces 1 and 3 carry I/O."""

    config = dict(watchdog=1_500_000, host_busy=15, be_busy=15, dram_busy=15, be_jitter=300)
    SPAN = 192

    def traffic_wave(self):
        """Write, Read and deallocate on disjoint blocks of namespaces 1 and 3 from SQs 1 and 2."""
        taken = {1: set(), 3: set()}
        exps = []
        for _ in range(8):
            nsid = self.rng.choice([1, 3])
            kind = self.rng.choice(["w", "w", "r", "r", "dsm"])
            slba = self.rng.randrange(self.SPAN)
            blocks = set(range(slba, min(self.SPAN, slba + self.rng.randrange(1, 17))))
            if blocks & taken[nsid]:
                continue
            taken[nsid] |= blocks
            sqid = self.rng.choice([1, 2])
            if kind == "w":
                sqe, lists = self.write_cmd(sqid, nsid, slba, len(blocks), offset=self.rng.randrange(0, PAGE, 4))
            elif kind == "r":
                sqe, lists = self.read_cmd(sqid, nsid, slba, len(blocks), offset=self.rng.randrange(0, PAGE, 4))
            else:
                sqe, lists = self.dsm_cmd(sqid, nsid, [(0, len(blocks), slba)]), []
            exps.append(self.issue(sqid, sqe, lists))
        return exps

    async def traffic(self, waves, label):
        count = 0
        for _ in range(waves):
            exps = self.traffic_wave()
            count += len(exps)
            for sqid in (1, 2):
                if self.pending_ring.get(sqid):
                    await self.ring(sqid)
            await self.wait_done(80_000, exps)
        self.info("%s: %d commands on namespaces 1 and 3", label, count)

    async def read_back(self, sqid, nsid, lbas, chunk):
        """Read every LBA given, in runs of up to chunk blocks."""
        runs = []
        for lba in sorted(set(lbas)):
            if runs and lba == runs[-1][0] + runs[-1][1] and runs[-1][1] < chunk:
                runs[-1][1] += 1
            else:
                runs.append([lba, 1])
        for first in range(0, len(runs), 32):
            exps = [self.issue(sqid, *self.read_cmd(sqid, nsid, lba, n)) for lba, n in runs[first:first + 32]]
            await self.ring(sqid)
            await self.wait_done(80_000, exps)
        return len(runs)

    async def write_blocks(self, sqid, nsid, lbas):
        exps = [self.issue(sqid, *self.write_cmd(sqid, nsid, lba, 1)) for lba in lbas]
        await self.ring(sqid)
        await self.wait_done(80_000, exps)

    async def format(self, nsid, start=0, count=0, hint=False, flush=False, label=""):
        """Run a format and check its ERROR, deallocate requests and hint records against the model."""
        stream_mark = len(self.p.ftl.stream)
        hint_mark = len(self.p.ftl.hints)
        began = self.now
        error = await self.fw.format_namespace(nsid, start, count or None, hint=hint, flush=flush)
        expect, pieces = self.model.format_namespace(nsid, start, count)
        self.info("%s: format NSID %d from LBA %d, %s blocks: ERROR %s in %d cycles, model %d with %d pieces",
                  label, nsid, start, count or "all", error, self.now - began, expect, len(pieces))
        if not self.check(error is not None, f"{label}: FMT_STATUS.DONE not set"):
            return None
        self.check(error == expect, f"{label}: format ERROR {error}, model gives {expect}")
        ns = self.namespaces.get(nsid)
        deallocs = [r for r in self.p.ftl.stream[stream_mark:] if r.op == BE_DEALLOC and ns is not None and r.ns == nsid - 1]
        seen = [(r.glba, r.nblocks) for r in deallocs]
        self.check(seen == [(g, n) for g, _, n in pieces], f"{label}: deallocate requests {seen}, model gives "
                   f"{[(g, n) for g, _, n in pieces]}")
        for req in deallocs:
            fields = (req.lbads4k, req.meta8, req.slot, req.gen, req.fua, req.deac)
            self.check(fields == (ns.lbads4k, ns.meta8, 0, 0, False, False),
                       f"{label}: deallocate request fields {fields}")
        hints = [h for h in self.p.ftl.hints[hint_mark:] if ns is not None and h["ns"] == nsid - 1]
        want = [dict(ns=nsid - 1, slba=s, nlb=n, cattr=0, ad=1, idr=0, idw=0) for _, s, n in pieces] if hint else []
        got = [{k: h[k] for k in ("ns", "slba", "nlb", "cattr", "ad", "idr", "idw")} for h in hints]
        self.check(got == want, f"{label}: hint records {got}, expected {want}")
        return error

    async def body(self):
        ns2 = self.namespaces[2]
        preformatted = list(range(0, 24)) + list(range(ns2.nsze - 8, ns2.nsze)) + \
            sorted(self.rng.sample(range(24, ns2.nsze - 8), 24))
        self.info("format time: %d written blocks of namespace 2", len(preformatted))
        self.preformat(2, preformatted, lambda lba: lba.to_bytes(8, "little") * 512)
        await self.bring_up(queues=(1, 2, 3), depth=64, reload=True)

        self.info("writes to namespace 2 and a first read back")
        host_written = sorted(self.rng.sample(range(24, 4096), 12))
        await self.write_blocks(3, 2, host_written)
        await self.read_back(3, 2, preformatted[:8] + host_written, 4)
        await self.traffic(2, "traffic before the format")

        self.info("format of namespace 2 with hints, traffic on namespaces 1 and 3 meanwhile")
        traffic = cocotb.start_soon(self.traffic(10, "traffic during the format"))
        await self.cycles(2500)
        done = await self.format(2, hint=True, label="whole namespace")
        await traffic
        if done is None:
            return

        self.info("namespace 2 reads its fill (DRB %d) after the format", ns2.drb)
        never = sorted(self.rng.sample(range(4096, ns2.nsze - 8), 8))
        runs = await self.read_back(3, 2, preformatted + host_written + never, 8)
        self.info("%d reads of namespace 2 checked", runs)

        self.info("writes to namespace 2 after the format")
        rewritten = sorted(self.rng.sample(preformatted + host_written, 10))
        await self.write_blocks(3, 2, rewritten)
        await self.read_back(3, 2, rewritten + host_written, 4)

        self.info("hard reset with no flush of the bitmap, then a level 3 reload")
        ready_high = await self.hard_reset()
        self.check(not ready_high, f"ready asserted while rst_n was low: {sorted(ready_high)}")
        self.host.forget_queues()
        self.fw.stop()
        self.next_cid = {}
        await self.bring_up(queues=(1, 2, 3), depth=64, reload=True)
        await self.read_back(3, 2, preformatted + host_written + never, 8)
        for nsid in (1, 3):
            runs = await self.read_back(1, nsid, range(self.SPAN), 16)
            self.info("namespace %d: %d reads over %d blocks checked", nsid, runs, self.SPAN)

        self.info("namespace 2 with DULBE: part of the namespace formatted, range past its end clipped")
        ns2.dulbe = True
        await self.fw.program_namespace(ns2)
        tail = ns2.nsze - 100
        await self.write_blocks(3, 2, [tail + 10, tail + 50, 100])
        traffic = cocotb.start_soon(self.traffic(4, "traffic during the second format"))
        await self.format(2, tail, 1000, flush=True, label="clipped range")
        await traffic
        await self.read_back(3, 2, [tail + 10, tail + 50, 100, 101, tail - 1] + rewritten, 1)

        self.info("formats that fail touch nothing")
        await self.format(6, label="inactive namespace")
        await self.format(0, label="NSID 0")
        await self.format(2, ns2.nsze, label="range past the end")
        await self.read_back(3, 2, [100] + rewritten, 1)
        self.sb.final_check()


# 4 KiB transfers scattered over many SGL descriptors
@pyuvm.test()
class SglScatterTest(VerifyTest, SglMixin):
    """Writes and reads of 4 KiB over 64 and up to 4,096 data blocks and bit buckets."""

    config = dict(watchdog=3_000_000, host_busy=10, be_busy=10, be_latency=600, be_jitter=200)

    def scatter(self, count, total=4096, buckets=False, zero_length=0):
        """count pieces of mixed lengths adding up to total, some bit buckets on a read."""
        cuts = sorted(self.rng.sample(range(1, total), count - 1))
        bounds = [0] + cuts + [total]
        pieces = []
        for index in range(count):
            kind = SGL_BUCKET if buckets and self.rng.random() < 0.3 else SGL_DATA
            pieces.append((kind, bounds[index + 1] - bounds[index]))
        for _ in range(zero_length):
            pieces.insert(self.rng.randrange(len(pieces) + 1), (SGL_DATA, 0))
        return pieces

    async def run_sgl(self, sqe, label, timeout=400_000):
        exp = self.issue(1, sqe)
        self.check(exp.status == SUCCESS, f"{label}: model predicts {status_name(exp.status)}, expected success")
        await self.ring(1)
        began = self.now
        await self.wait_done(timeout, [exp])
        status = status_name(exp.cqe.status) if exp.completed is not None else "no CQE"
        self.info("%s: %s after %d cycles", label, status, self.now - began)
        return exp

    async def scatter_pair(self, nsid, slba, nblocks, count, per_list, label):
        """SGL write, PRP read back, then SGL read with bit buckets, each checked byte for byte."""
        ns = self.namespaces[nsid]
        total = nblocks * ns.block_bytes
        pieces = self.scatter(count, total, zero_length=2)
        lengths = [n for _, n in pieces if n]
        self.info("%s: write over %d data blocks of %d to %d bytes, %d a list", label, len(lengths), min(lengths),
                  max(lengths), per_list)
        await self.run_sgl(self.sgl_rw(OP_WRITE, nsid, slba, nblocks, pieces, per_list=per_list), f"{label} write")
        await self.rw(1, "r", nsid, slba, nblocks)
        pieces = self.scatter(count, total, buckets=True)
        buckets = sum(1 for kind, _ in pieces if kind == SGL_BUCKET)
        self.info("%s: read over %d descriptors, %d of them bit buckets", label, len(pieces), buckets)
        await self.run_sgl(self.sgl_rw(OP_READ, nsid, slba, nblocks, pieces, per_list=per_list), f"{label} read")

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        await self.rw(1, "w", 1, 0x400, 32)
        self.align = 1

        await self.scatter_pair(1, 0x400, 8, 64, 64, "64 descriptors, one list")
        await self.scatter_pair(1, 0x408, 8, 64, 7, "64 descriptors in lists of 7")
        await self.scatter_pair(2, 0x40, 1, 64, 13, "one 4 KiB block over 64 descriptors")
        await self.scatter_pair(1, 0x414, 8, 64, 31, "64 descriptors over two units")
        await self.scatter_pair(1, 0x420, 8, 512, 32, "512 descriptors, one a list block")

        # Data blocks have byte granularity, so one byte a descriptor is the most a 4 KiB unit can take
        await self.scatter_pair(1, 0x428, 8, 4096, 255, "4,096 one-byte descriptors")
        self.sb.final_check()
