"""AXI and stream port monitors"""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

BEAT_BYTES = 32


class AxiPortMonitor:
    """Records every handshake on the AXI channels of one master port of the harness with its cycle."""

    def __init__(self, dut, clock, cycles, prefix):
        self.dut = dut
        self.prefix = prefix
        self.clock = clock
        self.cycles = cycles
        self.ar = []
        self.r = []
        self.aw = []
        self.w_last = []
        self.b = []
        self.b_ids = []
        self.open_reads = {}
        self.open_writes = {}
        self.beat_cycles = {}
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def forget_outstanding(self):
        """Drop the reads and writes cut by a hard reset."""
        self.open_reads = {}
        self.open_writes = {}

    # Counts
    @property
    def reads_outstanding(self):
        return sum(len(queue) for queue in self.open_reads.values())

    @property
    def writes_outstanding(self):
        return sum(self.open_writes.values())

    def arrival(self, addr):
        """Cycles in which the beat holding host byte addr was taken, in order."""
        return self.beat_cycles.get(addr - addr % BEAT_BYTES, [])

    def reads_touching(self, lo, hi, since=0):
        return [item for item in self.ar if item[0] >= since and item[2] < hi and lo < item[2] + item[3] * BEAT_BYTES]

    # Sampling
    async def _run(self):
        dut = self.dut
        port = {name: getattr(dut, f"{self.prefix}_{name}") for name in (
            "arvalid", "arready", "arid", "araddr", "arlen", "rvalid", "rready", "rid", "rlast", "awvalid",
            "awready", "awid", "awaddr", "awlen", "wvalid", "wready", "wlast", "bvalid", "bready", "bid")}
        edge = RisingEdge(self.clock)
        while True:
            await edge
            if not int(dut.rst_n.value):
                continue
            now = self.cycles.now
            if int(port["arvalid"].value) and int(port["arready"].value):
                arid = int(port["arid"].value)
                addr = int(port["araddr"].value)
                beats = int(port["arlen"].value) + 1
                self.ar.append((now, arid, addr - addr % BEAT_BYTES, beats))
                self.open_reads.setdefault(arid, deque()).append([addr - addr % BEAT_BYTES, 0])
            if int(port["rvalid"].value) and int(port["rready"].value):
                rid = int(port["rid"].value)
                last = int(port["rlast"].value)
                queue = self.open_reads.get(rid)
                addr = None
                if queue:
                    entry = queue[0]
                    addr = entry[0] + BEAT_BYTES * entry[1]
                    entry[1] += 1
                    if last:
                        queue.popleft()
                    self.beat_cycles.setdefault(addr, []).append(now)
                self.r.append((now, rid, addr, last))
            if int(port["awvalid"].value) and int(port["awready"].value):
                self.aw.append((now, int(port["awaddr"].value), int(port["awlen"].value) + 1))
                awid = int(port["awid"].value)
                self.open_writes[awid] = self.open_writes.get(awid, 0) + 1
            if int(port["wvalid"].value) and int(port["wready"].value) and int(port["wlast"].value):
                self.w_last.append(now)
            if int(port["bvalid"].value) and int(port["bready"].value):
                # A response with nothing outstanding on its ID is recorded and leaves the counts alone
                bid = int(port["bid"].value)
                self.b.append(now)
                self.b_ids.append(bid)
                if self.open_writes.get(bid):
                    self.open_writes[bid] -= 1


class HostPortMonitor(AxiPortMonitor):
    """Records every handshake on the host AXI channels with its cycle."""

    def __init__(self, dut, clock, cycles):
        super().__init__(dut, clock, cycles, "host_axi")


class StreamPortMonitor:
    """Records the cycle and chosen fields of every transfer on one valid/ready port of the harness."""

    def __init__(self, dut, clock, cycles, prefix, fields=()):
        self.clock = clock
        self.cycles = cycles
        self.reset = dut.rst_n
        self.valid = getattr(dut, f"{prefix}_valid")
        self.ready = getattr(dut, f"{prefix}_ready")
        self.fields = [(name, getattr(dut, f"{prefix}_{name}")) for name in fields]
        self.transfers = []
        self._task = None

    def start(self):
        self._task = cocotb.start_soon(self._run())

    def stop(self):
        if self._task is not None:
            self._task.cancel()
            self._task = None

    def since(self, cycle):
        return [t for t in self.transfers if t[0] >= cycle]

    async def _run(self):
        edge = RisingEdge(self.clock)
        while True:
            await edge
            if int(self.reset.value) and int(self.valid.value) and int(self.ready.value):
                self.transfers.append((self.cycles.now,) + tuple(int(handle.value) for _, handle in self.fields))
