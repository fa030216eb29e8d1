"""Drivers, monitors and memory models around the allocation tracker."""

import bisect
import random
from collections import deque

import cocotb
from pyuvm import ConfigDB, uvm_component, uvm_env
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, RisingEdge
from cocotbext.axi import AxiBus
from cocotbext.axi.sparse_memory import SparseMemory
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWSink, AxiBSource,
                                        AxiBTransaction, AxiRSource,
                                        AxiRTransaction, AxiWSink)

from trk_model import (BE_DEALLOC, BUF_RD, CFG_WR, CTRL, DSM_DONE, DSM_JOB, ERR_REC, HINT,
                       NS_INFO, POP_STEP, STATUS, TRK_OP, TRK_RSP, BE_REQ, FtlModel)

LINE_BYTES = 32
L3_OFFSET = 0x0000_0000
L2_OFFSET = 0x0010_0000
L1_OFFSET = 0x0100_0000
L0_OFFSET = 0x0400_0000


class DramModel:
    """AXI4 slave over a sparse memory with a fixed plus random read latency."""

    def __init__(self, dut, clock, reset, rng, latency=60, extra=20, busy=0):
        self.rng = rng
        self.latency = latency
        # Cycles from a write's data to its B response, with later writes taken meanwhile
        self.write_latency = 0
        self.b_due = deque()
        self.extra = extra
        self.mem = SparseMemory(2**40)
        bus = AxiBus.from_prefix(dut, "dram")
        self.ar = AxiARSink(bus.read.ar, clock, reset, False)
        self.r = AxiRSource(bus.read.r, clock, reset, False)
        self.aw = AxiAWSink(bus.write.aw, clock, reset, False)
        self.w = AxiWSink(bus.write.w, clock, reset, False)
        self.b = AxiBSource(bus.write.b, clock, reset, False)
        if busy:
            for channel in (self.ar, self.aw, self.w, self.r, self.b):
                channel.set_pause_generator(self._pauses(busy))
        self.clock = clock
        self.error_lines = set()
        self.write_error_lines = set()
        # Line address to the number of its next writes that fail
        self.write_fail_counts = {}
        self.write_errors = 0
        self.reads = 0
        self.writes = 0
        self.max_outstanding = 0
        self.outstanding = 0
        self.write_log = []
        self.write_results = []
        self.read_log = []
        self.tasks = []
        self.answers = []
        self.dut = dut
        # AW or W offers withdrawn or changed before their handshake
        self.hold_violations = []
        self.monitor = None

    def _pauses(self, busy):
        rng = random.Random(self.rng.random())
        while True:
            yield rng.randrange(100) < busy

    def start(self):
        self.tasks = [cocotb.start_soon(self._read_loop()), cocotb.start_soon(self._write_loop()),
                      cocotb.start_soon(self._b_loop())]
        if self.monitor is None:
            self.monitor = cocotb.start_soon(self._hold_loop())

    def hold_writes(self, hold):
        """Keep AWREADY and WREADY low while hold is set."""
        self.aw.pause = hold
        self.w.pause = hold

    async def _hold_loop(self):
        """Check that an AW or W offer stays up, unchanged, until its handshake."""
        dut = self.dut
        aw_offer = None
        w_offer = None
        while True:
            await FallingEdge(self.clock)
            if not int(dut.rst_n.value):
                aw_offer = None
                w_offer = None
                continue
            aw_valid = int(dut.dram_awvalid.value)
            w_valid = int(dut.dram_wvalid.value)
            aw_now = int(dut.dram_awaddr.value) if aw_valid or aw_offer is not None else None
            w_now = int(dut.dram_wdata.value) if w_valid or w_offer is not None else None
            if aw_offer is not None and (not aw_valid or aw_now != aw_offer):
                self.hold_violations.append(("aw", aw_offer, aw_valid, aw_now))
            if w_offer is not None and (not w_valid or w_now != w_offer):
                self.hold_violations.append(("w", w_offer, w_valid, w_now))
            aw_offer = aw_now if aw_valid and not int(dut.dram_awready.value) else None
            w_offer = w_now if w_valid and not int(dut.dram_wready.value) else None

    def stop(self):
        for task in self.tasks + self.answers:
            if not task.done():
                task.cancel()
        self.answers = []
        self.outstanding = 0
        self.b_due.clear()
        for channel in (self.ar, self.aw, self.w, self.r, self.b):
            channel.clear()

    async def _read_loop(self):
        while True:
            txn = await self.ar.recv()
            self.reads += 1
            self.read_log.append(int(txn.araddr))
            self.outstanding += 1
            self.max_outstanding = max(self.max_outstanding, self.outstanding)
            delay = self.latency + self.rng.randrange(self.extra + 1)
            self.answers.append(
                cocotb.start_soon(self._answer(int(txn.araddr), int(txn.arid), delay)))

    async def _answer(self, addr, arid, delay):
        for _ in range(delay):
            await RisingEdge(self.clock)
        data = int.from_bytes(self.mem.read(addr, LINE_BYTES), "little")
        error = addr in self.error_lines
        self.outstanding -= 1
        await self.r.send(AxiRTransaction(rid=arid, rdata=data, rresp=2 if error else 0, rlast=1))

    async def _write_loop(self):
        while True:
            aw = await self.aw.recv()
            w = await self.w.recv()
            addr = int(aw.awaddr)
            self.writes += 1
            error = addr in self.write_error_lines or self.write_fail_counts.get(addr, 0) > 0
            if self.write_fail_counts.get(addr, 0) > 0:
                self.write_fail_counts[addr] -= 1
            # A failed write leaves the DRAM copy as it was
            if error:
                self.write_errors += 1
            else:
                self.mem.write(addr, int(w.wdata).to_bytes(LINE_BYTES, "little"))
            self.write_log.append(addr)
            self.write_results.append((addr, error, int(w.wdata)))
            response = AxiBTransaction(bid=int(aw.awid), bresp=2 if error else 0)
            if self.write_latency:
                self.b_due.append((self.write_latency, response))
            else:
                await self.b.send(response)

    async def _b_loop(self):
        while True:
            await RisingEdge(self.clock)
            self.b_due = deque((wait - 1, response) for wait, response in self.b_due)
            while self.b_due and self.b_due[0][0] <= 0:
                await self.b.send(self.b_due.popleft()[1])

    def inject_stale_read(self, arid):
        self.r.send_nowait(AxiRTransaction(rid=arid, rdata=0, rresp=0, rlast=1))

    def inject_b(self, bid, bresp=0):
        self.b.send_nowait(AxiBTransaction(bid=bid, bresp=bresp))

    # Bitmap access by level and line
    def line(self, base, level, index):
        offset = [L0_OFFSET, L1_OFFSET, L2_OFFSET, L3_OFFSET][level]
        addr = base + offset + index * LINE_BYTES
        return int.from_bytes(self.mem.read(addr, LINE_BYTES), "little")

    def block_written(self, base, glba):
        """Walk the DRAM copy of the bitmap as a hard reset would see it."""
        top = self.line(base, 3, glba >> 32)
        if not (top >> ((glba >> 24) & 0xFF)) & 1:
            return False
        if not (self.line(base, 2, glba >> 24) >> ((glba >> 16) & 0xFF)) & 1:
            return False
        if not (self.line(base, 1, glba >> 16) >> ((glba >> 8) & 0xFF)) & 1:
            return False
        return bool((self.line(base, 0, glba >> 8) >> (glba & 0xFF)) & 1)


class TrkConfig:
    """Seed and partner settings of one tracker test."""

    def __init__(self, seed, busy=30, dram_busy=0, drd_latency=3):
        self.seed = seed
        self.busy = busy
        self.dram_busy = dram_busy
        self.drd_latency = drd_latency


class TrkUvmEnv(uvm_env):
    """The tracker harness under one test."""

    def build_phase(self):
        self.harness = TrkHarness("harness", self)


class TrkHarness(uvm_component):
    """Drives every stream of the tracker once a cycle on the falling edge."""

    def build_phase(self):
        cfg = ConfigDB().get(self, "", "TRK_CFG")
        self.setup(cocotb.top, cfg.seed, cfg.busy, cfg.dram_busy, cfg.drd_latency)

    def setup(self, dut, seed, busy, dram_busy, drd_latency):
        self.dut = dut
        self.rng = random.Random(seed)
        self.busy = busy
        self.drd_latency = drd_latency
        self.cycle = 0
        self.dram = DramModel(dut, dut.clk, dut.rst_n, random.Random(seed + 1), busy=dram_busy)
        self.ftl = FtlModel()
        self.ops = deque()
        self.rsp_wait = {}
        self.rsp_log = []
        self.dsm_jobs = deque()
        self.dsm_wait = {}
        self.slots = {}
        self.drd_returns = deque()
        self.hints = []
        self.be_log = []
        self.events = {"dram_err": 0, "stale_dram_rsp": 0}
        self.err_records = []
        self.cfg_writes = deque()
        self.cfg_read_wait = None
        self.cfg_read_data = None
        self.cfg_driven = None
        self.ns_refused = []
        self.op_accepts = []
        self.enable = 1
        self.rsp_ready_hold = False
        self.be_ready_hold = False
        # Cycles the back end leaves between two deallocates it takes, 0 for no gap
        self.be_dealloc_gap = 0
        self.last_dealloc_cycle = 0
        # Merged block ranges of the deallocates the back end has taken
        self.accepted_starts = []
        self.accepted_ends = []
        # Walker clears checked against the taken deallocates while step_check is set
        self.step_check = False
        self.step_clears = 0
        self.steps_while_held = 0
        self.step_violations = []
        self.cur_op = None
        self.cur_dsm = None
        self.op_sent = False
        self.dsm_sent = False
        self.next_uid = 1
        self.loop = None

    # Start and reset
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self._idle_inputs()
        self.dut.rst_n.value = 0
        self.dram.start()
        self.loop = cocotb.start_soon(self._cycle_loop())
        await self.wait(5)
        self.dut.rst_n.value = 1
        await self.wait(2)

    def _idle_inputs(self):
        dut = self.dut
        dut.i_ctrl.value = CTRL.pack(enable=self.enable, ready=self.enable)
        dut.i_cfg_wr_valid.value = 0
        dut.i_cfg_wr.value = 0
        dut.i_cfg_rd_valid.value = 0
        dut.i_cfg_rd_addr.value = 0
        dut.i_op_valid.value = 0
        dut.i_op.value = 0
        dut.i_rsp_ready.value = 0
        dut.i_dsm_valid.value = 0
        dut.i_dsm.value = 0
        dut.i_dsm_done_ready.value = 0
        dut.i_drd_ready.value = 0
        dut.i_drd_rvalid.value = 0
        dut.i_drd_rdata.value = 0
        dut.i_be_req_ready.value = 0
        dut.i_hint_ready.value = 0
        dut.i_err_ready.value = 0

    async def hard_reset(self, cycles=5):
        """Reset the tracker together with its DRAM port; DRAM contents survive."""
        self.dut.rst_n.value = 0
        self.dram.stop()
        self.ops.clear()
        self.cur_op = None
        self.cur_dsm = None
        self.op_sent = False
        self.dsm_sent = False
        self.dsm_jobs.clear()
        self.drd_returns.clear()
        await self.wait(cycles)
        self.dram.start()
        self.dut.rst_n.value = 1

    async def wait(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)

    def _chance(self):
        return self.rng.randrange(100) >= self.busy

    # One cycle of every stream
    async def _cycle_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                # Partners are reset together with the tracker
                self._idle_inputs()
                continue
            self._cfg_cycle()
            self._op_cycle()
            self._rsp_cycle()
            self._dsm_cycle()
            self._drd_cycle()
            self._step_cycle()
            self._be_cycle()
            self._hint_cycle()
            self._evt_cycle()
            self._err_cycle()
            dut.i_ctrl.value = CTRL.pack(enable=self.enable, ready=self.enable)

    def _cfg_cycle(self):
        dut = self.dut
        # The namespace table refuses a write in the cycle it is on the bus
        if int(dut.o_ns_wr_refused.value):
            assert self.cfg_driven is not None, "namespace table refused a cycle without a write"
            self.ns_refused.append(self.cfg_driven)
        self.cfg_driven = None
        dut.i_cfg_wr_valid.value = 0
        dut.i_cfg_rd_valid.value = 0
        if int(dut.o_cfg_rd_valid.value) and self.cfg_read_wait is not None:
            self.cfg_read_data = int(dut.o_cfg_rd_data.value)
            self.cfg_read_wait.set()
            self.cfg_read_wait = None
        if self.cfg_writes:
            item = self.cfg_writes.popleft()
            if item[0] == "w":
                dut.i_cfg_wr_valid.value = 1
                dut.i_cfg_wr.value = CFG_WR.pack(addr=item[1], data=item[2])
                self.cfg_driven = item[1]
            else:
                dut.i_cfg_rd_valid.value = 1
                dut.i_cfg_rd_addr.value = item[1]

    def _op_cycle(self):
        dut = self.dut
        # A transfer decided on the last falling edge took place on the rising edge since
        if self.op_sent:
            self.cur_op = None
            self.op_sent = False
        if self.cur_op is None and self.ops and self._chance():
            self.cur_op = self.ops.popleft()
            dut.i_op.value = TRK_OP.pack(**self.cur_op)
        dut.i_op_valid.value = 1 if self.cur_op is not None else 0
        self.op_sent = self.cur_op is not None and bool(int(dut.o_op_ready.value))
        if self.op_sent:
            self.op_accepts.append(self.cycle)

    def _rsp_cycle(self):
        dut = self.dut
        ready = 0 if self.rsp_ready_hold else int(self._chance())
        if int(dut.o_rsp_valid.value) and ready:
            rsp = TRK_RSP.unpack(int(dut.o_rsp.value))
            rsp["cycle"] = self.cycle
            self.rsp_log.append(rsp)
            key = (rsp["op"], rsp["uid"])
            waiter = self.rsp_wait.pop(key, None)
            assert waiter is not None, f"answer with nothing outstanding: {rsp}"
            waiter[1].update(rsp)
            waiter[0].set()
        dut.i_rsp_ready.value = ready

    def _dsm_cycle(self):
        dut = self.dut
        if self.dsm_sent:
            self.cur_dsm = None
            self.dsm_sent = False
        if self.cur_dsm is None and self.dsm_jobs:
            self.cur_dsm = self.dsm_jobs.popleft()
            dut.i_dsm.value = DSM_JOB.pack(**self.cur_dsm)
        dut.i_dsm_valid.value = 1 if self.cur_dsm is not None else 0
        self.dsm_sent = self.cur_dsm is not None and bool(int(dut.o_dsm_ready.value))
        ready = int(self._chance())
        if int(dut.o_dsm_done_valid.value) and ready:
            done = DSM_DONE.unpack(int(dut.o_dsm_done.value))
            status = STATUS.unpack(done["status"])
            waiter = self.dsm_wait.pop(done["tag"])
            waiter[1].update(status=(status["sct"], status["sc"]), cycle=self.cycle)
            waiter[0].set()
        dut.i_dsm_done_ready.value = ready

    def _drd_cycle(self):
        dut = self.dut
        dut.i_drd_rvalid.value = 0
        if self.drd_returns and self.drd_returns[0][0] <= self.cycle:
            _, data = self.drd_returns.popleft()
            dut.i_drd_rvalid.value = 1
            dut.i_drd_rdata.value = data
        ready = int(self._chance())
        if int(dut.o_drd_valid.value) and ready:
            req = BUF_RD.unpack(int(dut.o_drd.value))
            words = self.slots.get(req["slot"], [])
            data = words[req["word"]] if req["word"] < len(words) else 0
            due = self.cycle + self.drd_latency
            if self.drd_returns:
                due = max(due, self.drd_returns[-1][0] + 1)
            self.drd_returns.append((due, data))
        dut.i_drd_ready.value = ready

    def _be_cycle(self):
        dut = self.dut
        ready = 0 if self.be_ready_hold else int(self._chance())
        if int(dut.o_be_req_valid.value):
            req = BE_REQ.unpack(int(dut.o_be_req.value))
            if (req["op"] == BE_DEALLOC and self.be_dealloc_gap and
                    self.cycle - self.last_dealloc_cycle < self.be_dealloc_gap):
                ready = 0
            if ready:
                req["cycle"] = self.cycle
                self.be_log.append(req)
                self.ftl.apply(req)
                if req["op"] == BE_DEALLOC:
                    self.last_dealloc_cycle = self.cycle
                    self._add_accepted(req["glba"], req["glba"] + req["nblocks"])
        dut.i_be_req_ready.value = ready

    def _add_accepted(self, start, end):
        """Merge [start, end) into the ranges of taken deallocates."""
        lo = bisect.bisect_left(self.accepted_ends, start)
        hi = bisect.bisect_right(self.accepted_starts, end)
        if lo < hi:
            start = min(start, self.accepted_starts[lo])
            end = max(end, self.accepted_ends[hi - 1])
        self.accepted_starts[lo:hi] = [start]
        self.accepted_ends[lo:hi] = [end]

    def accepted_covers(self, start, end):
        i = bisect.bisect_right(self.accepted_starts, start) - 1
        return i >= 0 and self.accepted_ends[i] >= end

    def _step_cycle(self):
        """Check that a walker clear entering the bitmap stage lies in taken deallocates."""
        if not self.step_check:
            return
        pipe = self.dut.u_dut.u_pipe
        if not (int(pipe.o_cop_valid.value) and int(pipe.i_cop_ready.value)):
            return
        cop = int(pipe.o_cop.value)
        if cop >> (len(pipe.o_cop) - 3) != POP_STEP:
            return
        hi = cop & 0x1FF
        lo = (cop >> 9) & 0xFF
        line = (cop >> 17) & ((1 << 28) - 1)
        level = (cop >> 45) & 0x3
        first = ((line << 8) + lo) << (8 * level)
        end = ((line << 8) + hi) << (8 * level)
        self.step_clears += 1
        if not self.accepted_covers(first, end):
            self.step_violations.append((self.cycle, level, first, end))
        if int(self.dut.o_be_req_valid.value) and \
                BE_REQ.unpack(int(self.dut.o_be_req.value))["op"] == BE_DEALLOC:
            self.steps_while_held += 1

    def _hint_cycle(self):
        dut = self.dut
        ready = int(self._chance())
        if int(dut.o_hint_valid.value) and ready:
            self.hints.append(HINT.unpack(int(dut.o_hint.value)))
        dut.i_hint_ready.value = ready

    def _evt_cycle(self):
        evt = int(self.dut.o_evt.value)
        if (evt >> 1) & 1:
            self.events["dram_err"] += 1
        if (evt >> 4) & 1:
            self.events["stale_dram_rsp"] += 1

    def _err_cycle(self):
        dut = self.dut
        ready = int(self._chance())
        if int(dut.o_err_valid.value) and ready:
            record = ERR_REC.unpack(int(dut.o_err.value))
            record["status"] = STATUS.unpack(record["status"])
            self.err_records.append(record)
        dut.i_err_ready.value = ready

    # Firmware port
    async def cfg_write(self, addr, data):
        self.cfg_writes.append(("w", addr, data))
        while self.cfg_writes:
            await self.wait(1)
        await self.wait(1)

    async def cfg_read(self, addr):
        self.cfg_read_wait = Event()
        event = self.cfg_read_wait
        start = self.cycle
        self.cfg_writes.append(("r", addr))
        await event.wait()
        assert self.cycle - start <= 18, "register read answered late"
        return self.cfg_read_data

    # Unit operations
    def send_op(self, op, glba, nblocks, slot=0, drain=0):
        """Queue one operation and return (event, answer) for it."""
        uid = self.next_uid
        self.next_uid = (self.next_uid + 1) % 1024 or 1
        fields = dict(op=op, uid=uid, slot=slot, gen=1, ns=1, glba=glba, nblocks=nblocks,
                      drain=drain)
        event = Event()
        answer = {"uid": uid, "sent": self.cycle}
        self.rsp_wait[(op, uid)] = (event, answer)
        self.ops.append(fields)
        return event, answer

    async def op(self, op, glba, nblocks, slot=0, drain=0):
        event, answer = self.send_op(op, glba, nblocks, slot, drain)
        await event.wait()
        return answer

    # Dataset Management jobs
    def send_dsm(self, tag, slot, ranges, ad=1, base=0, nsze=(1 << 40) - 1, idr=0, idw=0, ns=1):
        words = []
        for i in range(0, len(ranges), 2):
            low = ranges[i].encode()
            high = ranges[i + 1].encode() if i + 1 < len(ranges) else 0
            words.append(low | (high << 128))
        self.slots[slot] = words
        nsi = NS_INFO.pack(nsze=nsze, base=base)
        job = dict(tag=tag, slot=slot, gen=1, nr=len(ranges) - 1, ad=ad, idr=idr, idw=idw,
                   ns=ns, nsi=nsi)
        event = Event()
        result = {"sent": self.cycle}
        self.dsm_wait[tag] = (event, result)
        self.dsm_jobs.append(job)
        return event, result

    async def dsm(self, tag, slot, ranges, **kwargs):
        event, result = self.send_dsm(tag, slot, ranges, **kwargs)
        await event.wait()
        return result

    async def idle(self, limit=200000):
        start = self.cycle
        while True:
            await self.wait(1)
            if int(self.dut.o_idle.value) and not self.ops and self.cur_op is None:
                return
            if self.cycle - start >= limit:
                cache = self.dut.u_dut.u_cache
                raise AssertionError(
                    f"tracker never went idle: firmware state {int(cache.u_flush.state_r.value)}, "
                    f"fills {int(cache.u_tags.fill_out_r.value):x}, ids {int(cache.u_miss.busy_r.value):x}, "
                    f"parked empty {int(cache.park_empty.value)}, "
                    f"pipe {int(self.dut.u_dut.pipe_busy.value)}, "
                    f"dram idle {int(self.dut.u_dut.dram_idle.value)}, "
                    f"breq empty {int(self.dut.u_dut.breq_empty.value)}, "
                    f"dsm {int(self.dut.u_dut.dsm_busy.value)}")

    async def table_used(self):
        return (await self.cfg_read(0x220) >> 8) & 0x1FF

    async def drain_table(self, limit=400000):
        start = self.cycle
        while await self.table_used():
            await self.wait(50)
            assert self.cycle - start < limit, "walker did not empty the table"
        await self.wait(10)

    def dealloc_requests(self):
        return [r for r in self.be_log if r["op"] == BE_DEALLOC]
