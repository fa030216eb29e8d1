"""Trace and in-controller latency monitor"""

import bisect

import cocotb
from cocotb.triggers import RisingEdge
from pyuvm import uvm_component

from model import OP_DSM

from .streams import BE_DEALLOC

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

    def slot_saturated(self):
        """Intervals in which every slot holds a unit with a back-end request out or data in transfer."""
        accepted_by_slot = {}
        for req in self.ftl.stream:
            accepted_by_slot.setdefault(req.slot, []).append(req.accepted)
        granted = {}
        events = []
        for cycle, release, tag, slot in self.trace:
            if not release:
                granted[slot] = cycle
            elif slot in granted:
                grant = granted.pop(slot)

                # Find the slot's first back-end request after its grant
                accepted = accepted_by_slot.get(slot, [])
                index = bisect.bisect_left(accepted, grant)
                if index < len(accepted) and accepted[index] <= cycle:
                    events.append((accepted[index], 1))
                    events.append((cycle, -1))
        events.sort()
        intervals = []
        count = 0
        start = None
        for cycle, delta in events:
            count += delta
            if count >= SLOTS and start is None:
                start = cycle
            elif count < SLOTS and start is not None:
                intervals.append((start, cycle))
                start = None
        return intervals
