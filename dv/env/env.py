"""Top-level pyuvm environment"""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_test

from model import NvmeModel

from .axi_mem import AxiLatencyMemory, throttle_master
from .backend import FtlModel
from .coverage import Coverage
from .firmware import FirmwareModel
from .host import HostDriver
from .latency import LatencyMonitor
from .scoreboard import Scoreboard
from .streams import CycleCounter

CLOCK_NS = 2

# Full sizes of the specification, which a build keeps unless it is the reduced layout build
FULL_SIZES = dict(QUEUES=129, TAGS=4096, NAMESPACES=32, VECTORS=129, SLOTS=128, RD_TAGS=128, WALK_LANES=8,
                  SCHED_CONTEXTS=256, TRK_ENTRIES=256, TRK_SETS=64, ARB_ENTRIES=32, BUF_BANKS=64,
                  WALK_EXT_DEPTH=32, WALK_UNIT_DEPTH=8, DMA_PARK_ENTRIES=256, TRK_PARK_DEPTH=48,
                  TRK_MISS_IDS=48, TRK_WAIT_DEPTH=28)


class TbConfig:
    """Build options and partner-model settings of one run."""

    def __init__(self, **overrides):
        self.pi_en = os.environ.get("BNV_PI_EN", "1") == "1"
        self.sgl_en = os.environ.get("BNV_SGL_EN", "1") == "1"
        self.wrr_en = os.environ.get("BNV_WRR_EN", "1") == "1"
        self.seed = int(os.environ.get("BNV_SEED", "1"))

        # Take the build's sizes: queues 0 to queues - 1 with queue 0 the admin queue, NSIDs 1 to
        # namespaces and MSI-X vectors 0 to vectors - 1
        sizes = {name: int(os.environ.get(f"BNV_{name}", value)) for name, value in FULL_SIZES.items()}
        self.queues = sizes["QUEUES"]
        self.tags = sizes["TAGS"]
        self.namespaces = sizes["NAMESPACES"]
        self.vectors = sizes["VECTORS"]
        self.slots = sizes["SLOTS"]
        self.host_latency = 400
        self.dram_latency = 60
        self.be_latency = 2000
        self.be_jitter = 0
        self.be_stream = False
        self.host_write_delay = None
        self.dram_write_delay = None
        self.host_busy = 0
        self.host_back_to_back = False
        self.dram_busy = 0
        self.be_busy = 0
        self.reorder = os.environ.get("BNV_REORDER", "1") == "1"
        self.watchdog = 200_000
        self.bar_busy = 0
        self.fw_busy = 0
        for key, value in overrides.items():
            setattr(self, key, value)


class PartnerModels(uvm_component):
    """Host memory, DRAM, FTL back end and firmware on the harness ports."""

    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = ConfigDB().get(self, "", "CFG")
        dut, cfg = self.dut, self.cfg
        self.cycles = CycleCounter(dut.clk)
        self.host_mem = AxiLatencyMemory(dut, "host_axi", dut.clk, dut.rst_n, self.cycles,
                                         cfg.host_latency, cfg.seed * 11 + 1, busy_percent=cfg.host_busy,
                                         reorder=cfg.reorder, back_to_back=cfg.host_back_to_back, name="host",
                                         write_delay=cfg.host_write_delay)
        self.dram = AxiLatencyMemory(dut, "dram_axi", dut.clk, dut.rst_n, self.cycles,
                                     cfg.dram_latency, cfg.seed * 11 + 2, busy_percent=cfg.dram_busy,
                                     reorder=cfg.reorder, name="dram", write_delay=cfg.dram_write_delay)
        self.ftl = FtlModel(dut, dut.clk, dut.rst_n, self.cycles, cfg.seed * 11 + 3,
                            latency=cfg.be_latency, jitter=cfg.be_jitter, busy_percent=cfg.be_busy,
                            stream=cfg.be_stream)
        self.firmware = FirmwareModel(dut, dut.clk, dut.rst_n, self.cycles, self.logger)
        self.host = HostDriver(dut, dut.clk, dut.rst_n, self.cycles, self.host_mem, self.logger)
        if cfg.bar_busy or cfg.fw_busy:
            rng = random.Random(cfg.seed * 11 + 4)
            throttle_master(self.host.bar, rng, cfg.bar_busy)
            throttle_master(self.firmware.axil, rng, cfg.fw_busy)

    def start(self):
        self.cycles.start()
        self.host_mem.start()
        self.dram.start()
        self.ftl.start()
        self.host.start()

    def partner_reset(self):
        self.host_mem.flush_state()
        self.dram.flush_state()
        self.ftl.partner_reset()


class Watchdog(uvm_component):
    """Fails a test that runs past its cycle budget."""

    def build_phase(self):
        self.limit = ConfigDB().get(self, "", "CFG").watchdog
        self.fired = False

    async def run_phase(self):
        # Sleep on a timer rather than count every edge in Python, then end on an edge
        await Timer(self.limit * CLOCK_NS, unit="ns")
        await RisingEdge(cocotb.top.clk)
        self.fired = True
        self.logger.error("watchdog: test still running after %d cycles", self.limit)
        raise AssertionError(f"watchdog fired after {self.limit} cycles")


class NvmeEnv(uvm_env):
    def build_phase(self):
        cfg = ConfigDB().get(self, "", "CFG")
        self.partners = PartnerModels("partners", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.latency = LatencyMonitor("latency", self)
        self.watchdog = Watchdog("watchdog", self)
        self.model = NvmeModel(sgl_en=cfg.sgl_en, pi_en=cfg.pi_en, queues=cfg.queues,
                               namespaces=cfg.namespaces)
        self.coverage = Coverage()

    def connect_phase(self):
        p = self.partners
        self.scoreboard.connect(p.host, self.model, self.coverage)
        p.host.coverage = self.coverage
        self.latency.connect(p.host, p.host_mem, p.ftl, p.cycles)


class BaseTest(uvm_test):
    """Clock, reset with random initial state, then the test body."""

    config = {}

    def build_phase(self):
        self.cfg = TbConfig(**self.config)
        ConfigDB().set(None, "*", "CFG", self.cfg)
        self.env = NvmeEnv("env", self)
        self.errors = []

    def start_of_simulation_phase(self):
        dut = cocotb.top
        dut.clk.value = 0
        dut.rst_n.value = 0
        dut.msix_enable.value = 1
        dut.func_mask.value = 0

    @property
    def dut(self):
        return cocotb.top

    @property
    def p(self):
        return self.env.partners

    @property
    def now(self):
        return self.env.partners.cycles.now

    def info(self, text, *args):
        self.logger.info(text, *args)

    def check(self, condition, text):
        if not condition:
            self.errors.append(text)
            self.logger.error("check failed: %s", text)
        return condition

    async def cycles(self, n):
        await ClockCycles(self.dut.clk, n)

    READY_PORTS = ["bar_axi_awready", "bar_axi_wready", "bar_axi_arready", "fw_axil_awready",
                   "fw_axil_wready", "fw_axil_arready", "host_axi_rready", "host_axi_bready",
                   "dram_axi_rready", "dram_axi_bready", "be_rdata_ready", "be_rsp_ready"]

    async def hard_reset(self, cycles=16):
        """Assert rst_n with the partner models; returns ready outputs seen high during reset."""
        self.dut.rst_n.value = 0
        await self.cycles(1)
        self.p.partner_reset()
        ready_high = set()
        for _ in range(cycles - 1):
            await self.cycles(1)
            for name in self.READY_PORTS:
                if int(getattr(self.dut, name).value):
                    ready_high.add(name)
        self.dut.rst_n.value = 1
        return ready_high

    async def run_phase(self):
        self.raise_objection()
        try:
            await Timer(CLOCK_NS, unit="ns")
            self.dut.clock_run.value = 1
            cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
            self.p.start()
            await self.cycles(16)
            self.dut.rst_n.value = 1
            await self.cycles(4)
            self.info("reset released, cycle %d", self.now)
            await self.body()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def check_phase(self):
        self.env.coverage.save()
        errors = list(self.errors) + list(self.env.scoreboard.errors) + list(self.p.ftl.errors)
        for text in errors[:40]:
            self.logger.error("%s", text)
        assert not errors, f"{len(errors)} check(s) failed, first: {errors[0]}"
