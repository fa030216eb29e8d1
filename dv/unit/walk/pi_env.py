"""Protection engine testbench environment"""

import os
from collections import deque

import cocotb
from cocotb.triggers import Event
from pyuvm import ConfigDB, uvm_env, uvm_scoreboard, uvm_subscriber

from bnv_types import BE_WBEAT, PI_CTX, PI_RES
from pi_model import expect_unit
from stream_agent import StreamAgent, StreamConfig

SIDES = ("wr", "rd")
CLOCK_NS = 2
LATENCY = 3


class PiConfig:
    """Seed and stream stalls of one protection engine test."""

    def __init__(self, seed, busy):
        # A seed offset from the environment gives other fixed streams for soak runs
        self.seed = seed + 1000 * int(os.environ.get("BNV_SEED_OFFSET", "0"))
        self.busy = busy


class PiUnit:
    """One unit as the scoreboard saw it: context, beats in and out, result."""

    def __init__(self, ctx):
        self.ctx = ctx
        self.beats_in = []
        self.expect_beats = None
        self.expect_status = None
        self.beats_out = []
        self.result = None
        self.result_time = None


class PiScoreboard(uvm_scoreboard):
    """Predicts each unit's beats and result from pi_model and checks one direction.

    Units are framed from the input streams: the next context and the input
    beats up to the one with last set. Output beats and results must follow
    in unit order. Only bnv_pi_wr poisons a failed unit. Transfers are
    checked as the monitors publish them, so the order in which monitors of
    one clock edge run does not matter.
    """

    def build_phase(self):
        self.side = ConfigDB().get(self, "", "SIDE")
        self.ctx_export = uvm_subscriber.uvm_AnalysisImp("ctx_export", self, self.write_ctx)
        self.in_export = uvm_subscriber.uvm_AnalysisImp("in_export", self, self.write_in)
        self.out_export = uvm_subscriber.uvm_AnalysisImp("out_export", self, self.write_out)
        self.res_export = uvm_subscriber.uvm_AnalysisImp("res_export", self, self.write_res)
        self.errors = []
        self.units = []
        self.answered = Event()
        self.restart()

    def restart(self):
        """Forget every unit in flight, as after a reset."""
        self.contexts = deque()
        self.beats = deque()
        self.open = deque()
        self.filling = None
        self.outs = deque()
        self.results = deque()
        self.in_times = deque()

    def fail(self, message):
        if len(self.errors) < 20:
            self.logger.error(message)
        self.errors.append(message)

    def pending(self):
        """Units framed but not yet answered in full."""
        return len(self.open) + int(self.filling is not None)

    def write_ctx(self, transfer):
        self.contexts.append((PI_CTX.unpack(transfer.word), transfer.time))
        self.frame()

    def write_in(self, transfer):
        self.beats.append(transfer)
        self.frame()

    def write_out(self, transfer):
        # Check that no beat leaves before the pipeline latency
        if self.in_times:
            taken = self.in_times.popleft()
            if transfer.time < taken + LATENCY * CLOCK_NS:
                self.fail(f"{self.side}: beat out {(transfer.time - taken) / CLOCK_NS:.0f} "
                          f"cycles after it was taken")
        self.outs.append(transfer.word)
        self.compare()

    def write_res(self, transfer):
        self.results.append((PI_RES.unpack(transfer.word), transfer.time))
        self.compare()

    def frame(self):
        while self.beats:
            if self.filling is None:
                if not self.contexts:
                    return
                ctx, ctx_time = self.contexts.popleft()
                if self.beats[0].time < ctx_time:
                    self.fail(f"{self.side}: beat taken before its unit's context")
                self.filling = PiUnit(ctx)
            unit = self.filling
            beat = self.beats.popleft()
            word = beat.word
            unit.beats_in.append(word)
            self.in_times.append(beat.time)
            if BE_WBEAT.unpack(word)["last"]:
                self.filling = None
                try:
                    unit.expect_beats, unit.expect_status = expect_unit(unit.ctx, unit.beats_in,
                                                                        self.side == "wr")
                    self.open.append(unit)
                except ValueError as error:
                    self.fail(f"{self.side}: {error}")
        self.compare()

    def compare(self):
        while self.open:
            unit = self.open[0]
            count = len(unit.beats_in)
            if len(self.outs) < count or not self.results:
                break
            self.open.popleft()
            unit.beats_out = [self.outs.popleft() for _ in range(count)]
            unit.result, unit.result_time = self.results.popleft()
            slot = unit.ctx["slot"]
            if unit.beats_out != unit.expect_beats:
                first = next(i for i, (got, exp) in enumerate(zip(unit.beats_out,
                                                                  unit.expect_beats))
                             if got != exp)
                self.fail(f"{self.side} slot {slot}: beat {first} of {count} differs, got "
                          f"{BE_WBEAT.unpack(unit.beats_out[first])}, expected "
                          f"{BE_WBEAT.unpack(unit.expect_beats[first])}")
            if unit.result["slot"] != slot or unit.result["status"] != unit.expect_status:
                self.fail(f"{self.side} slot {slot}: result {unit.result}, expected status "
                          f"{unit.expect_status:#x}, ctx {unit.ctx}")
            self.units.append(unit)
            self.answered.set()
        if not self.open and self.filling is None and (self.outs or self.results):
            self.fail(f"{self.side}: {len(self.outs)} beats and {len(self.results)} results "
                      "with no unit in flight")
            self.outs.clear()
            self.results.clear()


class PiEnv(uvm_env):
    """Stream agents and a scoreboard for each direction of the protection engine."""

    def build_phase(self):
        self.dut = cocotb.top
        cfg = ConfigDB().get(self, "", "PI_CFG")
        self.agents = {}
        self.boards = {}
        index = 0
        for side in SIDES:
            for stream, source in (("ctx", True), ("in", True), ("out", False), ("res", False)):
                name = f"{side}_{stream}"
                ConfigDB().set(self, f"{name}*", "STREAM",
                               StreamConfig(f"{name}_valid", f"{name}_ready", name, source,
                                            cfg.seed * 37 + index, cfg.busy))
                self.agents[name] = StreamAgent.create(name, self)
                index += 1
            ConfigDB().set(self, f"{side}_board", "SIDE", side)
            self.boards[side] = PiScoreboard.create(f"{side}_board", self)
        self.dut.rst_n.value = 0

    def connect_phase(self):
        for side in SIDES:
            board = self.boards[side]
            for stream in ("ctx", "in", "out", "res"):
                monitor = self.agents[f"{side}_{stream}"].monitor
                monitor.ap.connect(getattr(board, f"{stream}_export"))

    def seqr(self, side, stream):
        return self.agents[f"{side}_{stream}"].seqr

    def driver(self, side, stream):
        return self.agents[f"{side}_{stream}"].driver

    def errors(self):
        out = []
        for board in self.boards.values():
            out += board.errors
        for agent in self.agents.values():
            out += agent.monitor.errors
        return out
