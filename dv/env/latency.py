"""Trace and in-controller latency monitor"""

import bisect
from bisect import bisect_left, bisect_right, insort

import cocotb
from cocotb.triggers import RisingEdge
from pyuvm import uvm_component

from model import OP_DSM

from .streams import BE_DEALLOC, BE_FLUSH, BE_READ, BE_WRITE

PAGE = 4096
SLOTS = 128


def union_length(intervals, lo, hi):
    """Cycles of [lo, hi) covered by the union of the intervals."""
    clipped = sorted((max(a, lo), min(b, hi)) for a, b in intervals if b > lo and a < hi)
    total = 0
    cur_a = cur_b = None
    for a, b in clipped:
        if cur_b is None or a > cur_b:
            if cur_b is not None:
                total += cur_b - cur_a
            cur_a, cur_b = a, b
        else:
            cur_b = max(cur_b, b)
    if cur_b is not None:
        total += cur_b - cur_a
    return total


def percentile(values, fraction):
    ordered = sorted(values)
    if not ordered:
        return None
    index = min(len(ordered) - 1, max(0, int(round(fraction * len(ordered) + 0.5)) - 1))
    return ordered[index]


def slot_holds(trace, requests):
    """(slot, grant, first back-end request, release) of every grant on the trace port."""
    accepted = {}
    for req in requests:
        if req.op in (BE_READ, BE_WRITE, BE_FLUSH):
            accepted.setdefault(req.slot, []).append(req.accepted)
    for cycles in accepted.values():
        cycles.sort()

    # Pair each grant with the next release of its slot
    holds = []
    open_holds = {}
    for cycle, release, _tag, slot in trace:
        if slot in open_holds:
            open_holds.pop(slot)[3] = cycle
        if not release:
            open_holds[slot] = [slot, cycle, None, None]
            holds.append(open_holds[slot])

    # Find the first request inside each hold
    for hold in holds:
        slot, grant, _, release = hold
        cycles = accepted.get(slot, [])
        index = bisect_left(cycles, grant)
        if index < len(cycles) and (release is None or cycles[index] < release):
            hold[2] = cycles[index]
    return [tuple(hold) for hold in holds]


def slot_wait_exclusions(waits, holds, slots=SLOTS):
    """Excluded intervals of each (rung, granted) wait, by rank in grant order against the available slots."""
    # Slots held on the host or back end, from first request to release
    changes = {}
    for _slot, _grant, request, release in holds:
        if request is None:
            continue
        changes[request] = changes.get(request, 0) - 1
        if release is not None:
            changes[release] = changes.get(release, 0) + 1

    # Waits with a known grant
    arrive = {}
    leave = {}
    for index, (rung, granted) in enumerate(waits):
        if rung is not None and granted is not None and rung < granted:
            arrive.setdefault(rung, []).append(index)
            leave.setdefault(granted, []).append(index)

    # Sweep the cycles where F or the waiting set changes and charge the first F waiters
    charged = [[] for _ in waits]
    waiting = []
    available = slots
    cycles = sorted(set(changes) | set(arrive) | set(leave))
    for here, after in zip(cycles, cycles[1:]):
        available += changes.get(here, 0)
        for index in leave.get(here, ()):
            waiting.remove((waits[index][1], index))
        for index in arrive.get(here, ()):
            insort(waiting, (waits[index][1], index))
        for _granted, index in waiting[:max(0, available)]:
            spans = charged[index]
            if spans and spans[-1][1] == here:
                spans[-1] = (spans[-1][0], after)
            else:
                spans.append((here, after))

    # Exclude the rest of each wait
    excluded = []
    for index, (rung, granted) in enumerate(waits):
        if rung is None or granted is None or rung >= granted:
            excluded.append([])
            continue
        gaps = []
        start = rung
        for lo, hi in charged[index]:
            if lo > start:
                gaps.append((start, lo))
            start = hi
        if start < granted:
            gaps.append((start, granted))
        excluded.append(gaps)
    return excluded


class LatencyMonitor(uvm_component):
    """Doorbell-to-CQE time less host and back-end waits.

    Host reads count from address acceptance to their last beat, back-end
    requests from acceptance to their response. Each is charged to the
    commands whose SQE, list pages, data buffers or blocks it touches.
    """

    def build_phase(self):
        self.host_reads = []
        self.open_reads = {}
        self.data_bursts = []
        self.trace = []
        self.trace_task = None

    def connect(self, host, mem, ftl, cycles):
        self.host = host
        self.mem = mem
        self.ftl = ftl
        self.cycles = cycles
        mem.read_hooks.append(self._read_start)
        mem.read_done_hooks.append(self._read_done)
        mem.write_hooks.append(self._write_done)

    def start_trace(self, dut, clock):
        self.trace_task = cocotb.start_soon(self._trace(dut, clock))

    async def _trace(self, dut, clock):
        edge = RisingEdge(clock)
        while True:
            await edge
            if int(dut.trace_valid.value):
                self.trace.append((self.cycles.now, int(dut.trace_release.value),
                                   int(dut.trace_tag.value), int(dut.trace_slot.value)))

    def slot_wait_intervals(self, exps, ns, slots=SLOTS):
        """Per command, the cycles of its slot wait that count as host or back-end waits."""
        holds = slot_holds(self.trace, self.ftl.stream)
        by_slot = {}
        for hold in holds:
            by_slot.setdefault(hold[0], []).append(hold)
        grant_cycles = {slot: [hold[1] for hold in items] for slot, items in by_slot.items()}

        # Index read and write requests by block
        by_block = {}
        for req in self.ftl.stream:
            if req.op in (BE_READ, BE_WRITE):
                for block in range(req.glba, req.glba + req.nblocks):
                    by_block.setdefault(block, []).append(req)

        # Take each command's first grant from the holds of its own requests
        waits = []
        for exp in exps:
            rung = getattr(exp, "doorbell", None)
            first = None
            if rung is not None and ns is not None and exp.sqe.opcode != 0x09:
                base = ns.base + exp.sqe.slba
                for block in range(base, base + exp.sqe.nlb + 1):
                    for req in by_block.get(block, ()):
                        if req.accepted < rung or (exp.completed is not None and req.accepted > exp.completed):
                            continue
                        index = bisect_right(grant_cycles.get(req.slot, []), req.accepted) - 1
                        if index < 0:
                            continue
                        _slot, grant, _request, release = by_slot[req.slot][index]
                        if release is None or req.accepted < release:
                            first = grant if first is None else min(first, grant)
            waits.append((rung, first))
        return slot_wait_exclusions(waits, holds, slots)

    def _read_start(self, addr, length, arid, cycle):
        self.open_reads.setdefault(arid, []).append((cycle, addr, length))

    def _read_done(self, addr, length, arid, cycle):
        pending = self.open_reads.get(arid)
        if pending:
            start, addr, length = pending.pop(0)
            self.host_reads.append((start, cycle + 1, addr, addr + length))

    def _write_done(self, written, cycle, awid):
        if not written:
            return
        lo = min(a for a, _ in written)
        hi = max(a + len(d) for a, d in written)
        if hi - lo < 32:
            return
        beats = max(1, (hi - (lo - lo % 32) + 31) // 32)
        self.data_bursts.append((cycle - beats + 1, cycle + 1, lo, hi))

    @staticmethod
    def _touches(ranges, lo, hi):
        return any(a < hi and lo < b for a, b in ranges)

    def _index(self):
        """Index host reads by page, bursts by start and back-end requests by block, once per growth."""
        key = (len(self.host_reads), len(self.data_bursts), len(self.ftl.stream))
        if getattr(self, "_index_key", None) == key:
            return
        self._index_key = key
        self.reads_by_page = {}
        for item in self.host_reads:
            for page in range(item[2] // PAGE, (item[3] - 1) // PAGE + 1):
                self.reads_by_page.setdefault(page, []).append(item)
        self.bursts_sorted = sorted(self.data_bursts)
        self.burst_starts = [b[0] for b in self.bursts_sorted]
        self.longest_burst = max((e - s for s, e, _, _ in self.bursts_sorted), default=0)

        # Deallocate requests have no response, so no command waits on them
        self.be_by_block = {}
        for req in self.ftl.stream:
            if req.op == BE_DEALLOC:
                continue
            for block in range(req.glba, req.glba + req.nblocks):
                self.be_by_block.setdefault(block, []).append(req)

    def _saturated_index(self, saturated):
        """Sort the saturated intervals once per list, with a running maximum of their ends."""
        if getattr(self, "_saturated_key", None) is saturated:
            return
        self._saturated_key = saturated
        self.saturated_sorted = sorted(saturated)
        self.saturated_reach = []
        reach = None
        for _, end in self.saturated_sorted:
            reach = end if reach is None else max(reach, end)
            self.saturated_reach.append(reach)

    def command_latency(self, exp, ns, saturated=()):
        """(total, external, in-controller) cycles for one completed command."""
        self._index()
        lo, hi = exp.doorbell, exp.completed

        # Host reads of the command's SQE, list pages and buffers
        ranges = [(exp.sqe_addr, exp.sqe_addr + 64)] + [(a, a + n) for a, n in exp.buffers]
        ranges += [(p, p + PAGE) for p in getattr(exp, "list_pages", [])]
        pages = {page for a, b in ranges for page in range(a // PAGE, (b - 1) // PAGE + 1)}
        reads = {item for page in pages for item in self.reads_by_page.get(page, ())}
        intervals = [(s, e) for s, e, a, b in reads if self._touches(ranges, a, b)]

        # Back-end requests for the command's own blocks
        be_start = be_done = None
        if ns is not None and exp.sqe.opcode != OP_DSM:
            first_block = ns.base + exp.sqe.slba
            seen = set()
            for block in range(first_block, first_block + exp.sqe.nlb + 1):
                for req in self.be_by_block.get(block, ()):
                    if id(req) in seen or req.accepted < lo or req.accepted > hi:
                        continue
                    seen.add(id(req))
                    end = req.answered if req.answered is not None else hi
                    intervals.append((req.accepted, end + 1))
                    be_start = req.accepted if be_start is None else min(be_start, req.accepted)
                    be_done = end if be_done is None else max(be_done, end)

        # Slot waits count only before the command's first back-end request
        if saturated:
            self._saturated_index(saturated)
            limit = be_start if be_start is not None else hi
            index = bisect.bisect_right(self.saturated_reach, lo)
            while index < len(self.saturated_sorted) and self.saturated_sorted[index][0] < limit:
                start, end = self.saturated_sorted[index]
                if end > lo:
                    intervals.append((start, min(end, limit)))
                index += 1

        # Other commands' data on the host write channel once the command's data is back
        if be_done is not None and be_done < hi:
            own = [(a, a + n) for a, n in exp.buffers]
            index = bisect.bisect_left(self.burst_starts, be_done - self.longest_burst)
            last = bisect.bisect_left(self.burst_starts, hi)
            for s, e, a, b in self.bursts_sorted[index:last]:
                if e > be_done and not self._touches(own, a, b):
                    intervals.append((max(s, be_done), e))

        total = hi - lo
        external = union_length(intervals, lo, hi)
        return total, external, total - external

