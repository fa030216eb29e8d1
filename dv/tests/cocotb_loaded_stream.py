"""Loaded reads with a streaming back end"""

import warnings

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from cocotb_top import NvmeTest
from env.firmware import Namespace
from env.host import ADMIN_CQ_BASE, DATA_BASE, IO_CQ_BASE, IO_SQ_BASE, LIST_BASE, MSIX_BASE
from env.latency import percentile
from model import OP_WRITE_ZEROES, rw_sqe

warnings.filterwarnings("ignore", category=DeprecationWarning)

QUEUES = 128
READS_PER_QUEUE = 32
SPAN = 1 << 24
P999_TARGET = 600
UTILIZATION_TARGET = 0.90

# The back end must present a beat in nearly every cycle in which a due read has beats left
STREAM_RATE = 0.99

BEAT_BYTES = 32


class HostWriteChannel:
    """Records the AW bursts and W beats of the host write channel, to share out its cycles by kind."""

    def __init__(self, dut, cycles):
        self.dut = dut
        self.cycles = cycles
        self.aw = []
        self.w = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            now = self.cycles.now
            if int(dut.host_axi_awvalid.value) and int(dut.host_axi_awready.value):
                self.aw.append((int(dut.host_axi_awaddr.value), int(dut.host_axi_awlen.value) + 1))
            if int(dut.host_axi_wvalid.value) and int(dut.host_axi_wready.value):
                self.w.append(now)

    @staticmethod
    def kind(addr):
        if DATA_BASE <= addr < LIST_BASE:
            return "data"
        if MSIX_BASE <= addr < MSIX_BASE + 4096 or ADMIN_CQ_BASE <= addr < IO_SQ_BASE or IO_CQ_BASE <= addr < DATA_BASE:
            return "cqe_msix"
        return "other"

    def shares(self, lo, hi):
        """Cycles of [lo, hi) that carry a data beat, a CQE or MSI-X beat, another beat or none."""
        kinds = [self.kind(addr) for addr, beats in self.aw for _ in range(beats)]
        counts = dict(data=0, cqe_msix=0, other=0)
        for cycle, kind in zip(self.w, kinds):
            if lo <= cycle < hi:
                counts[kind] += 1
        counts["idle"] = (hi - lo) - sum(counts.values())
        return counts


# 128 queues of 32 random 4 KiB reads with a back end that streams at one beat a cycle
@pyuvm.test()
class LoadedReadStreamTest(NvmeTest):
    config = dict(watchdog=2_500_000, be_stream=True, host_write_delay=(2, 12))

    def build_phase(self):
        super().build_phase()
        self.namespaces = {1: Namespace(1, nsze=SPAN, base=0, lbads4k=True, drb=1)}

    async def wait_all(self, exps, label, limit):
        start = self.now
        while self.now - start < limit and not all(e.completed is not None for e in exps):
            await self.cycles(1_000)
            if (self.now - start) % 20_000 < 1_000:
                self.info("%s: %d of %d completed", label, sum(e.completed is not None for e in exps), len(exps))
        left = sum(e.completed is None for e in exps)
        return self.check(not left, f"{label}: {left} of {len(exps)} commands not done {limit} cycles after the "
                          "doorbells")

    async def body(self):
        queues = tuple(range(1, QUEUES + 1))
        ns = self.namespaces[1]
        await self.bring_up(queues=queues, depth=64, vectors=QUEUES + 2, parallel=8)

        # Write the blocks of the reads first
        lbas = self.rng.sample(range(SPAN), QUEUES * READS_PER_QUEUE)
        self.info("Write Zeroes of %d distinct 4 KiB blocks at random over %d blocks", len(lbas), SPAN)
        writes = []
        for index, lba in enumerate(lbas):
            qid = queues[index % QUEUES]
            writes.append(self.issue(qid, rw_sqe(OP_WRITE_ZEROES, self.cid(qid), 1, lba, 1)))
        for qid in queues:
            cocotb.start_soon(self.ring(qid))
        if not await self.wait_all(writes, "Write Zeroes", 1_000_000):
            self.sb.drop_outstanding()
            return
        await self.cycles(5000)

        # Ring 32 reads on every queue
        self.env.latency.start_trace(self.dut, self.dut.clk)
        channel = HostWriteChannel(self.dut, self.p.cycles)
        channel.start()
        self.rng.shuffle(lbas)
        exps = []
        for qid in queues:
            for _ in range(READS_PER_QUEUE):
                sqe, lists = self.read_cmd(qid, 1, lbas.pop(), 1)
                exps.append(self.issue(qid, sqe, lists))
        self.info("%d queues x %d random 4 KiB reads", QUEUES, READS_PER_QUEUE)
        rings = [cocotb.start_soon(self.ring(qid)) for qid in queues]
        for ring in rings:
            await ring
        rung = [e.doorbell for e in exps]
        self.info("doorbells written over %d cycles", max(rung) - min(rung))
        done_all = await self.wait_all(exps, "reads", 900_000)
        channel.stop()
        done = [e for e in exps if e.completed is not None]
        if not done_all:
            self.sb.drop_outstanding()
        if not done:
            return

        # In-controller latency by the project's rule, and host-write utilization
        waits = self.env.latency.slot_wait_intervals(exps, ns)
        inside = [self.env.latency.command_latency(e, ns, w)[2] for e, w in zip(exps, waits) if e.completed is not None]
        p999 = percentile(inside, 0.999)
        p50 = percentile(inside, 0.5)
        span_lo = min(e.doorbell for e in done)
        span_hi = max(e.completed for e in done)
        data_beats = sum(e - s for s, e, a, b in self.env.latency.data_bursts if s >= span_lo)
        util = data_beats / max(1, span_hi - span_lo)
        self.info("loaded reads, streaming back end: %d done in %d cycles, p50 %s, p99.9 %s cycles in-controller "
                  "(target %d), host-write utilization %.1f%% (target %d%%)", len(done), span_hi - span_lo, p50, p999,
                  P999_TARGET, 100 * util, 100 * UTILIZATION_TARGET)

        # Share out the host write channel's cycles in the middle half of the run
        lo = span_lo + (span_hi - span_lo) // 4
        hi = span_hi - (span_hi - span_lo) // 4
        counts = channel.shares(lo, hi)
        self.info("host write channel, cycles %d to %d: data %.2f%%, CQE and MSI-X %.2f%%, other %.2f%%, idle %.2f%%",
                  lo, hi, *(100 * counts[k] / (hi - lo) for k in ("data", "cqe_msix", "other", "idle")))

        # The back end must have streamed its reads
        offered, taken = self.p.ftl.stream_rate()
        self.info("back end: %d cycles with read beats due, %.4f beats offered and %.4f taken a cycle",
                  self.p.ftl.stream_cycles, offered or 0, taken or 0)
        self.check(offered is not None and offered >= STREAM_RATE,
                   f"back end offered {offered} read beats a cycle while reads were due, expected at least {STREAM_RATE}")

        self.check(p999 is not None and p999 <= P999_TARGET, f"p99.9 in-controller latency {p999} over {P999_TARGET}")
        self.check(util >= UTILIZATION_TARGET, f"host-write utilization {100 * util:.1f}% under "
                   f"{100 * UTILIZATION_TARGET:.0f}%")
        self.sb.final_check()
