"""Back-to-back Dataset Management"""

import warnings

import pyuvm

from cocotb_top import NvmeTest
from env.firmware import Namespace
from env.streams import BE_DEALLOC
from model import SUCCESS, status_name

warnings.filterwarnings("ignore", category=DeprecationWarning)

RANGES = 256
STEP = 1 << 24
LONGEST = 1 << 20
TARGET = 800
SAMPLED = 3


# Two 256-range deallocates rung together, each CQE measured from its own range-list read
@pyuvm.test()
class DsmPairTest(NvmeTest):
    def build_phase(self):
        super().build_phase()
        self.namespaces[8] = Namespace(8, nsze=1 << 35, base=1 << 35, drb=1)

    def ranges(self, steps):
        """256 ranges at the given 2^24-block steps, lengths 1 to 2^20 with both extremes present."""
        lengths = [1, LONGEST] + [self.rng.randint(1, LONGEST) for _ in range(RANGES - 2)]
        self.rng.shuffle(lengths)
        return [(0, length, step * STEP) for step, length in zip(steps, lengths)]

    def list_arrival(self, exp):
        """Last data return of the host reads of the command's range list."""
        ends = [end for start, end, lo, hi in self.env.latency.host_reads
                if start >= exp.doorbell and any(lo < addr + length and addr < hi for addr, length in exp.buffers)]
        return max(ends, default=None)

    def probes(self, ranges):
        """Blocks at both ends of a few ranges, and the block just past each end, as (slba, nblocks)."""
        by_length = sorted(range(RANGES), key=lambda index: ranges[index][1])
        chosen = {by_length[0], by_length[-1]}
        chosen.update(self.rng.sample(by_length[1:-1], SAMPLED - len(chosen)))
        pieces = []
        for index in sorted(chosen):
            _, length, slba = ranges[index]
            if length > 1:
                pieces.append((slba, 1))
            pieces.append((slba + length - 1, 2))
        return pieces

    async def run_pieces(self, kind, pieces):
        exps = []
        for slba, nblocks in pieces:
            sqe, lists = (self.write_cmd if kind == "w" else self.read_cmd)(1, 8, slba, nblocks)
            exps.append(self.issue(1, sqe, lists))
        await self.ring(1)
        await self.wait_done(40_000, exps)
        return exps

    def report(self, label, exp, ranges):
        """Log and check one command's CQE, requests and hint records against its ranges."""
        ns = self.namespaces[8]
        cqe = getattr(exp, "cqe", None)
        status = cqe.status if cqe is not None else None
        self.check(status == SUCCESS, f"{label} deallocate CID {exp.cid}: status "
                   f"{status_name(status) if status is not None else 'none'}, expected success")

        # Match the deallocate requests and hint records to the ranges
        starts = {ns.base + slba for _, _, slba in ranges}
        requests = [r for r in self.p.ftl.stream if r.op == BE_DEALLOC and r.glba in starts]
        got = sorted((r.glba, r.nblocks) for r in requests)
        want = sorted((ns.base + slba, length) for _, length, slba in ranges)
        self.check(got == want, f"{label} deallocate CID {exp.cid}: {len(got)} BE_DEALLOC requests do not match "
                   f"its {len(want)} ranges")
        slbas = {slba for _, _, slba in ranges}
        hints = [h for h in self.p.ftl.hints if h["ns"] == ns.nsid - 1 and h["slba"] in slbas]
        fields = ("ns", "slba", "nlb", "cattr", "ad", "idr", "idw")
        got = sorted(tuple(h[f] for f in fields) for h in hints)
        want = sorted(tuple(h[f] for f in fields) for h in exp.hints)
        self.check(got == want, f"{label} deallocate CID {exp.cid}: {len(got)} hint records differ from the "
                   f"{len(want)} of the model")

        # Measure the CQE beyond the range-list read
        arrival = self.list_arrival(exp)
        beyond = exp.completed - arrival if arrival is not None and exp.completed is not None else None
        accepted = sorted(r.accepted for r in requests)
        hinted = sorted(h["cycle"] for h in hints)
        if accepted and hinted:
            spacing = (accepted[-1] - accepted[0]) / max(1, len(accepted) - 1)
            self.info("%s deallocate CID %d: range list in at %s, hints %d to %d, BE_DEALLOC %d to %d "
                      "(%.1f cycles apart), CQE at %s", label, exp.cid, arrival, hinted[0], hinted[-1],
                      accepted[0], accepted[-1], spacing, exp.completed)
        self.info("%s deallocate CID %d: CQE %s cycles beyond its range-list read (target %d)",
                  label, exp.cid, beyond, TARGET)
        self.check(beyond is not None and beyond <= TARGET,
                   f"{label} deallocate CID {exp.cid}: CQE {beyond} cycles beyond its range-list read, "
                   f"target {TARGET}")

    async def body(self):
        ns = self.namespaces[8]
        await self.bring_up(queues=(1,), depth=64)

        # Draw distinct steps for both commands
        steps = self.rng.sample(range(ns.nsze // STEP), 2 * RANGES)
        commands = [self.ranges(steps[:RANGES]), self.ranges(steps[RANGES:])]
        pieces = [piece for ranges in commands for piece in self.probes(ranges)]

        self.info("write %d probes at the ends of sampled ranges", len(pieces))
        await self.run_pieces("w", pieces)

        self.info("two 256-range deallocates, AD set, rung together on SQ 1")
        exps = [self.issue(1, self.dsm_cmd(1, 8, ranges)) for ranges in commands]
        await self.ring(1)
        await self.wait_done(40_000, exps)

        # Name the commands by the order of their CQEs
        order = sorted(range(2), key=lambda index: exps[index].completed or 1 << 62)
        for label, index in zip(("first", "second"), order):
            self.report(label, exps[index], commands[index])

        self.info("read the probes back")
        await self.run_pieces("r", pieces)
        self.sb.final_check()
