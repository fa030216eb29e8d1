"""Interrupt coalescing time"""

import time
import warnings

import cocotb
import pyuvm

from cocotb_top import NvmeTest
from env import regmap as R
from model import Sqe

warnings.filterwarnings("ignore", category=DeprecationWarning)

QUARTER = 14_375
STEP = 4 * QUARTER
SWEEP = 130
INVALID_OPCODE = 0x7E


@pyuvm.test()
class CoalesceTimeTest(NvmeTest):
    """Time-aggregated messages against the coalescing bound, with the first entries just after a quarter step."""

    # Host reads return in request order, so that the noise CQEs come back to back
    config = dict(watchdog=300_000, reorder=False)

    # Pairs of neighbouring vectors, so that a noise CQE every other cycle meets one of each pair when
    # the sweep checks them. The pairs first in line are spread over the table, so that whatever the
    # sweep order one of them is checked late after an entry soon after the step.
    VECTORS = [first + k for first in (1, 61, 31, 91, 11, 71, 41, 101, 21, 81, 51, 111, 121) for k in (0, 1)]

    # Noise from enough queues to keep every outstanding fetch busy and the CQEs back to back
    NOISE_QUEUES = [first + k for first in range(3, 41, 10) for k in range(8)]
    NOISE_VECTOR = 128
    NOISE_COMMANDS = 24

    def build_phase(self):
        super().build_phase()
        self.started_wall = time.monotonic()

    def check_phase(self):
        self.info("%s: %d cycles simulated, %.1f s wall time", type(self).__name__, self.now,
                  time.monotonic() - self.started_wall)
        super().check_phase()

    def message_cycles(self, vector, since):
        return [m[2] for m in self.host.msix if m[0] == vector and m[2] >= since]

    async def first_entries(self, vectors, at=None):
        """Ring one command on each vector's queue in turn; returns the commands and doorbell cycles."""
        exps = {v: self.issue(v, Sqe(INVALID_OPCODE, self.cid(v), nsid=1)) for v in vectors}
        if at is not None:
            await self.cycles(max(0, at - self.now))
        rung = {}
        for v in vectors:
            rung[v] = await self.ring(v)
        await self.wait_done(5_000, list(exps.values()))
        return exps, rung

    async def collect(self, exps, label):
        """Wait for one message per vector and check each against the bound; returns (entry, message) pairs."""
        last = max(e.completed for e in exps.values() if e.completed is not None)
        deadline = last + STEP + SWEEP + 400
        while self.now < deadline and not all(self.message_cycles(v, exps[v].completed or 0) for v in exps):
            await self.cycles(256)
        await self.cycles(SWEEP)
        pairs = {}
        for v, exp in exps.items():
            if exp.completed is None:
                continue
            got = self.message_cycles(v, exp.completed)
            self.check(len(got) == 1, f"{label}: vector {v}: {len(got)} messages for one aggregated entry")
            if not got:
                continue
            delay = got[0] - exp.completed
            self.check(STEP - QUARTER <= delay <= STEP + SWEEP,
                       f"{label}: vector {v}: message {delay} cycles after its first entry, outside "
                       f"{STEP - QUARTER} to {STEP + SWEEP}")
            pairs[v] = (exp.completed, got[0])
        return pairs

    async def body(self):
        vectors = self.VECTORS
        noise = self.NOISE_QUEUES
        await self.bring_up(queues=vectors, depth=4, vectors=self.NOISE_VECTOR + 1, parallel=8)

        async def create(qid):
            cqe = await self.host.create_io_queue_pair(qid, 64, vector=self.NOISE_VECTOR)
            self.check(cqe is not None and cqe.status == (0, 0), f"noise queue pair {qid} not created")

        for first in range(0, len(noise), 8):
            for task in [cocotb.start_soon(create(qid)) for qid in noise[first:first + 8]]:
                await task

        # Aggregate by time only: THR 255, TIME 1
        await self.fw.write(R.COAL, 255 | 1 << 8)

        self.info("calibration: one aggregated entry on each of %d vectors", len(vectors))
        exps, rung = await self.first_entries(vectors)
        if not all(e.completed for e in exps.values()):
            return
        lead = exps[vectors[0]].completed - rung[vectors[0]]
        entries = sorted(e.completed for e in exps.values() if e.completed)
        self.info("entries from cycle %d to %d, %.0f cycles after their doorbells", entries[0], entries[-1], lead)
        pairs = await self.collect(exps, "calibration")
        if len(pairs) != len(vectors):
            return

        # Bound the quarter-step phase: each message comes 0 to SWEEP cycles after a step
        anchor = next(iter(pairs.values()))[1]
        low, high = -QUARTER, QUARTER
        for _, message in pairs.values():
            offset = (message - anchor + QUARTER // 2) % QUARTER - QUARTER // 2
            low = max(low, offset - SWEEP)
            high = min(high, offset)
        self.check(low <= high, f"no quarter-step phase fits every message (window {low} to {high})")
        if low > high:
            return
        self.info("quarter steps fall between %d and %d cycles after cycle %d, modulo %d", low, high, anchor, QUARTER)

        # Place the next entries just after a step, and the noise stream over their sweeps
        step = anchor + high
        while step - lead < self.now + 2_000:
            step += QUARTER
        noise_exps = [self.issue(q, Sqe(INVALID_OPCODE, self.cid(q), nsid=1))
                      for q in noise for _ in range(self.NOISE_COMMANDS)]
        self.info("measured entries aimed just after the step at cycle %d", step)
        exps, rung = await self.first_entries(vectors, at=step + 1 - int(lead))
        entries = sorted(e.completed for e in exps.values() if e.completed)
        self.info("entries from %d to %d cycles after the step", entries[0] - step, entries[-1] - step)
        self.check(0 < entries[0] - step < SWEEP, f"first measured entry {entries[0] - step} cycles after the "
                   f"step, not within a sweep after it")
        expiry = step + STEP
        await self.cycles(max(0, expiry - int(lead) - 60 - self.now))
        for q in noise:
            await self.ring(q)
        pairs = await self.collect(exps, "measured")
        await self.wait_done(10_000, noise_exps)
        noise_cycles = sorted(e.completed for e in noise_exps if e.completed)
        self.check(bool(noise_cycles) and noise_cycles[0] <= expiry and noise_cycles[-1] >= expiry + 2 * SWEEP,
                   "noise CQEs do not cover two sweeps after the expiring step")
        if noise_cycles:
            self.info("noise CQEs from %d to %d cycles after the expiring step, %d in all",
                      noise_cycles[0] - expiry, noise_cycles[-1] - expiry, len(noise_cycles))
            for v, (entry, message) in sorted(pairs.items()):
                self.info("vector %d: entry %d after the step, message %d after the expiring step",
                          v, entry - step, message - expiry)
        self.sb.final_check()
