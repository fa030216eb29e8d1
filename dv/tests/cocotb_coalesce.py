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
PERIOD = 129
INVALID_OPCODE = 0x7E


@pyuvm.test()
class CoalesceTimeTest(NvmeTest):
    """Time-aggregated messages against the coalescing bound, with first entries just after a quarter step and second entries in their own sweep cycle."""

    # Host reads return in request order, so that the noise CQEs come back to back
    config = dict(watchdog=300_000, reorder=False)

    # Pairs of neighbouring vectors, so that a noise CQE every other cycle meets one of each pair when
    # the sweep checks them. The pairs first in line are spread over the table, so that whatever the
    # sweep order one of them is checked late after an entry soon after the step.
    VECTORS = [first + k for first in (1, 61, 31, 91, 11, 71, 41, 101, 21, 81, 51, 111, 121) for k in (0, 1)]

    # Vector whose coalescing is disabled in the own-entry round, to measure the entry-to-message delay
    DIRECT_VECTOR = 2

    # Aim offsets of the own entries, in cycles from the vector's sweep cycle
    OWN_OFFSETS = [0, 0, -1, 1, 0]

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
        if len(pairs) == len(vectors):
            await self.own_entry_round(step, pairs)
        self.sb.final_check()

    async def own_entry_round(self, step, pairs):
        """Second entries aimed at the cycle in which the sweep finds their own vector expired."""
        # Measure the delay from a CQE to the message of a vector that fires at once
        direct = self.DIRECT_VECTOR
        await self.fw.write(R.COAL_DISABLE, 1 << direct)
        exp = self.issue(direct, Sqe(INVALID_OPCODE, self.cid(direct), nsid=1))
        await self.ring(direct)
        await self.wait_done(5_000, [exp])
        await self.cycles(2 * SWEEP)
        got = self.message_cycles(direct, exp.completed or 0)
        self.check(len(got) == 1, f"own-entry round: {len(got)} messages on the uncoalesced vector {direct}")
        if len(got) != 1:
            return
        delay = got[0] - exp.completed
        self.info("own-entry round: message %d cycles after the CQE of an uncoalesced vector", delay)

        # Place the first entries in the middle of a quarter step
        start = step + QUARTER // 2
        while start < self.now + 2_000:
            start += QUARTER
        due = start - QUARTER // 2 + STEP

        # A vector is checked every PERIOD cycles, so its sweep cycle keeps its phase from the measured round
        slots = {}
        for v in self.VECTORS[0::2]:
            offset = (pairs[v][1] - due) % PERIOD
            if 20 <= offset <= 110:
                slots[v] = due + offset
        chosen = []
        for v in sorted(slots, key=slots.get):
            if not chosen or slots[v] - slots[chosen[-1]] >= 20:
                chosen.append(v)
        chosen = chosen[:len(self.OWN_OFFSETS)]
        self.check(len(chosen) >= 3, f"own-entry round: only {len(chosen)} vectors with separate sweep cycles")
        if len(chosen) < 3:
            return

        # Ring the first entries one at a time and time the path from call to CQE
        firsts, calls = {}, {}
        await self.cycles(max(0, start - self.now))
        for v in chosen:
            firsts[v] = self.issue(v, Sqe(INVALID_OPCODE, self.cid(v), nsid=1))
            calls[v] = self.now
            await self.ring(v)
            await self.cycles(16)
        await self.wait_done(5_000, list(firsts.values()))
        if not all(e.completed for e in firsts.values()):
            return
        leads = {v: firsts[v].completed - calls[v] for v in chosen}
        self.info("own-entry round: first entries %s cycles after their doorbell calls",
                  sorted(set(leads.values())))

        # Aim each second entry so that its message would come in the vector's own sweep cycle
        seconds = {}
        for v, aim in sorted(zip(chosen, self.OWN_OFFSETS), key=lambda item: slots[item[0]]):
            at = slots[v] - delay + aim - leads[v]
            self.check(at >= self.now, f"own-entry round: vector {v} aimed {self.now - at} cycles late")
            await self.cycles(max(0, at - self.now))
            seconds[v] = self.issue(v, Sqe(INVALID_OPCODE, self.cid(v), nsid=1))
            await self.ring(v)
        await self.wait_done(5_000, list(seconds.values()))
        await self.cycles(2 * SWEEP)

        # Every vector fires in its sweep cycle, and at least one on its own entry in that cycle
        own = 0
        for v in chosen:
            got = [m for m in self.message_cycles(v, firsts[v].completed) if m <= slots[v] + 2 * SWEEP]
            self.check(len(got) == 1, f"own-entry round: vector {v}: {len(got)} messages for its entries")
            if not got or seconds[v].completed is None:
                continue
            miss = seconds[v].completed + delay - slots[v]
            own += miss == 0
            self.info("own-entry round: vector %d: second entry %d cycles from the sweep cycle, message %d "
                      "after the expiring step", v, miss, got[0] - due)
            self.check(got[0] == slots[v], f"own-entry round: vector {v}: message {got[0] - slots[v]} cycles "
                       f"after its sweep cycle")
            span = got[0] - firsts[v].completed
            self.check(STEP - QUARTER <= span <= STEP + SWEEP,
                       f"own-entry round: vector {v}: message {span} cycles after its first entry")
        self.check(own >= 1, "own-entry round: no second entry met its own sweep cycle")
