"""PRP and SGL walker testbench environment"""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, Event, FallingEdge
from cocotb.utils import get_sim_time
from pyuvm import ConfigDB, uvm_component, uvm_env, uvm_scoreboard, uvm_tlm_analysis_fifo

from bnv_types import (CTRL, HOST_RD_BEAT, HOST_RD_REQ, SEG, ST_SUCCESS, WALK_CTX, XFER_ERR,
                       XFER_REQ)
from stream_agent import StreamAgent, StreamConfig, Waker, send
from walk_model import PAGE, Command, HostMemory, expect_unit

CLOCK_NS = 2
NUM_SLOTS = 128


class WalkConfig:
    """Seed, stream stalls and build options of one walker test."""

    def __init__(self, seed, busy=0.3):
        # A seed offset from the environment gives other fixed streams for soak runs
        self.seed = seed + 1000 * int(os.environ.get("BNV_SEED_OFFSET", "0"))
        self.busy = busy
        self.sgl_enabled = os.environ.get("BNV_SGL_EN", "1") == "1"
        self.host_latency = (4, 60)


class SlotPool:
    """Slots handed to unit requests, each released when its unit is answered."""

    def __init__(self, rng):
        self.rng = rng
        self.free = list(range(NUM_SLOTS))
        self.waiters = {}
        self.freed = Event()

    async def alloc(self):
        while not self.free:
            self.freed.clear()
            await self.freed.wait()
        slot = self.free.pop(self.rng.randrange(len(self.free)))
        self.waiters[slot] = Event()
        return slot, self.waiters[slot]

    def release(self, slot):
        done = self.waiters.pop(slot, None)
        self.free.append(slot)
        self.freed.set()
        if done is not None:
            done.set()

    def reset(self):
        self.free = list(range(NUM_SLOTS))
        self.waiters = {}


class HostResponder(uvm_component):
    """Answers list reads in request order after a random latency each.

    Each read arrives after its own latency, so returns from the host come in
    any order. Reads are delivered in request order, as the DMA's reorder
    buffer delivers them, once every earlier read has arrived.
    """

    def build_phase(self):
        self.cfg = ConfigDB().get(self, "", "WALK_CFG")
        self.mem = ConfigDB().get(self, "", "HOST_MEM")
        self.rng = random.Random(self.cfg.seed * 31 + 7)
        self.requests = uvm_tlm_analysis_fifo("requests", self)
        self.activity = Waker.create("activity", self)
        self.latency = self.cfg.host_latency
        self.pending = deque()
        self.ready_at = 0
        self.reads = 0
        self.out_of_order = 0
        self.max_outstanding = 0
        self.errors = []
        # Reads to fail once: qword address and the number of the read that fails
        self.fail_once = {}
        self.failed_once = 0

    def connect(self, beats):
        self.beats = beats

    def busy(self):
        return bool(self.pending) or not self.beats.driver.idle()

    def flush(self):
        self.pending.clear()
        self.requests.flush()
        self.beats.driver.flush()

    def error(self, message):
        self.logger.error(message)
        self.errors.append(message)

    def take_requests(self):
        """Give each new read its arrival cycle, counted from the edge that took it."""
        while True:
            got, transfer = self.requests.try_get()
            if not got:
                return
            req = HOST_RD_REQ.unpack(transfer.word)
            addr, length = req["addr"], req["len"]
            if not 0 < length <= 512:
                self.error(f"list read of {length} bytes")
            if (addr % PAGE) + length > PAGE:
                self.error(f"list read {addr:#x}+{length} crosses a page")
            arrival = round(transfer.time / CLOCK_NS) + self.rng.randint(*self.latency)
            if self.pending and arrival < self.pending[-1][3]:
                self.out_of_order += 1
            self.ready_at = max(self.ready_at, arrival)
            self.pending.append((self.ready_at, addr, length, arrival))
            self.reads += 1
            self.max_outstanding = max(self.max_outstanding, len(self.pending))

    async def run_phase(self):
        clk = cocotb.top.clk
        while True:
            # Sleep until the oldest read is due, or until a read comes
            self.take_requests()
            if self.pending:
                wait = self.pending[0][0] - round(get_sim_time("ns") / CLOCK_NS)
                if wait > 0:
                    await ClockCycles(clk, wait)
            else:
                self.activity.event.clear()
                await self.activity.event.wait()
                continue
            self.take_requests()

            # Return the reads that are due, in order
            cycle = round(get_sim_time("ns") / CLOCK_NS)
            words = []
            while self.pending and self.pending[0][0] <= cycle:
                _, addr, length, _ = self.pending.popleft()
                err = int(self.mem.range_bad(addr, length))
                for qword in [q for q in self.fail_once if addr <= q < addr + length]:
                    self.fail_once[qword] -= 1
                    if self.fail_once[qword] == 0:
                        del self.fail_once[qword]
                        self.failed_once += 1
                        err = 1
                first = addr & ~31
                last = (addr + length - 1) & ~31
                for beat_addr in range(first, last + 32, 32):
                    data = int.from_bytes(self.mem.read_bytes(beat_addr, 32), "little")
                    words.append(HOST_RD_BEAT.pack(data=data, last=int(beat_addr == last), err=err))
            if words:
                await send(self.beats.seqr, *words)


class WalkScoreboard(uvm_scoreboard):
    """Predicts every unit's segments or error from walk_model and checks the answers.

    Contexts and unit requests come from the input monitors, answers from the
    segment and error monitors. Each cycle's transfers are taken in the order
    contexts, requests, answers, so a request sees a context written in its
    own cycle. Units must be answered in the order they were accepted, and a
    unit's segments must come out together. A failed unit sends the segments
    walked before its failure, then its error, then one bucket segment with
    last set that closes it.
    """

    def build_phase(self):
        self.cfg = ConfigDB().get(self, "", "WALK_CFG")
        self.mem = ConfigDB().get(self, "", "HOST_MEM")
        self.slots = ConfigDB().get(self, "", "SLOTS")
        self.ctx_fifo = uvm_tlm_analysis_fifo("ctx_fifo", self)
        self.xfer_fifo = uvm_tlm_analysis_fifo("xfer_fifo", self)
        self.seg_fifo = uvm_tlm_analysis_fifo("seg_fifo", self)
        self.xerr_fifo = uvm_tlm_analysis_fifo("xerr_fifo", self)
        self.activity = Waker.create("activity", self)
        self.last_request = None
        self.enabled = True
        self.contexts = {}
        self.prev_pages = {}
        self.failed = {}
        self.order = deque()
        self.units = {}
        self.units_checked = 0
        self.errors_checked = 0
        self.segments_checked = 0
        self.errors = []

    def fail(self, message):
        if len(self.errors) < 20:
            self.logger.error(message)
        self.errors.append(message)

    def restart(self):
        """Forget every unit in flight, as after a reset or a stop."""
        for fifo in (self.ctx_fifo, self.xfer_fifo, self.seg_fifo, self.xerr_fifo):
            fifo.flush()
        self.order.clear()
        self.units = {}

    @staticmethod
    def drain(fifo, keep_time=False):
        out = []
        while True:
            got, transfer = fifo.try_get()
            if not got:
                return out
            out.append(transfer if keep_time else transfer.word)

    async def run_phase(self):
        dut = cocotb.top
        fifos = (self.ctx_fifo, self.xfer_fifo, self.seg_fifo, self.xerr_fifo)
        while True:
            # Sleep while every stream is quiet
            if all(fifo.is_empty() for fifo in fifos):
                self.activity.event.clear()
                await self.activity.event.wait()
            await FallingEdge(dut.clk)
            contexts = self.drain(self.ctx_fifo)
            requests = self.drain(self.xfer_fifo, keep_time=True)
            segments = deque(SEG.unpack(word) for word in self.drain(self.seg_fifo))
            errors = deque(XFER_ERR.unpack(word) for word in self.drain(self.xerr_fifo))
            if not self.enabled:
                self.order.clear()
                self.units = {}
                self.last_request = None
                continue

            # Check that o_xfer_ready is high every other cycle at most
            # Count whole cycles, since clock edges can drift by a few picoseconds
            # between tests that each start their own clock
            for transfer in requests:
                if self.last_request is not None and \
                        round((transfer.time - self.last_request) / CLOCK_NS) < 2:
                    self.fail(f"unit requests taken in two cycles in a row, at "
                              f"{self.last_request} and {transfer.time} ns")
                self.last_request = transfer.time
            for word in contexts:
                ctx = WALK_CTX.unpack(word)
                self.contexts[ctx["tag"]] = ctx
                self.prev_pages[ctx["tag"]] = set()
                self.failed.pop(ctx["tag"], None)
            for transfer in requests:
                self.predict(XFER_REQ.unpack(transfer.word))
            self.answer(segments, errors)

    def predict(self, req):
        ctx = self.contexts.get(req["tag"])
        slot = req["slot"]
        if ctx is None:
            self.fail(f"unit for tag {req['tag']} with no context written")
            return
        if slot in self.units:
            self.fail(f"unit request for slot {slot}, which is still in use")
        cmd = Command(ctx["tag"], ctx["psdt"], ctx["dptr1"], ctx["dptr2"], ctx["mptr"],
                      bool(ctx["lbads4k"]), bool(ctx["host_meta"]), bool(ctx["ext_lba"]),
                      ctx["nlb"], bool(req["c2h"]), bool(ctx["dsm"]), ctx["dsm_nr"])
        status, segments, pages, poison = expect_unit(cmd, self.mem, req["first_block"],
                                                      req["nblocks"], self.prev_pages[cmd.tag],
                                                      self.cfg.sgl_enabled)
        if cmd.tag in self.failed:
            status, segments, pages = self.failed[cmd.tag], [], set()
        elif poison:
            self.failed[cmd.tag] = status
        self.prev_pages[cmd.tag] = pages
        self.units[slot] = dict(cmd=cmd, status=status, segments=segments, got=[],
                                first_block=req["first_block"], err=None)
        self.order.append(slot)

    def answer(self, segments, errors):
        # Take this cycle's answers in the order of the units they belong to
        while segments or errors:
            head = self.order[0] if self.order else None
            if errors and (errors[0]["slot"] == head or not segments):
                err = errors.popleft()
                self.fail_unit(err["slot"], err)
                continue
            seg = segments.popleft()
            unit = self.units.get(seg["slot"])
            if unit is None:
                self.fail(f"segment for idle slot {seg['slot']}: {seg}")
                continue
            if seg["slot"] != head:
                self.fail(f"segment for slot {seg['slot']} while the unit of slot {head} "
                          "accepted before it is unanswered")
            if unit["err"] is not None:
                closing = dict(bucket=1, len=1, slot_off=0, last=1, tag=unit["cmd"].tag,
                               c2h=int(unit["cmd"].c2h))
                if any(seg[key] != value for key, value in closing.items()):
                    self.fail(f"slot {seg['slot']}: segment after the error is not the closing "
                              f"bucket segment: {seg}")
                self.close(seg["slot"], unit["err"])
                continue
            unit["got"].append(seg)
            if seg["last"]:
                self.close(seg["slot"], None)

    def fail_unit(self, slot, err):
        """Check an error against the segments already sent, then wait for the closing segment."""
        unit = self.units.get(slot)
        if unit is None:
            self.fail(f"error for idle slot {slot}")
            return
        cmd = unit["cmd"]
        where = f"tag {cmd.tag} slot {slot} block {unit['first_block']}"
        if self.order and self.order[0] != slot:
            self.fail(f"{where}: error ahead of the unit of slot {self.order[0]}")
        if unit["err"] is not None:
            self.fail(f"{where}: second error")
        unit["err"] = err

    def close(self, slot, err):
        unit = self.units.get(slot)
        if unit is None:
            self.fail(f"error for idle slot {slot}")
            return
        cmd = unit["cmd"]
        where = f"tag {cmd.tag} slot {slot} block {unit['first_block']}"
        if self.order and self.order[0] != slot:
            self.fail(f"{where}: answered ahead of the unit of slot {self.order[0]}")
        if slot in self.order:
            self.order.remove(slot)
        if err is not None:
            got = [dict(addr=0 if s["bucket"] else s["addr"], len=s["len"], slot_off=s["slot_off"],
                        bucket=s["bucket"]) for s in unit["got"]]
            if err["tag"] != cmd.tag or err["status"] != unit["status"]:
                self.fail(f"{where}: error status {err['status']:#x}, expected {unit['status']:#x}")
            elif got != unit["segments"]:
                self.fail(f"{where}: segments before the error differ\n  got {got}\n"
                          f"  exp {unit['segments']}")
            for seg in unit["got"]:
                if seg["last"] or seg["tag"] != cmd.tag or seg["c2h"] != int(cmd.c2h):
                    self.fail(f"{where}: last, tag or direction wrong before the error")
            self.errors_checked += 1
            self.segments_checked += len(got)
        else:
            got = [dict(addr=0 if s["bucket"] else s["addr"], len=s["len"], slot_off=s["slot_off"],
                        bucket=s["bucket"]) for s in unit["got"]]
            if unit["status"] != ST_SUCCESS:
                self.fail(f"{where}: segments, expected status {unit['status']:#x}")
            elif got != unit["segments"]:
                self.fail(f"{where}: segments differ\n  got {got}\n  exp {unit['segments']}")
            for seg in unit["got"][:-1]:
                if seg["last"]:
                    self.fail(f"{where}: last set early")
            for seg in unit["got"]:
                if seg["tag"] != cmd.tag or seg["c2h"] != int(cmd.c2h):
                    self.fail(f"{where}: wrong tag or direction")
            self.segments_checked += len(got)
        self.units_checked += 1
        del self.units[slot]
        self.slots.release(slot)


class WalkEnv(uvm_env):
    """Stream agents, the host model and the scoreboard around bnv_walker."""

    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = ConfigDB().get(self, "", "WALK_CFG")
        seed, busy = self.cfg.seed, self.cfg.busy
        self.mem = HostMemory()
        self.slots = SlotPool(random.Random(seed * 31 + 1))
        ConfigDB().set(self, "*", "HOST_MEM", self.mem)
        ConfigDB().set(self, "*", "SLOTS", self.slots)
        # A stop withdraws whatever the walker presents
        stopped = self.stopped
        streams = {
            "ctx": ("i_ctx_valid", "o_ctx_ready", "i_ctx", True, None),
            "xfer": ("i_xfer_valid", "o_xfer_ready", "i_xfer", True, None),
            "seg": ("o_seg_valid", "i_seg_ready", "o_seg", False, stopped),
            "xerr": ("o_xerr_valid", "i_xerr_ready", "o_xerr", False, stopped),
            "list_rd": ("o_list_rd_valid", "i_list_rd_ready", "o_list_rd", False, stopped),
            "list_beat": ("i_list_beat_valid", "o_list_beat_ready", "i_list_beat", True, None),
        }
        self.agents = {}
        for index, (name, (valid, ready, data, source, withdraw)) in enumerate(streams.items()):
            ConfigDB().set(self, f"{name}*", "STREAM",
                           StreamConfig(valid, ready, data, source, seed * 31 + 11 + index, busy,
                                        withdraw))
            self.agents[name] = StreamAgent.create(name, self)
        self.host = HostResponder.create("host", self)
        self.scoreboard = WalkScoreboard.create("scoreboard", self)
        self.dut.rst_n.value = 0
        self.dut.i_ctrl.value = 0

    def connect_phase(self):
        agents, board = self.agents, self.scoreboard
        for name in ("ctx", "xfer", "seg", "xerr"):
            agents[name].monitor.ap.connect(getattr(board, f"{name}_fifo").analysis_export)
            agents[name].monitor.ap.connect(board.activity.analysis_export)
        agents["list_rd"].monitor.ap.connect(self.host.requests.analysis_export)
        agents["list_rd"].monitor.ap.connect(self.host.activity.analysis_export)
        self.host.connect(agents["list_beat"])

    def stopped(self):
        return CTRL.unpack(int(self.dut.i_ctrl.value))["stop"] == 1

    def seqr(self, name):
        return self.agents[name].seqr

    def errors(self):
        out = list(self.scoreboard.errors) + list(self.host.errors)
        for agent in self.agents.values():
            out += agent.monitor.errors
        return out

    def flush(self):
        """Drop all partner state, as when every partner is reset with the walker."""
        for name in ("ctx", "xfer"):
            self.agents[name].driver.flush()
        self.host.flush()
        self.scoreboard.restart()
        self.slots.reset()
