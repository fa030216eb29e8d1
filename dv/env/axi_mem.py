"""AXI memory with latency, reordering and backpressure"""

import logging
import os
import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge, Event
from cocotbext.axi import AxiBus
from cocotbext.axi.sparse_memory import SparseMemory
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource,
                                        AxiBTransaction, AxiRSource,
                                        AxiRTransaction, AxiWSink)

OKAY = 0
SLVERR = 2


def ready_pattern(rng, busy_percent):
    """Yield a random pause pattern (True = hold ready or valid low)."""
    while True:
        yield rng.randrange(100) < busy_percent


def throttle_master(master, rng, busy_percent):
    """Random pauses on every channel of a cocotbext-axi AXI4 or AXI4-Lite master."""
    for side in (master.write_if, master.read_if):
        for name in ("aw_channel", "w_channel", "b_channel", "ar_channel", "r_channel"):
            channel = getattr(side, name, None)
            if channel is not None:
                channel.set_pause_generator(ready_pattern(random.Random(rng.random()), busy_percent))


class AxiLatencyMemory:
    """AXI4 slave over a sparse memory.

    Read bursts return after a fixed latency. Bursts of different IDs are
    returned in random order once due, bursts of one ID in order. Write hooks
    see every completed write burst with the cycle of its last W beat.
    Write responses follow the last W beat at once, or after a delay drawn
    from write_delay (lo, hi) in cycles, in the order of the writes.
    """

    def __init__(self, dut, prefix, clock, reset, cycle_counter, read_latency,
                 seed, size=2**64, busy_percent=0, reorder=True, back_to_back=False, name="mem",
                 write_delay=None):
        self.name = name
        self.log = logging.getLogger(f"cocotb.tb.{name}")
        self.verbose = name in os.environ.get("BNV_LOG_AXI", "").split(",")
        self.clock = clock
        self.reset = reset
        self.cycles = cycle_counter
        self.read_latency = read_latency
        self.rng = random.Random(seed)
        self.reorder = reorder
        self.back_to_back = back_to_back
        self.returning = deque()
        self.mem = SparseMemory(size)
        self.bus = AxiBus.from_prefix(dut, prefix)
        self.data_bytes = len(self.bus.write.w.wdata) // 8
        self.ar = AxiARSink(self.bus.read.ar, clock, reset, False)
        self.r = AxiRSource(self.bus.read.r, clock, reset, False)
        self.aw = AxiAWSink(self.bus.write.aw, clock, reset, False)
        self.w = AxiWSink(self.bus.write.w, clock, reset, False)
        self.b = AxiBSource(self.bus.write.b, clock, reset, False)
        self.patterns = {}
        if busy_percent:
            for channel in (self.ar, self.aw, self.w, self.r, self.b):
                self.patterns[channel] = ready_pattern(random.Random(self.rng.random()), busy_percent)
                channel.set_pause_generator(self.patterns[channel])
        self.write_hold = None
        self.write_hooks = []
        self.read_hooks = []
        self.read_done_hooks = []
        self.read_error = lambda addr, length: False
        self.write_error = lambda addr, length: False
        self.read_delay = lambda addr, length: 0
        self.write_faults = []
        self.pending = {}
        self.outstanding_reads = 0
        self.read_wake = Event()

        # Delayed write responses. With writes_land_at_response set, a write changes the memory only
        # when its response is sent, so a read issued before that response returns the old data
        self.write_delay = write_delay
        self.writes_land_at_response = False
        self.write_rng = random.Random(seed + 1)
        self.responses = deque()
        self.response_wake = Event()
        self.last_response_due = 0
        self.writes_outstanding = 0
        self._tasks = []

    # Start and stop
    def start(self):
        self._tasks = [cocotb.start_soon(self._read_accept()),
                       cocotb.start_soon(self._read_return()),
                       cocotb.start_soon(self._write_loop()),
                       cocotb.start_soon(self._write_response())]
        if self.back_to_back:
            self._tasks.append(cocotb.start_soon(self._read_last_monitor()))

    def flush_state(self):
        """Forget every burst in flight (partner reset)."""
        self.pending.clear()
        self.returning.clear()
        self.outstanding_reads = 0
        self.read_wake.set()
        self.responses.clear()
        self.writes_outstanding = 0
        for channel in (self.ar, self.aw, self.w, self.r, self.b):
            channel.clear()

        # Restart the write loop, which may be waiting for the beats of a burst cut by the reset
        if self._tasks:
            self._tasks[2].cancel()
            self._tasks[2] = cocotb.start_soon(self._write_loop())

    def fail_writes(self, start, length, count=None):
        """Answer SLVERR to the next count write bursts that touch [start, start + length), or to all of them.

        Returns the fault record, whose writes list gets (cycle, failed) for every burst that touched the range.
        """
        fault = dict(start=start, end=start + length, left=count, writes=[])
        self.write_faults.append(fault)
        return fault

    def clear_write_faults(self):
        self.write_faults = []

    def _write_fault(self, written, cycle):
        failed = False
        for fault in self.write_faults:
            if not any(a < fault["end"] and fault["start"] < a + len(d) for a, d in written):
                continue
            hit = fault["left"] is None or fault["left"] > 0
            if hit and fault["left"] is not None:
                fault["left"] -= 1
            fault["writes"].append((cycle, hit))
            failed = failed or hit
        return failed

    # Write address hold
    def hold_writes(self, cycles=None):
        """Hold AWREADY low for cycles clock cycles from the next edge, or until release_writes."""
        base = self.patterns.get(self.aw)
        self.write_hold = dict(start=self.cycles.now, cycles=cycles)

        def pattern():
            count = 0
            while cycles is None or count < cycles:
                yield True
                count += 1
            if base is None:
                yield False
            else:
                yield from base

        self.aw.set_pause_generator(pattern())

    def release_writes(self):
        self.aw.set_pause_generator(self.patterns.get(self.aw))
        if self.aw not in self.patterns:
            self.aw.pause = False
        self.write_hold = None

    def send_stale_write_response(self, awid):
        """Return one write response for an ID with nothing outstanding."""
        self.b.send_nowait(AxiBTransaction(bid=awid, bresp=OKAY))

    def send_stale_read(self, arid):
        """Return one read beat for an ID with nothing outstanding."""
        self.r.send_nowait(AxiRTransaction(rid=arid, rdata=0, rresp=OKAY, rlast=1))

    # Read address channel
    async def _read_accept(self):
        while True:
            txn = await self.ar.recv()
            burst_len = int(txn.arlen) + 1
            size = 1 << int(txn.arsize)
            addr = int(txn.araddr)
            arid = int(txn.arid)
            due = self.cycles.now + self.read_latency + self.read_delay(addr, burst_len * size)
            self.pending.setdefault(arid, deque()).append((due, addr, burst_len, size))
            self.outstanding_reads += 1
            self.read_wake.set()
            if self.verbose:
                self.log.info("%s AR id %d addr %#x len %d size %d", self.name, arid, addr, burst_len, size)
            for hook in self.read_hooks:
                hook(addr, burst_len * size, arid, self.cycles.now)

    # Read data channel
    async def _read_return(self):
        edge = RisingEdge(self.clock)
        while True:
            if not self.outstanding_reads:
                self.read_wake.clear()
                await self.read_wake.wait()
            await edge
            if self.reset.value == 0:
                continue
            # Queue the next burst behind the last beat in flight, so that bursts follow back to back
            if self.r.count() > int(self.back_to_back):
                continue
            now = self.cycles.now
            ready_ids = [i for i, q in self.pending.items() if q and q[0][0] <= now]
            if not ready_ids:
                continue
            arid = self.rng.choice(ready_ids) if self.reorder else min(
                ready_ids, key=lambda i: self.pending[i][0][0])
            _, addr, burst_len, size = self.pending[arid].popleft()
            self.outstanding_reads -= 1
            error = self.read_error(addr, burst_len * size)
            if self.verbose:
                self.log.info("%s R id %d addr %#x beats %d", self.name, arid, addr, burst_len)
            base = addr - addr % self.data_bytes
            for beat in range(burst_len):
                beat_addr = base + beat * self.data_bytes
                data = self.mem.read(beat_addr, self.data_bytes)
                self.r.send_nowait(AxiRTransaction(
                    rid=arid, rdata=int.from_bytes(data, "little"),
                    rresp=SLVERR if error else OKAY, rlast=beat == burst_len - 1))
            if self.back_to_back:
                self.returning.append((addr, burst_len * size, arid))
                continue
            await self.r.wait()
            for hook in self.read_done_hooks:
                hook(addr, burst_len * size, arid, self.cycles.now)

    async def _read_last_monitor(self):
        """Report each burst in the cycle its last beat is taken, when bursts are queued back to back."""
        edge = RisingEdge(self.clock)
        bus = self.bus.read.r
        while True:
            await edge
            if self.returning and bus.rvalid.value and bus.rready.value and bus.rlast.value:
                addr, length, arid = self.returning.popleft()
                for hook in self.read_done_hooks:
                    hook(addr, length, arid, self.cycles.now)

    # Write channels
    async def _write_loop(self):
        while True:
            aw = await self.aw.recv()
            self.writes_outstanding += 1
            addr = int(aw.awaddr)
            burst_len = int(aw.awlen) + 1
            awid = int(aw.awid)
            base = addr - addr % self.data_bytes
            written = []
            full = (1 << self.data_bytes) - 1
            for beat in range(burst_len):
                w = await self.w.recv()
                strb = int(w.wstrb)
                data = int(w.wdata).to_bytes(self.data_bytes, "little")
                beat_addr = base + beat * self.data_bytes

                # Take a full beat whole
                if strb == full:
                    written.append((beat_addr, data))
                    continue
                run_start = None
                for lane in range(self.data_bytes + 1):
                    on = lane < self.data_bytes and (strb >> lane) & 1
                    if on and run_start is None:
                        run_start = lane
                    elif not on and run_start is not None:
                        written.append((beat_addr + run_start, data[run_start:lane]))
                        run_start = None
            cycle = self.cycles.now
            if self.verbose:
                self.log.info("%s AW id %d addr %#x len %d bytes %d", self.name, awid, addr, burst_len,
                              sum(len(d) for _, d in written))
            error = self._write_fault(written, cycle)
            error = any(self.write_error(a, len(d)) for a, d in written) or error
            if not error and not self.writes_land_at_response:
                for a, d in written:
                    self.mem.write(a, d)
            for hook in self.write_hooks:
                hook(written, cycle, awid)
            if self.write_delay is None and not self.responses:
                self._respond(awid, error, written)
                continue

            # Queue the response behind the earlier ones, so that responses keep write order
            lo, hi = self.write_delay or (0, 0)
            due = max(self.last_response_due, cycle + self.write_rng.randint(lo, hi))
            self.last_response_due = due
            self.responses.append((due, awid, error, written))
            self.response_wake.set()

    def _respond(self, awid, error, written):
        if not error and self.writes_land_at_response:
            for a, d in written:
                self.mem.write(a, d)
        self.writes_outstanding -= 1
        self.b.send_nowait(AxiBTransaction(bid=awid, bresp=SLVERR if error else OKAY))

    async def _write_response(self):
        edge = RisingEdge(self.clock)
        while True:
            if not self.responses:
                self.response_wake.clear()
                await self.response_wake.wait()
            await edge
            while self.responses and self.responses[0][0] <= self.cycles.now:
                _, awid, error, written = self.responses.popleft()
                self._respond(awid, error, written)
