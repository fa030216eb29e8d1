"""Host AXI port monitor"""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge

BEAT_BYTES = 32


class HostPortMonitor:
    """Records every handshake on the host AXI channels with its cycle."""

    def __init__(self, dut, clock, cycles):
        self.dut = dut
        self.clock = clock
        self.cycles = cycles
        self.ar = []
        self.r = []
        self.aw = []
        self.w_last = []
        self.b = []
        self.open_reads = {}
        self.open_writes = 0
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
        self.open_writes = 0

    # Counts
    @property
    def reads_outstanding(self):
        return sum(len(queue) for queue in self.open_reads.values())

    @property
    def writes_outstanding(self):
        return self.open_writes

    def arrival(self, addr):
        """Cycles in which the beat holding host byte addr was taken, in order."""
        return self.beat_cycles.get(addr - addr % BEAT_BYTES, [])

    def reads_touching(self, lo, hi, since=0):
        return [item for item in self.ar if item[0] >= since and item[2] < hi and lo < item[2] + item[3] * BEAT_BYTES]

    # Sampling
    async def _run(self):
        dut = self.dut
        edge = RisingEdge(self.clock)
        while True:
            await edge
            if not int(dut.rst_n.value):
                continue
            now = self.cycles.now
            if int(dut.host_axi_arvalid.value) and int(dut.host_axi_arready.value):
                arid = int(dut.host_axi_arid.value)
                addr = int(dut.host_axi_araddr.value)
                beats = int(dut.host_axi_arlen.value) + 1
                self.ar.append((now, arid, addr - addr % BEAT_BYTES, beats))
                self.open_reads.setdefault(arid, deque()).append([addr - addr % BEAT_BYTES, 0])
            if int(dut.host_axi_rvalid.value) and int(dut.host_axi_rready.value):
                rid = int(dut.host_axi_rid.value)
                last = int(dut.host_axi_rlast.value)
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
            if int(dut.host_axi_awvalid.value) and int(dut.host_axi_awready.value):
                self.aw.append((now, int(dut.host_axi_awaddr.value), int(dut.host_axi_awlen.value) + 1))
                self.open_writes += 1
            if int(dut.host_axi_wvalid.value) and int(dut.host_axi_wready.value) and int(dut.host_axi_wlast.value):
                self.w_last.append(now)
            if int(dut.host_axi_bvalid.value) and int(dut.host_axi_bready.value):
                self.b.append(now)
                self.open_writes -= 1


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
