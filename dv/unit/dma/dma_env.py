"""Cycle agents for the host DMA testbench"""

import random
from collections import deque

from cocotb.triggers import FallingEdge, RisingEdge

OKAY = 0
SLVERR = 2
BEAT = 32
# Data of the stale R beats that the host model sends on the ID of a read not yet accepted
STALE_DATA = int.from_bytes(b"\xa5" * BEAT, "little")


class Bench:
    """Runs every agent once per clock cycle.

    Agents sample at the falling edge, when the cycle's signals have settled,
    and drive after the rising edge. A transfer counts when valid and ready
    were both high at the falling edge.
    """

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        self.agents = []
        self.in_reset = True

    def add(self, agent):
        self.agents.append(agent)
        return agent

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk)
            self.in_reset = not int(self.dut.rst_n.value)
            for agent in self.agents:
                agent.sample()
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            for agent in self.agents:
                agent.drive()

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def wait_until(self, cond, limit, what):
        for _ in range(limit):
            if cond():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timeout after {limit} cycles waiting for {what}")


class Source:
    """Drives items, each a dict of signal name to value, on a valid/ready stream."""

    def __init__(self, bench, valid, ready, fields, rng, busy=0.0):
        self.bench, self.valid, self.ready, self.fields = bench, valid, ready, fields
        self.rng, self.busy = rng, busy
        self.queue = deque()
        self.current = None
        self.fired = False
        self.sent = []
        self.on_fire = None
        valid.value = 0

    def send(self, item):
        self.queue.append(item)

    def idle(self):
        return self.current is None and not self.queue

    def reset(self):
        self.queue.clear()
        self.sent.clear()
        self.current = None
        self.fired = False
        self.valid.value = 0

    def sample(self):
        self.fired = (self.current is not None and not self.bench.in_reset
                      and bool(int(self.ready.value)))

    def drive(self):
        if self.fired:
            self.sent.append((self.bench.cycle, self.current))
            if self.on_fire:
                self.on_fire(self.current)
            self.current = None
        if self.current is None and self.queue and self.rng.random() >= self.busy:
            self.current = self.queue.popleft()
        if self.current is not None:
            for name, value in self.current.items():
                self.fields[name].value = value
        self.valid.value = int(self.current is not None)


class Sink:
    """Accepts items on a valid/ready stream with random stalls."""

    def __init__(self, bench, valid, ready, fields, rng, busy=0.0):
        self.bench, self.valid, self.ready, self.fields = bench, valid, ready, fields
        self.rng, self.busy = rng, busy
        self.items = []
        self.ready_now = 0
        self.on_item = None
        ready.value = 0

    def reset(self):
        self.items.clear()

    def sample(self):
        if self.ready_now and int(self.valid.value) and not self.bench.in_reset:
            item = {name: int(sig.value) for name, sig in self.fields.items()}
            item["cycle"] = self.bench.cycle
            self.items.append(item)
            if self.on_item:
                self.on_item(item)

    def drive(self):
        self.ready_now = int(self.rng.random() >= self.busy)
        self.ready.value = self.ready_now


class HostMemory:
    """Sparse byte memory whose unwritten bytes come from a seeded generator."""

    def __init__(self, seed):
        self.seed = seed
        self.pages = {}

    def _page(self, number):
        if number not in self.pages:
            rng = random.Random(self.seed * 1000003 + number)
            self.pages[number] = bytearray(rng.getrandbits(8) for _ in range(4096))
        return self.pages[number]

    def read(self, addr, length):
        out = bytearray()
        while length:
            page = self._page(addr >> 12)
            offset = addr & 0xFFF
            take = min(length, 4096 - offset)
            out += page[offset:offset + take]
            addr += take
            length -= take
        return bytes(out)

    def write_byte(self, addr, value):
        self._page(addr >> 12)[addr & 0xFFF] = value


class Pulser:
    """Drives one slot number per cycle as a valid pulse."""

    def __init__(self, bench, valid, slot):
        self.bench, self.valid, self.slot = bench, valid, slot
        self.queue = deque()
        self.log = []
        valid.value = 0

    def send(self, slot):
        self.queue.append(slot)

    def idle(self):
        return not self.queue

    def reset(self):
        self.queue.clear()

    def sample(self):
        pass

    def drive(self):
        if self.queue and not self.bench.in_reset:
            slot = self.queue.popleft()
            self.slot.value = slot
            self.valid.value = 1
            self.log.append((self.bench.cycle, slot))
        else:
            self.valid.value = 0


class AxiHost:
    """AXI4 slave model of host memory with random latency and R reordering."""

    def __init__(self, bench, dut, rng, mem, busy=0.2, latency=(20, 120)):
        self.bench, self.dut, self.rng, self.mem = bench, dut, rng, mem
        self.busy, self.latency = busy, latency
        self.read_error = lambda addr: False
        self.write_error = lambda addr: False
        self.hold_w = False
        self.hold_aw = False
        self.reset()
        dut.i_host_arready.value = 0
        dut.i_host_awready.value = 0
        dut.i_host_wready.value = 0
        dut.i_host_rvalid.value = 0
        dut.i_host_bvalid.value = 0

    def reset(self):
        self.reads = {}
        self.r_beat = None
        self.r_fired = False
        self.ar_ready = 0
        self.aw_ready = 0
        self.w_ready = 0
        self.aw_fired = self.w_fired = self.ar_fired = False
        self.aw_queue = deque()
        self.w_beats = deque()
        self.b_queue = deque()
        self.b_current = None
        self.b_fired = False
        self.ar_log = []
        self.aw_log = []
        self.w_log = []
        self.stale_r = deque()
        self.stale_b = deque()
        self.ambush = None
        self.ambush_log = []
        self.flood_id = None
        self.flood_beats = 0
        self.outstanding_reads = 0
        self.max_outstanding_reads = 0
        self.written = set()
        self.issued = 0
        self.finished = 0
        self.reordered = 0

    def sample(self):
        d = self.dut
        if self.bench.in_reset:
            self.ar_fired = self.aw_fired = self.w_fired = False
            self.r_fired = self.b_fired = False
            return
        self.ar_fired = self.ar_ready and int(d.o_host_arvalid.value)
        if self.ar_fired:
            self.ar_sample = (int(d.o_host_arid.value), int(d.o_host_araddr.value),
                              int(d.o_host_arlen.value), int(d.o_host_arsize.value),
                              int(d.o_host_arburst.value))
        self.aw_fired = self.aw_ready and int(d.o_host_awvalid.value)
        if self.aw_fired:
            self.aw_sample = (int(d.o_host_awid.value), int(d.o_host_awaddr.value),
                              int(d.o_host_awlen.value), int(d.o_host_awsize.value),
                              int(d.o_host_awburst.value))
        self.w_fired = self.w_ready and int(d.o_host_wvalid.value)
        if self.w_fired:
            self.w_sample = (int(d.o_host_wdata.value), int(d.o_host_wstrb.value),
                             int(d.o_host_wlast.value))
        self.r_fired = self.r_beat is not None and int(d.o_host_rready.value)
        self.b_fired = self.b_current is not None and int(d.o_host_bready.value)
        self._sample_ambush()

    def drive(self):
        d = self.dut
        now = self.bench.cycle
        if self.ar_fired:
            rid, addr, length, size, burst = self.ar_sample
            assert size == 5 and burst == 1, f"AR size {size} burst {burst}"
            assert addr % BEAT == 0, f"AR address {addr:#x} not aligned"
            assert length < 16, f"AR of {length + 1} beats"
            assert (addr & 0xFFF) + (length + 1) * BEAT <= 4096, f"AR {addr:#x} crosses 4 KiB"
            self.ar_log.append((now, rid, addr, length))
            err = self.read_error(addr)
            due = now + self.rng.randint(*self.latency)
            self.reads.setdefault(rid, deque()).append([due, addr, length + 1, 0, err, self.issued])
            self.issued += 1
            self.outstanding_reads += 1
            self.max_outstanding_reads = max(self.max_outstanding_reads, self.outstanding_reads)
        if self.aw_fired:
            awid, addr, length, size, burst = self.aw_sample
            assert size == 5 and burst == 1 and awid == 0, "AW attributes"
            assert (addr & 0xFFF) + (length + 1) * BEAT - (addr % BEAT) <= 4096, "AW crosses 4 KiB"
            self.aw_log.append((now, addr, length))
            self.aw_queue.append([addr, length + 1, []])
        if self.w_fired:
            self.w_beats.append(self.w_sample)
            self.w_log.append((now,) + self.w_sample)
        self._match_writes(now)

        # R channel
        if self.r_fired:
            rid = self.r_beat
            if not isinstance(rid, tuple):
                burst = self.reads[rid][0]
                burst[3] += 1
                if burst[3] == burst[2]:
                    self.reads[rid].popleft()
                    self.outstanding_reads -= 1
                    self.reordered += int(burst[5] != self.finished)
                    self.finished += 1
            self.r_beat = None
        if self.r_beat is None:
            if self._drive_ambush_beat():
                pass
            elif self.stale_r:
                self.r_beat = ("stale", self.stale_r.popleft())
                d.i_host_rid.value = self.r_beat[1]
                d.i_host_rdata.value = 0
                d.i_host_rresp.value = 0
                d.i_host_rlast.value = 1
            elif self.rng.random() >= self.busy:
                due = [rid for rid, q in self.reads.items() if q and q[0][0] <= now]
                if due:
                    rid = self.rng.choice(due)
                    _, addr, beats, sent, err, _ = self.reads[rid][0]
                    beat_addr = addr + sent * BEAT
                    d.i_host_rid.value = rid
                    d.i_host_rdata.value = int.from_bytes(self.mem.read(beat_addr, BEAT), "little")
                    d.i_host_rresp.value = SLVERR if err else OKAY
                    d.i_host_rlast.value = int(sent + 1 == beats)
                    self.r_beat = rid
        d.i_host_rvalid.value = int(self.r_beat is not None)

        # B channel
        if self.b_fired:
            self.b_current = None
        if self.b_current is None:
            if self.stale_b:
                self.b_current = ("stale", self.stale_b.popleft())
                d.i_host_bid.value = self.b_current[1]
                d.i_host_bresp.value = OKAY
            elif self.b_queue and self.b_queue[0][0] <= now and self.rng.random() >= self.busy:
                _, err = self.b_queue.popleft()
                self.b_current = ("ok", 0)
                d.i_host_bid.value = 0
                d.i_host_bresp.value = SLVERR if err else OKAY
        d.i_host_bvalid.value = int(self.b_current is not None)

        self.ar_ready = int(self.rng.random() >= self.busy)
        if self.ambush is not None or self.flood_id is not None:
            self.ar_ready = self._ambush_ar_ready()
        self.aw_ready = int(self.rng.random() >= self.busy and not self.hold_aw)
        self.w_ready = int(self.rng.random() >= self.busy and not self.hold_w)
        d.i_host_arready.value = self.ar_ready
        d.i_host_awready.value = self.aw_ready
        d.i_host_wready.value = self.w_ready

    # Stale R beats on the ID of a read that is presented on AR but not yet accepted
    def ambush_next_read(self, mode):
        """Hold ARREADY low until an AR is presented whose ID has no read outstanding, then send one
        stale beat with that ID and RLAST. In "wait" mode the AR is accepted the cycle after the
        beat, in "handshake" mode in the beat's own cycle."""
        assert mode in ("wait", "handshake")
        self.ambush = {"mode": mode, "state": "armed", "id": None}

    def flood(self, rid):
        """Send a stale beat with this ID every cycle and hold ARREADY low until an AR with the ID
        is presented, so that the beats cover the cycle in which the read is issued."""
        self.flood_id = rid
        self.flood_beats = 0

    def _sample_ambush(self):
        d = self.dut
        if self.ambush is not None and self.ambush["state"] == "armed" and int(d.o_host_arvalid.value):
            rid = int(d.o_host_arid.value)
            if not self.reads.get(rid):
                self.ambush.update(state="seen", id=rid, cycle=self.bench.cycle)
        elif self.ambush is not None and self.ambush["state"] == "accept":
            assert int(d.o_host_arvalid.value) and int(d.o_host_arid.value) == self.ambush["id"], \
                "AR withdrawn or changed before its handshake"
        if self.flood_id is not None and int(d.o_host_arvalid.value) and \
                int(d.o_host_arid.value) == self.flood_id:
            self.ambush_log.append(("flood", self.flood_id, self.flood_beats, self.bench.cycle))
            self.flood_id = None

    def _drive_ambush_beat(self):
        d = self.dut
        rid = None
        if self.ambush is not None and self.ambush["state"] == "seen":
            rid = self.ambush["id"]
            self.ambush["state"] = "sent"
            self.ambush_log.append((self.ambush["mode"], rid, 1, self.bench.cycle))
        elif self.flood_id is not None:
            rid = self.flood_id
            self.flood_beats += 1
        if rid is None:
            return False
        self.r_beat = ("stale", rid)
        d.i_host_rid.value = rid
        d.i_host_rdata.value = STALE_DATA
        d.i_host_rresp.value = OKAY
        d.i_host_rlast.value = 1
        return True

    def _ambush_ar_ready(self):
        if self.flood_id is not None:
            return 0
        state = self.ambush["state"]
        if state in ("armed", "seen"):
            return 0
        if state == "sent" and self.ambush["mode"] == "wait":
            self.ambush["state"] = "accept"
            return 0
        self.ambush = None
        return 1

    def _match_writes(self, now):
        while self.aw_queue and self.w_beats:
            burst = self.aw_queue[0]
            data, strb, last = self.w_beats.popleft()
            burst[2].append((data, strb, last))
            if len(burst[2]) == burst[1]:
                assert last, "WLAST missing on the final beat"
                self.aw_queue.popleft()
                addr = burst[0] & ~(BEAT - 1)
                err = self.write_error(burst[0])
                for index, (beat, mask, _) in enumerate(burst[2]):
                    for lane in range(BEAT):
                        if mask >> lane & 1:
                            self.mem.write_byte(addr + index * BEAT + lane, (beat >> (8 * lane)) & 0xFF)
                            self.written.add(addr + index * BEAT + lane)
                self.b_queue.append((now + self.rng.randint(2, 20), err))
            else:
                assert not last, "WLAST before the final beat"

    def idle(self):
        return (self.outstanding_reads == 0 and not self.aw_queue and not self.w_beats
                and not self.b_queue and self.b_current is None)
