"""Gate-level tests in Icarus"""

import os
import re
import time
import warnings

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from cocotb_top import NvmeTest
from env.env import CLOCK_NS

warnings.filterwarnings("ignore", category=DeprecationWarning)

# Control outputs are the valid, ready, interrupt and response outputs of every port
CONTROL = re.compile(r"(valid|ready|irq|resp)$")
RESET_CYCLES = 16
CHECK_CYCLES = 64
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?([\w$]+)\s*;")


def read_ports(path, module):
    """Return the direction and width of each port of one module of a Verilog netlist."""
    ports = {}
    inside = False
    with open(path) as netlist:
        for line in netlist:
            if not inside:
                inside = re.match(rf"\s*module\s+\\?{re.escape(module)}\s*\(", line) is not None
                continue
            if line.lstrip().startswith("endmodule"):
                break
            match = PORT.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports[name] = (direction, width)
    if not ports:
        raise ValueError(f"no ports of {module} in {path}")
    return ports


def is_known(handle):
    return not re.search(r"[^01]", str(handle.value))


class XMonitor:
    """Checks the control outputs for X and Z on every falling clock edge after reset."""

    def __init__(self, dut, names, log):
        self.handles = [(name, getattr(dut, name)) for name in names]
        self.clock = dut.clk
        self.reset = dut.rst_n
        self.log = log
        self.checked = 0
        self.unknown = {}

    def unknown_now(self):
        return [name for name, handle in self.handles if not is_known(handle)]

    async def run(self):
        await RisingEdge(self.reset)
        edge = FallingEdge(self.clock)
        while True:
            await edge
            for name, handle in self.handles:
                if name not in self.unknown and not is_known(handle):
                    self.unknown[name] = self.checked
                    self.log.error("gls: %s=%s unknown in cycle %d after reset", name, handle.value, self.checked)
            self.checked += 1


def tie_undriven_inputs(dut, ports, log):
    """Drive every input that nothing has driven to 0, as a neighbour in reset would."""
    tied = []
    for name, (direction, _) in ports.items():
        if direction == "input" and name not in ("clk", "rst_n"):
            handle = getattr(dut, name)
            if not is_known(handle):
                handle.value = 0
                tied.append(name)
    log.info("gls: %d undriven inputs tied to 0: %s", len(tied), " ".join(tied))


def gls_ports():
    return read_ports(os.environ["BNV_GLS_PORTS"], os.environ["BNV_GLS_TOP"])


def control_outputs(ports):
    return [name for name, (direction, _) in ports.items() if direction == "output" and CONTROL.search(name)]


# One unit's netlist alone, every input at 0
@cocotb.test()
async def UnitResetTest(dut):
    log = dut._log
    ports = gls_ports()
    names = control_outputs(ports)
    log.info("gls: %d control outputs of %d ports: %s", len(names), len(ports), " ".join(names))
    assert names, "no control output found"

    # Hold every input at 0 and reset from the unknown initial state
    dut.clk.value = 0
    dut.rst_n.value = 0
    for name, (direction, _) in ports.items():
        if direction == "input" and name not in ("clk", "rst_n"):
            getattr(dut, name).value = 0
    monitor = XMonitor(dut, names, log)
    cocotb.start_soon(monitor.run())
    await Timer(CLOCK_NS, unit="ns")
    log.info("gls: %d of %d control outputs unknown before the first clock edge", len(monitor.unknown_now()),
             len(names))
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    start = time.monotonic()
    await ClockCycles(dut.clk, RESET_CYCLES)
    dut.rst_n.value = 1
    log.info("gls: %d reset cycles in %.1f s", RESET_CYCLES, time.monotonic() - start)

    # Check the control outputs after reset
    start = time.monotonic()
    await ClockCycles(dut.clk, CHECK_CYCLES)
    seconds = time.monotonic() - start
    log.info("gls: %d idle cycles in %.1f s, %.1f cycles a second", CHECK_CYCLES, seconds, CHECK_CYCLES / seconds)
    assert not monitor.unknown, f"unknown control outputs after reset: {monitor.unknown}"
    assert monitor.checked >= CHECK_CYCLES - 1, f"only {monitor.checked} cycles checked"
    log.info("gls: every control output known for %d cycles after reset", monitor.checked)


# The whole netlist in the top-level harness
class GlsTest(NvmeTest):
    """Checks the control outputs from reset on and reports the simulation speed."""

    # The partner latencies are cut, because the test checks function and Icarus is slow on the netlist
    config = dict(host_latency=40, dram_latency=20, be_latency=100, watchdog=100_000)

    async def run_phase(self):
        self.raise_objection()
        try:
            self.ports = gls_ports()
            self.monitor = XMonitor(self.dut, control_outputs(self.ports), self.logger)
            cocotb.start_soon(self.monitor.run())
            cocotb.start_soon(self.report_speed())

            # Let the partner models drive their ports first
            await Timer(1, unit="ps")
            tie_undriven_inputs(self.dut, self.ports, self.logger)
            self.info("gls: %d of %d control outputs unknown before the first clock edge",
                      len(self.monitor.unknown_now()), len(self.monitor.handles))
            await super().run_phase()
        finally:
            self.drop_objection()

    async def report_speed(self):
        await RisingEdge(self.dut.rst_n)
        start = time.monotonic()
        limit = 60 * float(os.environ.get("BNV_GLS_MINUTES", "60"))
        while True:
            await ClockCycles(self.dut.clk, 200)
            seconds = time.monotonic() - start
            self.info("gls: cycle %d, %.2f cycles a second since reset", self.now, self.now / seconds)
            if seconds > limit:
                self.check(False, f"still running after {seconds / 60:.0f} minutes at cycle {self.now}, "
                           f"{self.now / seconds:.2f} cycles a second")
                raise AssertionError("gate-level simulation past its time limit")

    async def reset_known(self):
        names = [name for name, _ in self.monitor.handles]
        self.info("gls: checking %d control outputs: %s", len(names), " ".join(names))
        await self.cycles(CHECK_CYCLES)
        known = self.check(not self.monitor.unknown,
                           f"unknown control outputs after reset: {self.monitor.unknown}")
        if known:
            self.info("gls: every control output known for %d cycles after reset", self.monitor.checked)
        return known


@pyuvm.test()
class ResetKnownTest(GlsTest):
    async def body(self):
        await self.reset_known()


@pyuvm.test()
class IdleReadWriteTest(GlsTest):
    async def body(self):
        if not await self.reset_known():
            return
        await self.bring_up(queues=(1,), depth=16)
        self.info("gls: idle 4 KiB write at cycle %d", self.now)
        write = await self.rw(1, "w", 1, 0x1000, 8)
        self.info("gls: idle 4 KiB read of the written blocks at cycle %d", self.now)
        read = await self.rw(1, "r", 1, 0x1000, 8)
        self.check(write.completed is not None and read.completed is not None, "no CQE for the write or the read")
        self.check(not self.monitor.unknown,
                   f"unknown control outputs during the test: {self.monitor.unknown}")
        self.info("gls: control outputs known for %d cycles, test done at cycle %d", self.monitor.checked, self.now)
        self.sb.final_check()
