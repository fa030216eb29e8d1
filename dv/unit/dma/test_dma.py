"""Host DMA engine and data buffer tests"""

import os
import random
from pathlib import Path

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from pyuvm import ConfigDB, uvm_env, uvm_test

from dma_env import BEAT, AxiHost, Bench, HostMemory, Pulser, Sink, Source

SLOT_BYTES = 4160
META_BASE = 4096

# Write kinds of a posted-write error
HWR_DATA, HWR_CQE, HWR_MSIX = 1, 2, 3


class SlotPort:
    """Takes slots from the buffer and returns them."""

    def __init__(self, bench, dut):
        self.bench, self.dut = bench, dut
        self.want = 0
        self.taken = []
        self.free_queue = []
        self.ready_now = 0
        dut.i_alloc_ready.value = 0
        dut.i_free_valid.value = 0

    def reset(self):
        self.want = 0
        self.free_queue.clear()

    def sample(self):
        if self.ready_now and int(self.dut.o_alloc_valid.value) and not self.bench.in_reset:
            self.taken.append((int(self.dut.o_alloc_slot.value), int(self.dut.o_alloc_gen.value)))
            self.want -= 1

    def drive(self):
        self.ready_now = int(self.want > 0)
        self.dut.i_alloc_ready.value = self.ready_now
        if self.free_queue:
            self.dut.i_free_valid.value = 1
            self.dut.i_free_slot.value = self.free_queue.pop(0)
        else:
            self.dut.i_free_valid.value = 0


class ReadBack:
    """Reads slot words through the back-end read port."""

    def __init__(self, bench, dut, rng):
        self.source = Source(bench, dut.i_brd_valid, dut.o_brd_ready,
                             {"slot": dut.i_brd_slot, "word": dut.i_brd_word}, rng, 0.2)
        self.dut, self.bench = dut, bench
        self.data = []

    def reset(self):
        self.source.reset()
        self.data.clear()

    def sample(self):
        self.source.sample()
        if int(self.dut.o_brd_rvalid.value) and not self.bench.in_reset:
            self.data.append(int(self.dut.o_brd_rdata.value))

    def drive(self):
        self.source.drive()


class DmaConfig:
    """Seed and partner-model settings of one test."""

    def __init__(self, seed_value, busy=0.25, latency=(20, 120)):
        self.seed = seed_value
        self.busy = busy
        self.latency = latency


class DmaEnv(uvm_env):
    """Host memory, clients, slot port and back-end side around the engine."""

    def build_phase(self):
        cfg = ConfigDB().get(self, "", "CFG")
        dut = cocotb.top
        self.dut = dut
        self.rng = random.Random(cfg.seed)
        self.bench = Bench(dut)
        self.mem = HostMemory(cfg.seed)
        b, r, busy = self.bench, self.rng, cfg.busy
        self.host = b.add(AxiHost(b, dut, random.Random(r.random()), self.mem, busy=busy,
                                  latency=cfg.latency))
        self.fetch = b.add(Source(b, dut.i_fetch_rd_valid, dut.o_fetch_rd_ready,
                                  {"addr": dut.i_fetch_rd_addr, "len": dut.i_fetch_rd_len},
                                  random.Random(r.random()), busy))
        self.fetch_beats = b.add(Sink(b, dut.o_fetch_beat_valid, dut.i_fetch_beat_ready,
                                      {"data": dut.o_fetch_beat_data, "last": dut.o_fetch_beat_last,
                                       "err": dut.o_fetch_beat_err},
                                      random.Random(r.random()), busy))
        self.list = b.add(Source(b, dut.i_list_rd_valid, dut.o_list_rd_ready,
                                 {"addr": dut.i_list_rd_addr, "len": dut.i_list_rd_len},
                                 random.Random(r.random()), busy))
        self.list_beats = b.add(Sink(b, dut.o_list_beat_valid, dut.i_list_beat_ready,
                                     {"data": dut.o_list_beat_data, "last": dut.o_list_beat_last,
                                      "err": dut.o_list_beat_err},
                                     random.Random(r.random()), busy))
        self.seg = b.add(Source(b, dut.i_seg_valid, dut.o_seg_ready,
                                {"c2h": dut.i_seg_c2h, "bucket": dut.i_seg_bucket,
                                 "addr": dut.i_seg_addr, "len": dut.i_seg_len,
                                 "slot": dut.i_seg_slot, "slot_off": dut.i_seg_slot_off,
                                 "tag": dut.i_seg_tag, "last": dut.i_seg_last},
                                random.Random(r.random()), busy))
        self.placed = b.add(Sink(b, dut.o_placed_valid, dut.i_placed_ready,
                                 {"slot": dut.o_placed_slot, "tag": dut.o_placed_tag,
                                  "err": dut.o_placed_err}, random.Random(r.random()), busy))
        self.sent = b.add(Sink(b, dut.o_sent_valid, dut.i_sent_ready,
                               {"slot": dut.o_sent_slot, "tag": dut.o_sent_tag},
                               random.Random(r.random()), busy))
        self.cplwr = b.add(Source(b, dut.i_cplwr_valid, dut.o_cplwr_ready,
                                  {"addr": dut.i_cplwr_addr, "data": dut.i_cplwr_data,
                                   "msix": dut.i_cplwr_msix, "index": dut.i_cplwr_index},
                                  random.Random(r.random()), busy))
        self.bwr = b.add(Source(b, dut.i_bwr_valid, dut.o_bwr_ready,
                                {"slot": dut.i_bwr_slot, "word": dut.i_bwr_word,
                                 "data": dut.i_bwr_data, "last": dut.i_bwr_last},
                                random.Random(r.random()), 0.3))
        self.avail = b.add(Pulser(b, dut.i_avail_valid, dut.i_avail_slot))
        self.cancel = b.add(Pulser(b, dut.i_cancel_valid, dut.i_cancel_slot))
        self.slots = b.add(SlotPort(b, dut))
        self.readback = b.add(ReadBack(b, dut, random.Random(r.random())))
        self.events = b.add(EventCounter(b, dut))
        self.resettable = [a for a in b.agents]
        dut.i_crd_valid.value = 0
        dut.i_stop.value = 0
        dut.i_clear.value = 0
        dut.rst_n.value = 0

    async def start(self):
        # Let reset settle before the first edge, because flops start random
        self.dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self.bench.run())
        await self.bench.wait(5)
        self.dut.rst_n.value = 1
        await self.bench.wait(2)

    async def hard_reset(self, cycles=4, then=None):
        """Holds reset with every model reset; returns the cycle in which it ends."""
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            for agent in self.resettable:
                agent.reset()
            await RisingEdge(self.dut.clk)
        if then:
            self.fetch.busy = 0.0
            then()
        await RisingEdge(self.dut.clk)
        self.dut.rst_n.value = 1
        await FallingEdge(self.dut.clk)
        return (int(self.dut.i_fetch_rd_valid.value), int(self.dut.o_fetch_rd_ready.value))

    async def alloc(self, count):
        first = len(self.slots.taken)
        self.slots.want += count
        await self.bench.wait_until(lambda: len(self.slots.taken) >= first + count, 2000, "slots")
        return [slot for slot, _ in self.slots.taken[first:first + count]]

    async def read_slot(self, slot, words):
        self.readback.data.clear()
        for word in words:
            self.readback.source.send({"slot": slot, "word": word})
        await self.bench.wait_until(lambda: len(self.readback.data) == len(words), 5000, "slot read")
        await self.bench.wait(3)
        assert len(self.readback.data) == len(words), "extra read data"
        out = bytearray()
        for value in self.readback.data:
            out += value.to_bytes(BEAT, "little")
        return out

    async def fill_slot(self, slot, content, words):
        for index, word in enumerate(words):
            value = int.from_bytes(content[word * BEAT:(word + 1) * BEAT], "little")
            self.bwr.send({"slot": slot, "word": word, "data": value,
                           "last": int(index == len(words) - 1)})

    async def drain(self, limit=40000):
        await self.bench.wait_until(
            lambda: (int(self.dut.o_dma_idle.value) and self.host.idle() and self.seg.idle()
                     and self.fetch.idle() and self.list.idle() and self.cplwr.idle()),
            limit, "DMA idle")


class EventCounter:
    def __init__(self, bench, dut):
        self.bench, self.dut = bench, dut
        self.stale = 0
        self.wr_err = 0
        self.wr_err_ids = []
        self.reset_ready_seen = []

    def reset(self):
        pass

    def sample(self):
        d = self.dut
        if self.bench.in_reset:
            for name in ("o_fetch_rd_ready", "o_list_rd_ready", "o_seg_ready", "o_cplwr_ready",
                         "o_host_rready", "o_host_bready", "o_bwr_ready", "o_brd_ready"):
                if int(getattr(d, name).value):
                    self.reset_ready_seen.append(name)
            return
        self.stale += int(d.o_evt_stale_host_rsp.value)
        if int(d.o_evt_host_wr_err.value):
            self.wr_err += 1
            self.wr_err_ids.append((int(d.o_wr_err_kind.value), int(d.o_wr_err_info.value)))

    def drive(self):
        pass


# Field positions of seg_t, counted from its last flag
SEG_ADDR_LSB = 1 + 12 + 13 + 7 + 13
SEG_BUCKET_BIT = SEG_ADDR_LSB + 64


class StopMonitor:
    """Records, with the level of stop, each segment the write path takes from the park and
    each AW and W handshake on the host."""

    def __init__(self, bench, dut):
        self.bench, self.dut = bench, dut
        self.taken = []
        self.aw = []
        self.w = []

    def reset(self):
        self.taken.clear()
        self.aw.clear()
        self.w.clear()

    def sample(self):
        d = self.dut
        if self.bench.in_reset:
            return
        stop = int(d.i_stop.value)
        if int(d.u_dma.park_valid.value) and int(d.u_dma.park_take.value):
            seg = int(d.u_dma.park_seg.value)
            self.taken.append((stop, (seg >> SEG_ADDR_LSB) & ((1 << 64) - 1),
                               (seg >> SEG_BUCKET_BIT) & 1))
        if int(d.o_host_awvalid.value) and int(d.i_host_awready.value):
            self.aw.append((stop, int(d.o_host_awaddr.value), int(d.o_host_awlen.value)))
        if int(d.o_host_wvalid.value) and int(d.i_host_wready.value):
            self.w.append((stop, int(d.o_host_wlast.value)))

    def drive(self):
        pass


def log(dut, text):
    dut._log.info(text)


# Expected data

def client_beats(mem, addr, length):
    start = addr & ~(BEAT - 1)
    count = ((addr % BEAT + length - 1) >> 5) + 1
    return [int.from_bytes(mem.read(start + k * BEAT, BEAT), "little") for k in range(count)]


def check_client(dut, name, requests, beats, mem, errors=()):
    index = 0
    for addr, length in requests:
        expect = client_beats(mem, addr, length)
        err = int(any(e(addr) for e in errors))
        for k, value in enumerate(expect):
            assert index < len(beats), f"{name}: missing beats for {addr:#x}+{length}"
            got = beats[index]
            index += 1
            assert got["last"] == int(k == len(expect) - 1), f"{name}: last flag at {addr:#x} beat {k}"
            assert got["err"] == err, f"{name}: err flag at {addr:#x} beat {k}"
            if not err:
                assert got["data"] == value, f"{name}: data at {addr:#x} beat {k}"
    assert index == len(beats), f"{name}: {len(beats) - index} extra beats"


def page_split(addr, length):
    pieces = []
    while length:
        take = min(length, 4096 - (addr & 0xFFF))
        pieces.append((addr, take))
        addr += take
        length -= take
    return pieces


def make_h2c_unit(rng, style, host_base):
    """Returns a list of (host addr, len, slot offset) covering part of a slot."""
    pieces = []
    if style == "prp":
        blocks = rng.choice([1, 2, 3, 8])
        total = 512 * blocks
        offset = rng.randrange(0, 4096, 4)
        addr = host_base + offset
        pos = 0
        for piece_addr, take in page_split(addr, total):
            pieces.append((piece_addr, take, pos))
            pos += take
    elif style == "ext":
        blocks = rng.choice([1, 2, 4, 8])
        addr = host_base + rng.randrange(0, 4096, 8)
        for block in range(blocks):
            for piece_addr, take in page_split(addr, 512):
                pieces.append((piece_addr, take, block * 512 + (piece_addr - addr)))
            addr += 512
            for piece_addr, take in page_split(addr, 8):
                pieces.append((piece_addr, take, META_BASE + block * 8 + (piece_addr - addr)))
            addr += 8
    else:
        total = rng.choice([512, 1024, 4096, rng.randrange(1, 4096)])
        pos = 0
        while pos < total:
            take = min(total - pos, rng.choice([1, 7, 31, 33, 100, 520, rng.randrange(1, 900)]))
            addr = host_base + rng.randrange(0, 3 * 4096)
            for piece_addr, piece in page_split(addr, take):
                pieces.append((piece_addr, piece, pos + (piece_addr - addr)))
            pos += take
    return pieces


def expected_slot(mem, pieces):
    content = bytearray(SLOT_BYTES)
    covered = [False] * SLOT_BYTES
    for addr, length, offset in pieces:
        content[offset:offset + length] = mem.read(addr, length)
        for k in range(offset, offset + length):
            assert not covered[k]
            covered[k] = True
    words = sorted({k // BEAT for k in range(SLOT_BYTES) if covered[k]})
    for word in words:
        for k in range(word * BEAT, word * BEAT + BEAT):
            if not covered[k]:
                content[k] = 0
    return content, words


async def run_h2c(env, units, seed_tag=0x100, slots=None):
    """Sends every unit's segments and checks placement against the model."""
    if slots is None:
        slots = await env.alloc(len(units))
    expect = {}
    for index, (slot, pieces) in enumerate(zip(slots, units)):
        tag = seed_tag + index
        expect[slot] = (tag, pieces)
        for k, (addr, length, offset) in enumerate(pieces):
            env.seg.send({"c2h": 0, "bucket": 0, "addr": addr, "len": length, "slot": slot,
                          "slot_off": offset, "tag": tag, "last": int(k == len(pieces) - 1)})
    # Read each unit back as soon as it is reported placed
    early = []
    env.readback.data.clear()

    def read_on_placed(item):
        if item["slot"] in expect and not item["err"]:
            content, words = expected_slot(env.mem, expect[item["slot"]][1])
            early.append((item["slot"], content, words))
            for word in words:
                env.readback.source.send({"slot": item["slot"], "word": word})

    env.placed.on_item = read_on_placed
    first = len(env.placed.items)
    await env.bench.wait_until(lambda: len(env.placed.items) >= first + len(units), 60000,
                               "placed events")
    total = sum(len(words) for _, _, words in early)
    await env.bench.wait_until(lambda: len(env.readback.data) == total, 20000, "early reads")
    env.placed.on_item = None
    got = bytearray()
    for value in env.readback.data:
        got += value.to_bytes(BEAT, "little")
    index = 0
    for slot, content, words in early:
        for word in words:
            want = content[word * BEAT:(word + 1) * BEAT]
            have = got[index * BEAT:(index + 1) * BEAT]
            index += 1
            assert want == have, f"slot {slot} word {word} not in place when placed was reported"
    events = env.placed.items[first:]
    seen = set()
    for event in events:
        assert event["slot"] in expect, f"placed for unknown slot {event['slot']}"
        assert event["slot"] not in seen, f"second placed for slot {event['slot']}"
        seen.add(event["slot"])
        assert event["tag"] == expect[event["slot"]][0], "placed tag"
    return slots, expect, events


async def check_slots(env, expect, errored=()):
    for slot, (tag, pieces) in expect.items():
        content, words = expected_slot(env.mem, pieces)
        got = await env.read_slot(slot, words)
        if slot in errored:
            continue
        for index, word in enumerate(words):
            want = content[word * BEAT:(word + 1) * BEAT]
            have = got[index * BEAT:(index + 1) * BEAT]
            assert want == have, (f"slot {slot} word {word}: expected {want.hex()} got {have.hex()}")


def seed():
    return int(os.environ.get("BNV_SEED", "1"))


class DmaTest(uvm_test):
    """Builds the environment from the test's seed and options, then runs its body."""

    seed_scale = (1, 0)
    options = {}

    def build_phase(self):
        scale, offset = self.seed_scale
        ConfigDB().set(None, "*", "CFG", DmaConfig(seed() * scale + offset, **self.options))
        self.env = DmaEnv("env", self)

    @property
    def dut(self):
        return cocotb.top

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.env.start()
            await self.body()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError


@pyuvm.test()
class FetchInOrderTest(DmaTest):
    """SQE fetch and list reads return in request order with random reordering."""

    seed_scale = (11, 1)

    async def body(self):
        dut, env = self.dut, self.env
        rng = env.rng
        fetches, lists = [], []
        for _ in range(120):
            addr = 0x10_0000_0000 + rng.randrange(0, 64) * 4096 + rng.randrange(0, 64) * 64
            length = min(64 * rng.randint(1, 8), 4096 - (addr & 0xFFF))
            fetches.append((addr, length))
            env.fetch.send({"addr": addr, "len": length})
        for _ in range(60):
            addr = 0x20_0000_0000 + rng.randrange(0, 64) * 4096 + rng.randrange(0, 512) * 8
            length = min(8 * rng.randint(1, 64), 4096 - (addr & 0xFFF))
            lists.append((addr, length))
            env.list.send({"addr": addr, "len": length})
        log(dut, f"fetch: {len(fetches)} fetch and {len(lists)} list requests queued")
        await env.drain()
        check_client(dut, "fetch", fetches, env.fetch_beats.items, env.mem)
        check_client(dut, "list", lists, env.list_beats.items, env.mem)
        assert env.events.stale == 0
        assert env.host.reordered > len(env.host.ar_log) // 4, "host returned too few reads out of order"
        log(dut, f"fetch: {env.host.reordered} of {len(env.host.ar_log)} reads completed out of issue order")
        log(dut, f"fetch: {len(env.fetch_beats.items)} fetch beats and "
                 f"{len(env.list_beats.items)} list beats checked")


@pyuvm.test()
class H2cPlacementTest(DmaTest):
    """Host-to-slot segments with odd offsets, page splits and extended-LBA pieces."""

    seed_scale = (13, 2)

    async def body(self):
        dut, env = self.dut, self.env
        rng = env.rng
        total = 0
        for batch in range(6):
            # Place into even slots while the back end writes the odd slot of each RAM
            pairs = await env.alloc(16)
            place = [slot for slot in pairs if slot % 2 == 0][:6]
            backend = [slot ^ 1 for slot in place if slot ^ 1 in pairs]
            units = []
            for index in range(len(place)):
                style = ["prp", "ext", "sgl"][(batch + index) % 3]
                units.append(make_h2c_unit(rng, style, 0x40_0000_0000 + (batch * 8 + index) * 0x10000))
            backend_data = {}
            for slot in backend:
                backend_data[slot] = bytes(rng.getrandbits(8) for _ in range(SLOT_BYTES))
                await env.fill_slot(slot, backend_data[slot], list(range(130)))
            _, expect, _ = await run_h2c(env, units, slots=place)
            await env.bench.wait_until(lambda: env.bwr.idle(), 20000, "back-end writes")
            await check_slots(env, expect)
            for slot in backend:
                got = await env.read_slot(slot, list(range(130)))
                assert got == backend_data[slot], f"back-end slot {slot} corrupted"
            for slot in pairs:
                env.slots.free_queue.append(slot)
            await env.bench.wait(20)
            total += len(units)
            log(dut, f"h2c: batch {batch} placed and checked beside {len(backend)} back-end slots, "
                     f"{total} units so far")
        await env.drain()
        assert env.events.stale == 0


@pyuvm.test()
class ExtLbaPageInWordTest(DmaTest):
    """Two 4096+8 extended-LBA blocks from PRP pages: a page boundary inside slot word 127."""

    seed_scale = (41, 9)

    async def body(self):
        dut, env = self.dut, self.env
        base = 0x45_0000_0000
        units = []
        for block in range(2):
            start = base + block * 4104
            pieces = []
            for addr, length in page_split(start, 4096):
                pieces.append((addr, length, addr - start))
            for addr, length in page_split(start + 4096, 8):
                pieces.append((addr, length, META_BASE + addr - start - 4096))
            units.append(pieces)
        assert (units[1][0][1] % BEAT) != 0, "the second block must split inside a slot word"
        for round_index in range(4):
            slots, expect, _ = await run_h2c(env, units, seed_tag=0x300 + round_index)
            await check_slots(env, expect)
            for slot in slots:
                env.slots.free_queue.append(slot)
            await env.bench.wait(10)
            log(dut, f"ext-lba: round {round_index} placed both blocks, word 127 fed by two reads")
        await env.drain()


@pyuvm.test()
class H2cBucketLastTest(DmaTest):
    """A host-to-slot unit that ends with a bit bucket is still placed and zero-filled."""

    seed_scale = (43, 10)

    async def body(self):
        dut, env = self.dut, self.env
        slots = await env.alloc(1)
        slot = slots[0]
        data = (0x46_0000_0000 + 12, 100, 0)
        env.seg.send({"c2h": 0, "bucket": 0, "addr": data[0], "len": data[1], "slot": slot,
                      "slot_off": data[2], "tag": 0x77, "last": 0})
        env.seg.send({"c2h": 0, "bucket": 1, "addr": 0, "len": 100, "slot": slot,
                      "slot_off": 100, "tag": 0x77, "last": 1})
        await env.bench.wait_until(lambda: len(env.placed.items) == 1, 5000, "placed")
        event = env.placed.items[0]
        assert (event["slot"], event["tag"], event["err"]) == (slot, 0x77, 0), f"placed {event}"
        await check_slots(env, {slot: (0x77, [data])})
        await env.drain()
        assert len(env.host.ar_log) == 1, f"{len(env.host.ar_log)} reads for one data segment"
        log(dut, "bucket: unit ending with a bit bucket placed after one read")


@pyuvm.test()
class C2hAndPostedTest(DmaTest):
    """Slot-to-host segments with partial strobes, buckets and interleaved posted writes."""

    seed_scale = (17, 3)

    async def body(self):
        dut, env = self.dut, self.env
        rng = env.rng
        units = 10
        slots = await env.alloc(units)
        plan = []
        expected_mem = {}
        posted = []
        unit_beats = {}
        for index, slot in enumerate(slots):
            content = bytes(rng.getrandbits(8) for _ in range(SLOT_BYTES))
            total = rng.choice([512, 2048, 4096, 4160])
            pos = 0
            pieces = []
            while pos < total:
                take = min(total - pos, rng.choice([4096, 520, 512, 8, 33, rng.randrange(1, 700)]))
                bucket = int(rng.random() < 0.15)
                addr = 0x80_0000_0000 + index * 0x100000 + rng.randrange(0, 16 * 4096)
                for piece_addr, piece in page_split(addr, take):
                    pieces.append((piece_addr, piece, pos + piece_addr - addr, bucket))
                pos += take
            plan.append((slot, content, pieces, 0x200 + index))
            for k, (addr, length, offset, bucket) in enumerate(pieces):
                env.seg.send({"c2h": 1, "bucket": bucket, "addr": addr, "len": length, "slot": slot,
                              "slot_off": offset, "tag": 0x200 + index,
                              "last": int(k == len(pieces) - 1)})
                if not bucket:
                    for j in range(length):
                        expected_mem[addr + j] = content[offset + j]
                if rng.random() < 0.3:
                    cq_addr = 0x90_0000_0000 + len(posted) * 16
                    msix = int(rng.random() < 0.3)
                    data = rng.getrandbits(128)
                    if msix:
                        cq_addr = 0xFEE0_0000 + len(posted) * 4
                    posted.append((cq_addr, data, msix))
                    env.cplwr.send({"addr": cq_addr, "data": data, "msix": msix})
            unit_beats[slot] = sum(((a % BEAT + n - 1) >> 5) + 1 for a, n, _, b in pieces if not b)
        log(dut, f"c2h: {sum(len(p[2]) for p in plan)} segments and {len(posted)} posted writes queued")

        # Fill the slots from the back-end side afterwards in random order, with each slot's
        # data announced on its first beat, so the segments wait parked and then cut through
        await env.bench.wait_until(lambda: env.seg.idle(), 20000, "segments parked")
        await env.bench.wait(50)
        early = [addr for _, addr, _ in env.host.aw_log if 0x80_0000_0000 <= addr < 0x90_0000_0000]
        assert not early, f"data written at {early[0]:#x} before its slot had data"
        fill_order = list(plan)
        rng.shuffle(fill_order)
        for slot, content, pieces, _ in fill_order:
            top = max(offset + length for _, length, offset, _ in pieces)
            words = list(range(min(128, (top + 31) // 32)))
            if top > META_BASE:
                words += [128, 129]
            env.avail.send(slot)
            await env.fill_slot(slot, content, words)
        await env.bench.wait_until(lambda: len(env.sent.items) >= units, 80000, "sent events")
        await env.drain()

        # Check sent events and host memory
        assert [e["slot"] for e in env.sent.items] == [p[0] for p in fill_order], \
            "sent events out of data order"
        assert [e["tag"] for e in env.sent.items] == [p[3] for p in fill_order], "sent tags"
        for addr, value in expected_mem.items():
            got = env.mem.read(addr, 1)[0]
            assert got == value, f"host byte {addr:#x}: expected {value:#x} got {got:#x}"
        for index, (addr, data, msix) in enumerate(posted):
            size = 4 if msix else 16
            got = env.mem.read(addr, size)
            assert got == data.to_bytes(16, "little")[:size], f"posted write {index} at {addr:#x}"

        # Every strobed byte belongs to a segment or a posted write
        allowed = set(expected_mem)
        for addr, data, msix in posted:
            allowed.update(range(addr, addr + (4 if msix else 16)))
        stray = env.host.written - allowed
        assert not stray, f"{len(stray)} host bytes written outside every segment, first {min(stray):#x}"
        # Posted writes leave in acceptance order, and data bursts unit by unit in data order
        posted_aw = [(item["addr"], 0) for _, item in env.cplwr.sent]
        data_aw = []
        for slot, _, pieces, _ in fill_order:
            for addr, length, _, bucket in pieces:
                if bucket:
                    continue
                end = addr + length
                while addr < end:
                    stop = min(end, (addr | 511) + 1)
                    beats = ((addr % BEAT) + (stop - addr) - 1 >> 5) + 1
                    data_aw.append((addr, beats - 1))
                    addr = stop
        posted_set = {addr for addr, _ in posted_aw}
        got_aw = [(addr, length) for _, addr, length in env.host.aw_log]
        got_posted = [entry for entry in got_aw if entry[0] in posted_set and entry[1] == 0]
        got_data = [entry for entry in got_aw if not (entry[0] in posted_set and entry[1] == 0)]
        assert got_posted == posted_aw, "posted writes differ from acceptance order"
        assert got_data == data_aw, "data bursts differ from data order"
        log(dut, f"c2h: {len(got_aw)} bursts in order, {len(expected_mem)} host bytes and "
                 f"{len(posted)} posted writes checked")
        assert env.events.stale == 0 and env.events.wr_err == 0


@pyuvm.test()
class ErrorsTest(DmaTest):
    """AXI read errors on fetch and placement, write errors on B."""

    seed_scale = (19, 4)

    async def body(self):
        dut, env = self.dut, self.env
        rng = env.rng
        bad_page = 0x30_0000_5000
        env.host.read_error = lambda addr: (addr & ~0xFFF) == bad_page
        env.host.write_error = lambda addr: (addr & ~0xFFF) == 0x90_0000_7000
        requests = [(0x30_0000_4000, 512), (bad_page + 64, 256), (0x30_0000_6000 + 64, 448)]
        for addr, length in requests:
            env.fetch.send({"addr": addr, "len": length})
        await env.drain()
        check_client(dut, "fetch", requests, env.fetch_beats.items, env.mem,
                     errors=[lambda a: (a & ~0xFFF) == bad_page])
        log(dut, "errors: fetch error flagged on every beat of the failing read")

        good = make_h2c_unit(rng, "prp", 0x31_0000_0000)
        bad = [(bad_page + 100, 300, 0), (0x31_0001_0000 + 7, 212, 300)]
        slots, expect, events = await run_h2c(env, [good, bad])
        by_slot = {e["slot"]: e["err"] for e in events}
        assert by_slot[slots[0]] == 0 and by_slot[slots[1]] == 1, f"placed err flags {by_slot}"
        await check_slots(env, {slots[0]: expect[slots[0]]})
        log(dut, "errors: placement error reported on the failing unit only")

        # Fail one CQE, one message and one data burst, each after a write that succeeds
        cqe_sqid, cqe_cid, cqe_cq = 0x23, 0xBEEF, 0x41
        vector = 0x57
        data_fail = 0x91_0000_0400
        failing = {0x90_0000_7000, 0xFEE0_1000, data_fail}
        env.host.write_error = lambda addr: addr in failing
        cqe = rng.getrandbits(128) & ~(0xFF << 80) & ~(0xFFFF << 96)
        cqe |= cqe_sqid << 80 | cqe_cid << 96
        env.cplwr.send({"addr": 0x90_0000_7000, "data": cqe, "msix": 0, "index": cqe_cq})
        env.cplwr.send({"addr": 0x90_0000_8000, "data": 2, "msix": 0, "index": 3})
        await env.drain()
        assert env.events.wr_err == 1, f"{env.events.wr_err} write error pulses"
        assert env.events.stale == 0
        log(dut, "errors: B error pulsed host_wr_err once")

        env.cplwr.send({"addr": 0xFEE0_0FFC, "data": 5, "msix": 1, "index": vector - 1})
        env.cplwr.send({"addr": 0xFEE0_1000, "data": 6, "msix": 1, "index": vector})
        await env.drain()

        # One segment from 0x91_0000_0140 writes bursts at 0x140, 0x200, 0x400 and 0x600
        slot = (await env.alloc(1))[0]
        content = bytes(rng.getrandbits(8) for _ in range(SLOT_BYTES))
        env.seg.send({"c2h": 1, "bucket": 0, "addr": 0x91_0000_0140, "len": 1400, "slot": slot,
                      "slot_off": 0, "tag": 0x3A5, "last": 1})
        await env.bench.wait_until(lambda: env.seg.idle(), 2000, "segment taken")
        env.avail.send(slot)
        await env.fill_slot(slot, content, list(range(44)))
        await env.bench.wait_until(lambda: len(env.sent.items) >= 1, 20000, "sent event")
        await env.drain()
        bursts = [addr for _, addr, _ in env.host.aw_log if 0x91_0000_0000 <= addr < 0x92_0000_0000]
        assert bursts == [0x91_0000_0140, 0x91_0000_0200, 0x91_0000_0400, 0x91_0000_0600], \
            f"data bursts {[hex(a) for a in bursts]}"

        expected = [(HWR_CQE, cqe_cq << 24 | cqe_sqid << 16 | cqe_cid),
                    (HWR_MSIX, vector << 24 | 0xFF << 16 | 0xFFFF),
                    (HWR_DATA, data_fail >> 5)]
        got = env.events.wr_err_ids
        assert got == expected, \
            f"write error kinds {[(k, hex(i)) for k, i in got]}, expected {[(k, hex(i)) for k, i in expected]}"
        assert env.events.stale == 0
        log(dut, "errors: CQE, message and data write errors name their kind and source")


@pyuvm.test()
class StaleResponseTest(DmaTest):
    """R and B responses with nothing outstanding are dropped and reported."""

    seed_scale = (23, 5)

    async def body(self):
        dut, env = self.dut, self.env
        # R and B share one event bit, so inject them apart
        env.host.stale_r.extend([100, 200])
        await env.bench.wait(30)
        env.host.stale_b.extend([0, 5])
        await env.bench.wait(30)
        assert env.events.stale == 4, f"{env.events.stale} stale pulses"
        requests = [(0x50_0000_0000 + 64, 448)]
        env.fetch.send({"addr": requests[0][0], "len": requests[0][1]})
        await env.drain()
        check_client(dut, "fetch", requests, env.fetch_beats.items, env.mem)
        log(dut, "stale: four stale responses dropped, the next fetch is intact")


@pyuvm.test()
class StalePresentedTagTest(DmaTest):
    """R beats on a tag presented on AR but not yet accepted are dropped, and its read is delivered."""

    seed_scale = (71, 19)
    options = dict(latency=(40, 120))

    async def body(self):
        dut, env = self.dut, self.env
        host, rng = env.host, env.rng
        requests = {"fetch": [], "list": []}

        def send(kind, region):
            if kind == "fetch":
                addr = region + rng.randrange(0, 64) * 4096 + rng.randrange(0, 56) * 64
                length = 64 * rng.randint(1, 8)
            else:
                addr = region + rng.randrange(0, 64) * 4096 + rng.randrange(0, 448) * 8
                length = 8 * rng.randint(1, 64)
            length = min(length, 4096 - (addr & 0xFFF))
            requests[kind].append((addr, length))
            getattr(env, kind).send({"addr": addr, "len": length})

        # A stale beat while the AR waits, and one in the cycle of its handshake, with other reads in flight
        stale = 0
        for mode, kind in (("wait", "fetch"), ("handshake", "fetch"), ("wait", "list"), ("handshake", "list")):
            issued = len(host.ar_log) + 4
            for _ in range(4):
                send("fetch", 0x58_0000_0000)
            await env.bench.wait_until(lambda: len(host.ar_log) >= issued, 2000, "reads in flight")
            host.ambush_next_read(mode)
            send(kind, 0x59_0000_0000)
            await env.bench.wait_until(lambda: host.ambush is None, 2000, f"{mode} ambush")
            stale += 1
            _, rid, _, cycle = host.ambush_log[-1]
            log(dut, f"stale: {kind} read on tag {rid} met a stale beat in cycle {cycle} ({mode}), "
                     f"{host.outstanding_reads} reads outstanding")

        # Beats on the next tag every cycle from before its read is issued until it is presented
        await env.drain()
        host.flood(0)
        await env.bench.wait(3)
        send("fetch", 0x5A_0000_0000)
        await env.bench.wait_until(lambda: host.flood_id is None, 2000, "read on tag 0")
        stale += host.flood_beats
        log(dut, f"stale: {host.flood_beats} stale beats on tag 0 up to its AR")
        assert host.flood_beats >= 5, "the stale beats began after the read was issued"
        await env.drain()
        check_client(dut, "fetch", requests["fetch"], env.fetch_beats.items, env.mem)
        check_client(dut, "list", requests["list"], env.list_beats.items, env.mem)
        assert env.events.stale == stale, f"{env.events.stale} stale pulses, {stale} stale beats sent"

        # A B response while the only write waits on AW
        host.hold_aw = True
        env.cplwr.send({"addr": 0x5B_0000_0040, "data": 0x1234_5678, "msix": 0, "index": 0})
        await env.bench.wait_until(lambda: int(dut.o_host_awvalid.value), 200, "write on AW")
        host.stale_b.append(0)
        await env.bench.wait(4)
        host.hold_aw = False
        await env.drain()
        assert env.events.stale == stale + 1, f"{env.events.stale - stale} stale pulses for one early B"
        assert env.mem.read(0x5B_0000_0040, 4) == (0x1234_5678).to_bytes(4, "little"), "CQE write"
        log(dut, f"stale: {stale} R beats and one B response dropped, every read and write intact")


@pyuvm.test()
class ResetMidTrafficTest(DmaTest):
    """Hard reset with traffic in flight, then a transfer in the first cycle after."""

    seed_scale = (29, 6)

    async def body(self):
        dut, env = self.dut, self.env
        rng = env.rng
        for _ in range(40):
            addr = 0x60_0000_0000 + rng.randrange(0, 64) * 4096 + rng.randrange(0, 8) * 512
            env.fetch.send({"addr": addr, "len": 512})
        units = [make_h2c_unit(rng, "sgl", 0x61_0000_0000 + k * 0x10000) for k in range(4)]
        slots = await env.alloc(len(units))
        for slot, pieces in zip(slots, units):
            for k, (addr, length, offset) in enumerate(pieces):
                env.seg.send({"c2h": 0, "bucket": 0, "addr": addr, "len": length, "slot": slot,
                              "slot_off": offset, "tag": 1, "last": int(k == len(pieces) - 1)})
        for k in range(6):
            env.cplwr.send({"addr": 0x62_0000_0000 + 16 * k, "data": k, "msix": 0})
        await env.bench.wait(150)
        log(dut, "reset: hard reset with traffic in flight")
        request = (0x63_0000_0000 + 64, 192)
        first_cycle = await env.hard_reset(then=lambda: (env.fetch.send({"addr": request[0],
                                                                      "len": request[1]}),
                                                      setattr(env.slots, "want", 1)))
        assert not env.events.reset_ready_seen, f"ready during reset: {env.events.reset_ready_seen}"

        # The fetch was offered in the first cycle after reset
        await env.drain()
        check_client(dut, "fetch", [request], env.fetch_beats.items, env.mem)
        assert first_cycle == (1, 1), f"fetch valid and ready in the first cycle: {first_cycle}"
        assert env.slots.taken[-1][1] == 0, "slot generation not reset"
        units = [make_h2c_unit(rng, "prp", 0x64_0000_0000)]
        _, expect, _ = await run_h2c(env, units)
        await check_slots(env, expect)
        log(dut, "reset: first transfer after reset and a following placement are intact")


@pyuvm.test()
class StopDrainTest(DmaTest):
    """Stop in mid-traffic refuses new work, drains reads in flight and raises idle."""

    seed_scale = (37, 8)

    async def body(self):
        dut, env = self.dut, self.env
        rng = env.rng
        requests = []
        for _ in range(24):
            addr = 0x65_0000_0000 + rng.randrange(0, 64) * 4096 + rng.randrange(0, 8) * 512
            requests.append((addr, 512))
            env.fetch.send({"addr": addr, "len": 512})
        units = [make_h2c_unit(rng, "ext", 0x66_0000_0000 + k * 0x10000) for k in range(6)]
        slots = await env.alloc(len(units))
        for slot, pieces in zip(slots, units):
            for k, (addr, length, offset) in enumerate(pieces):
                env.seg.send({"c2h": 0, "bucket": 0, "addr": addr, "len": length, "slot": slot,
                              "slot_off": offset, "tag": 9, "last": int(k == len(pieces) - 1)})
        await env.bench.wait_until(lambda: env.host.outstanding_reads >= 8, 2000, "reads in flight")
        dut.i_stop.value = 1
        await env.bench.wait(1)
        fetched = len(env.fetch.sent)
        segments = len(env.seg.sent)
        log(dut, f"stop: raised with {env.host.outstanding_reads} reads in flight, "
                 f"{fetched} fetches and {segments} segments accepted")
        await env.bench.wait_until(lambda: int(dut.o_dma_idle.value) and env.host.idle(), 20000,
                                   "idle under stop")
        assert len(env.fetch.sent) == fetched, "a fetch was accepted during stop"
        assert len(env.seg.sent) == segments, "a segment was accepted during stop"
        check_client(dut, "fetch", requests[:fetched], env.fetch_beats.items, env.mem)

        # Units whose last segment got in are placed; the rest are dropped by clear
        done = {e["slot"] for e in env.placed.items}
        complete = {item["slot"] for _, item in env.seg.sent if item["last"]}
        assert done == complete, f"placed {sorted(done)} but complete units {sorted(complete)}"
        await check_slots(env, {s: (9, p) for s, p in zip(slots, units) if s in done})
        dut.i_clear.value = 1
        await env.bench.wait(1)
        dut.i_clear.value = 0
        env.seg.queue.clear()
        dut.i_stop.value = 0
        for slot in slots:
            env.slots.free_queue.append(slot)
        log(dut, f"stop: {fetched} fetches and {len(done)} units drained, idle raised, cleared")

        # Traffic resumes on the same slots after the clear
        env.fetch.queue.clear()
        env.fetch_beats.items.clear()
        units = [make_h2c_unit(rng, "sgl", 0x68_0000_0000 + k * 0x10000) for k in range(6)]
        _, expect, _ = await run_h2c(env, units)
        await check_slots(env, expect)
        await env.drain()
        log(dut, "stop: placement after the clear is intact")


@pyuvm.test()
class StopParkTest(DmaTest):
    """Segments still in the park at stop write nothing, while a burst already on AW completes."""

    seed_scale = (71, 16)
    options = dict(busy=0.0, latency=(30, 30))

    async def body(self):
        dut, env = self.dut, self.env
        env.bwr.busy = 0.0
        rng = env.rng
        monitor = env.bench.add(StopMonitor(env.bench, dut))
        held, parked, late, orphan = await env.alloc(4)
        region = {slot: 0x7C_0000_0000 + k * 0x10000
                  for k, slot in enumerate((held, parked, late, orphan))}

        def send_unit(slot, tag, pieces):
            for k, (addr, take, offset) in enumerate(pieces):
                env.seg.send({"c2h": 1, "bucket": 0, "addr": addr, "len": take, "slot": slot,
                              "slot_off": offset, "tag": tag, "last": int(k == len(pieces) - 1)})

        def page_unit(slot):
            pieces = []
            pos = 0
            for piece_addr, take in page_split(region[slot] + 100, 4096):
                pieces.append((piece_addr, take, pos))
                pos += take
            return pieces

        def region_of(addr):
            return next((slot for slot, start in region.items() if start <= addr < start + 0x10000),
                        None)

        # Fill three slots, so that only stop keeps their segments off the host
        for slot in (held, parked, late):
            await env.fill_slot(slot, bytes(rng.getrandbits(8) for _ in range(4096)),
                                list(range(128)))
        await env.bench.wait_until(lambda: env.bwr.idle(), 5000, "slot fill")

        # Start the held unit's first burst with W held, so that its later segments queue
        env.host.hold_w = True
        send_unit(held, 1, [(region[held] + j * 512, 512, j * 512) for j in range(8)])
        env.avail.send(held)
        await env.bench.wait_until(lambda: monitor.aw, 2000, "first AW of the held unit")
        send_unit(parked, 2, page_unit(parked))
        send_unit(late, 3, page_unit(late))
        send_unit(orphan, 4, [(region[orphan] + j * 512, 512, j * 512) for j in range(4)])
        await env.bench.wait_until(lambda: env.seg.idle(), 2000, "segments parked")
        await env.bench.wait(20)
        assert all(region_of(addr) == held for _, addr, _ in monitor.aw), "AW of a parked unit"
        log(dut, f"stop park: {len(monitor.aw)} AW issued and {len(monitor.taken)} segments in the "
                 f"write path before stop, W held")

        # Raise stop, release one parked slot with it and one later, then let W go
        dut.i_stop.value = 1
        env.avail.send(parked)
        await env.bench.wait(30)
        env.avail.send(late)
        await env.bench.wait(30)
        env.host.hold_w = False
        released = env.bench.cycle
        await env.bench.wait_until(lambda: int(dut.o_dma_idle.value) and env.host.idle(), 3000,
                                   "idle under stop")
        log(dut, f"stop park: idle {env.bench.cycle - released} cycles after W was released")

        # Nothing leaves the park with data during stop
        before_aw = [(addr, length) for stop, addr, length in monitor.aw if not stop]
        before_taken = [addr for stop, addr, bucket in monitor.taken if not stop and not bucket]
        during = [(addr, bucket) for stop, addr, bucket in monitor.taken if stop]
        unbucketed = [addr for addr, bucket in during if not bucket]
        assert not unbucketed, (f"{len(unbucketed)} segments left the park with data during stop, "
                                f"first {unbucketed[0]:#x}")

        # Every AW of stop belongs to a segment that the write path held before stop
        stop_aw = [(addr, length) for stop, addr, length in monitor.aw if stop]
        stray = [addr for addr, _ in stop_aw
                 if not any(seg <= addr < seg + 512 for seg in before_taken)]
        assert not stray, f"AW at {stray[0]:#x} during stop for a segment taken during stop"
        assert not any(region_of(addr) != held for addr, _ in stop_aw), "AW of a parked unit"

        # The burst already on AW completes, and every AW gets exactly its beats
        assert before_aw, "no burst was on AW before stop"
        beats = sum(length + 1 for _, _, length in monitor.aw)
        lasts = sum(last for _, last in monitor.w)
        assert len(monitor.w) == beats and lasts == len(monitor.aw), \
            f"{len(monitor.w)} W beats and {lasts} WLAST for {len(monitor.aw)} AW of {beats} beats"
        assert any(stop for stop, _ in monitor.w), "the started burst sent no beat during stop"
        written_in_stop = len({addr & ~511 for addr, _ in stop_aw})
        log(dut, f"stop park: {len(during)} segments left the park as buckets, {written_in_stop} "
                 f"segments already in the write path were sent, every AW got its beats")

        # Every unit whose last segment was released reports once, the orphan stays parked
        sent = [(e["slot"], e["tag"]) for e in env.sent.items]
        assert sorted(sent) == sorted([(held, 1), (parked, 2), (late, 3)]), f"sent events {sent}"
        held_sent = next(e["cycle"] for e in env.sent.items if e["slot"] == held)
        assert held_sent >= env.host.w_log[-1][0], "held unit reported before its last W beat"
        assert not any(region_of(addr) in (parked, late, orphan) for _, addr, _ in env.host.aw_log), \
            "a unit parked at stop wrote to the host"

        # Clear, then a unit on a fresh slot waits for its own data as usual
        dut.i_clear.value = 1
        await env.bench.wait(1)
        dut.i_clear.value = 0
        dut.i_stop.value = 0
        for slot in (held, parked, late, orphan):
            env.slots.free_queue.append(slot)
        await env.bench.wait(10)
        slot, = await env.alloc(1)
        content = bytes(rng.getrandbits(8) for _ in range(4096))
        addr = 0x7D_0000_0000 + 100
        pieces = []
        pos = 0
        for piece_addr, take in page_split(addr, 4096):
            pieces.append((piece_addr, take, pos))
            pos += take
        send_unit(slot, 5, pieces)
        await env.fill_slot(slot, content, list(range(128)))
        env.avail.send(slot)
        await env.bench.wait_until(lambda: len(env.sent.items) == 4, 5000, "sent after the clear")
        await env.drain()
        assert env.mem.read(addr, 4096) == content, "host data after the clear"
        assert not any(region_of(a) in (parked, late, orphan) for _, a, _ in env.host.aw_log), \
            "a unit parked at stop wrote after the clear"
        log(dut, "stop park: the unit after the clear is written after its own data")


@pyuvm.test()
class ThroughputTest(DmaTest):
    """One beat per cycle each way with a 400-cycle host and no backpressure."""

    seed_scale = (31, 7)
    options = dict(busy=0.0, latency=(400, 400))

    async def body(self):
        dut, env = self.dut, self.env
        units = [[(0x70_0000_0000 + k * 0x1000 + j * 512, 512, j * 512) for j in range(8)]
                 for k in range(48)]
        slots = await env.alloc(len(units))
        for slot, pieces in zip(slots, units):
            for k, (addr, length, offset) in enumerate(pieces):
                env.seg.send({"c2h": 0, "bucket": 0, "addr": addr, "len": length, "slot": slot,
                              "slot_off": offset, "tag": 3, "last": int(k == len(pieces) - 1)})
        await env.bench.wait_until(lambda: len(env.placed.items) == len(units), 20000, "placed")
        first = env.host.ar_log[0][0] + 400
        last = env.placed.items[-1]["cycle"]
        read_rate = 128 * len(units) / (last - first)
        log(dut, f"throughput: {128 * len(units)} read beats placed in {last - first} cycles "
                 f"after the first return, {read_rate:.3f} beats per cycle")

        # Slot to host, with the slots written from the back-end side first
        env.bwr.busy = 0.0
        contents = {}
        for slot in slots:
            contents[slot] = bytes(env.rng.getrandbits(8) for _ in range(4096))
            await env.fill_slot(slot, contents[slot], list(range(128)))
        await env.bench.wait_until(lambda: env.bwr.idle(), 20000, "slot fill")
        start = len(env.host.w_log)
        for slot in slots:
            env.seg.send({"c2h": 1, "bucket": 0, "addr": 0x71_0000_0000 + slot * 0x1000, "len": 4096,
                          "slot": slot, "slot_off": 0, "tag": 4, "last": 1})
            env.avail.send(slot)
        await env.drain()
        beats = env.host.w_log[start:]
        write_rate = len(beats) / (beats[-1][0] - beats[0][0] + 1)
        log(dut, f"throughput: {len(beats)} write beats in {beats[-1][0] - beats[0][0] + 1} cycles, "
                 f"{write_rate:.3f} beats per cycle")
        for slot in slots:
            assert env.mem.read(0x71_0000_0000 + slot * 0x1000, 4096) == contents[slot], f"slot {slot}"
        assert read_rate >= 0.9, f"read rate {read_rate:.3f}"
        assert write_rate >= 0.9, f"write rate {write_rate:.3f}"


async def c2h_rate_phase(env, label, base, count, landed):
    """Runs one batch of read-like units whose data becomes ready in random order."""
    dut, rng = env.dut, env.rng
    slots = await env.alloc(count)
    units = []
    for index, slot in enumerate(slots):
        content = bytes(rng.getrandbits(8) for _ in range(4096))
        addr = base + index * 0x4000 + rng.randrange(0, 4096, 4)
        pieces = []
        pos = 0
        for piece_addr, take in page_split(addr, 4096):
            pieces.append((piece_addr, take, pos))
            pos += take
        units.append((slot, index, content, pieces))
        for k, (piece_addr, take, offset) in enumerate(pieces):
            env.seg.send({"c2h": 1, "bucket": 0, "addr": piece_addr, "len": take, "slot": slot,
                          "slot_off": offset, "tag": index, "last": int(k == len(pieces) - 1)})
    await env.bench.wait_until(lambda: env.seg.idle(), 20000, "segments parked")

    # Each unit's CQE and message follow its sent event, as the completion engine does
    cqe_addr = {}
    first_sent = len(env.sent.items)
    first_aw = len(env.host.aw_log)
    first_w = len(env.host.w_log)
    first_bwr = len(env.bwr.sent)

    def post_cqe(item):
        tag = item["tag"]
        cqe_addr[tag] = base + 0x100_0000 + 16 * tag
        env.cplwr.send({"addr": cqe_addr[tag], "data": tag, "msix": 0})
        env.cplwr.send({"addr": 0xFEE0_0000 + 4 * tag, "data": tag, "msix": 1})

    env.sent.on_item = post_cqe

    # Data arrives in random order with the oldest unit last
    order = units[1:]
    rng.shuffle(order)
    order.append(units[0])
    if landed:
        for slot, _, content, _ in order:
            await env.fill_slot(slot, content, list(range(128)))
        await env.bench.wait_until(lambda: env.bwr.idle(), 40000, "slots landed")
        for slot, _, _, _ in order:
            env.avail.send(slot)
            await env.bench.wait(rng.randrange(0, 20))
    else:
        for slot, _, content, _ in order:
            await env.bench.wait_until(lambda: len(env.bwr.queue) < 8, 5000, "back-end stream")
            env.avail.send(slot)
            await env.fill_slot(slot, content, list(range(128)))
    await env.bench.wait_until(lambda: len(env.sent.items) == first_sent + count, 60000,
                               "sent events")
    await env.drain()
    env.sent.on_item = None

    # Check data, sent order and the CQE rule
    sent = env.sent.items[first_sent:]
    assert [e["tag"] for e in sent] == [u[1] for u in order], f"{label}: sent order"
    for slot, index, content, pieces in units:
        assert env.mem.read(pieces[0][0], 4096) == content, f"{label}: host data of unit {index}"
    aw_log = env.host.aw_log[first_aw:]
    position = {}
    last_data = {}
    for k, (_, addr, _) in enumerate(aw_log):
        position.setdefault(addr, k)
        if base <= addr < base + count * 0x4000:
            last_data[(addr - base) // 0x4000] = k
    for tag, addr in cqe_addr.items():
        assert last_data[tag] < position[addr], f"{label}: a data burst of unit {tag} follows its CQE"
    first_data = next(addr for _, addr, _ in aw_log if base <= addr < base + count * 0x4000)
    assert (first_data - base) // 0x4000 != 0, f"{label}: the oldest unit, ready last, went first"

    # Host write channel use over the transfer, and the back-end stream it follows
    w_cycles = [entry[0] for entry in env.host.w_log[first_w:]]
    window = w_cycles[-1] - w_cycles[0] + 1
    busy = len(w_cycles) / window
    fills = env.bwr.sent[first_bwr:]
    stream = 128 * count / (fills[-1][0] - fills[0][0] + 1)
    log(dut, f"rate: {label}: {len(w_cycles)} W beats ({count} units, {2 * count} posted "
             f"writes) in {window} cycles, W channel busy {busy:.3f}, back-end stream "
             f"{stream:.3f} beats per cycle")
    for slot in slots:
        env.slots.free_queue.append(slot)
    await env.bench.wait(5)
    return busy, stream


@pyuvm.test()
class C2hDataOrderRateTest(DmaTest):
    """Units whose data becomes ready in random order keep the host write channel busy."""

    seed_scale = (47, 11)
    options = dict(busy=0.0, latency=(400, 400))

    async def body(self):
        dut, env = self.dut, self.env
        env.bwr.busy = 0.0
        # Each unaligned 4 KiB unit needs 129 data beats, its CQE and its message, and its
        # second page's segment costs one cycle when its first beat takes two slot words, so
        # the write side's rate is at least 131 of 132 cycles (0.992). The top level needs 0.90
        # of the bus, and 0.95 leaves margin for the gaps between announcements.
        busy, _ = await c2h_rate_phase(env, "landed", 0x72_0000_0000, 64, landed=True)
        assert busy >= 0.95, f"W channel busy {busy:.3f} below 0.95 with landed data"

        # Cut-through: the host read chases the back-end write of the same slot, which shares
        # its RAM, so the write side can only match the stream
        busy, stream = await c2h_rate_phase(env, "streamed", 0x7A_0000_0000, 64, landed=False)
        assert busy >= 0.95 * stream, (f"W channel busy {busy:.3f} below 0.95 of the back-end "
                                       f"stream {stream:.3f}")


async def back_to_back_phase(env, label, base, count, offset, posted):
    """Sends landed units released one a cycle and returns the idle and allowed W cycles."""
    dut, rng = env.dut, env.rng
    slots = await env.alloc(count)
    units = []
    for index, slot in enumerate(slots):
        content = bytes(rng.getrandbits(8) for _ in range(4096))
        addr = base + index * 0x4000 + offset
        pieces = []
        pos = 0
        for piece_addr, take in page_split(addr, 4096):
            pieces.append((piece_addr, take, pos))
            pos += take
        units.append((slot, index, content, pieces))
        await env.fill_slot(slot, content, list(range(128)))
        for k, (piece_addr, take, slot_off) in enumerate(pieces):
            env.seg.send({"c2h": 1, "bucket": 0, "addr": piece_addr, "len": take, "slot": slot,
                          "slot_off": slot_off, "tag": index, "last": int(k == len(pieces) - 1)})
    await env.bench.wait_until(lambda: env.seg.idle() and env.bwr.idle(), 40000, "units landed")
    await env.bench.wait(20)

    # Post each unit's CQE and message as its sent event arrives
    cqe_addr = {}
    first_sent = len(env.sent.items)
    first_aw = len(env.host.aw_log)
    first_w = len(env.host.w_log)

    def post_cqe(item):
        tag = item["tag"]
        cqe_addr[tag] = base + 0x100_0000 + 16 * tag
        env.cplwr.send({"addr": cqe_addr[tag], "data": tag, "msix": 0})
        env.cplwr.send({"addr": 0xFEE0_0000 + 4 * tag, "data": tag, "msix": 1})

    env.sent.on_item = post_cqe if posted else None
    for slot, _, _, _ in units:
        env.avail.send(slot)
    await env.bench.wait_until(lambda: len(env.sent.items) == first_sent + count, 40000,
                               "sent events")
    await env.drain()
    env.sent.on_item = None

    # Check data, sent order and the CQE rule
    sent = env.sent.items[first_sent:]
    assert [e["tag"] for e in sent] == list(range(count)), f"{label}: sent order"
    for _, index, content, pieces in units:
        assert env.mem.read(pieces[0][0], 4096) == content, f"{label}: host data of unit {index}"
    aw_log = env.host.aw_log[first_aw:]
    position = {addr: k for k, (_, addr, _) in enumerate(aw_log)}
    last_data = {}
    for k, (_, addr, _) in enumerate(aw_log):
        if base <= addr < base + count * 0x4000:
            last_data[(addr - base) // 0x4000] = k
    for tag, addr in cqe_addr.items():
        assert last_data[tag] < position[addr], f"{label}: a data burst of unit {tag} follows its CQE"
    assert len(cqe_addr) == (count if posted else 0), f"{label}: {len(cqe_addr)} CQEs posted"

    # Count the cycles without a W beat from the first beat to the last data beat. W beats
    # follow the AW order, since every burst uses ID 0
    units_of = []
    for _, addr, length in aw_log:
        unit = (addr - base) // 0x4000 if base <= addr < base + count * 0x4000 else None
        units_of += [unit] * (length + 1)
    w_cycles = [entry[0] for entry in env.host.w_log[first_w:]]
    assert len(units_of) == len(w_cycles), \
        f"{label}: {len(w_cycles)} W beats for {len(units_of)} AW beats"
    end = max(cycle for cycle, unit in zip(w_cycles, units_of) if unit is not None)
    window = [cycle for cycle in w_cycles if cycle <= end]
    span = end - window[0] + 1
    idle = span - len(window)

    # A new slot costs the reader one cycle in the buffer's count lookup, which reaches the W
    # channel only when no posted beat since the last new slot let the reader get ahead. A
    # segment whose first beat takes two slot words costs the sequencer one cycle
    allowed = 0
    seen_posted = False
    started = set()
    for unit in units_of[:len(window)]:
        if unit is None:
            seen_posted = True
        elif unit not in started:
            allowed += int(bool(started) and not seen_posted)
            started.add(unit)
            seen_posted = False
    lookups = allowed
    allowed += sum(int(a % BEAT < off % BEAT) for _, _, _, p in units for a, _, off in p)
    log(dut, f"back to back: {label}: {len(window)} W beats ({sum(u is not None for u in units_of)} "
             f"data) in {span} cycles, {idle} idle, {allowed} allowed ({lookups} slot lookups)")
    for slot in slots:
        env.slots.free_queue.append(slot)
    await env.bench.wait(5)
    return idle, allowed


@pyuvm.test()
class C2hBackToBackRateTest(DmaTest):
    """Landed units released together keep a W beat on every cycle."""

    seed_scale = (59, 13)
    options = dict(busy=0.0, latency=(400, 400))

    async def body(self):
        env = self.env
        env.bwr.busy = 0.0
        results = {}
        for label, base, offset, posted in (("aligned", 0x76_0000_0000, 0, False),
                                            ("aligned with CQEs", 0x77_0000_0000, 0, True),
                                            ("unaligned with CQEs", 0x78_0000_0000, 100, True)):
            results[label] = await back_to_back_phase(env, label, base, 48, offset, posted)
        for label, (idle, allowed) in results.items():
            assert idle <= allowed, (f"{label}: {idle} idle W cycles while units were ready, "
                                     f"{allowed} allowed")


@pyuvm.test()
class CancelFenceTest(DmaTest):
    """Cancelled units report sent only after their host writes, and never write later."""

    seed_scale = (53, 12)
    options = dict(busy=0.0, latency=(50, 50))

    async def body(self):
        dut, env = self.dut, self.env
        env.bwr.busy = 0.0
        rng = env.rng
        slot_a, slot_b, slot_c = await env.alloc(3)
        base = {slot_a: 0x74_0000_0000, slot_b: 0x74_0001_0000, slot_c: 0x74_0002_0000}

        def send_unit(slot, tag):
            addr = base[slot] + 100
            pieces = []
            pos = 0
            for piece_addr, take in page_split(addr, 4096):
                pieces.append((piece_addr, take, pos))
                pos += take
            for k, (piece_addr, take, offset) in enumerate(pieces):
                env.seg.send({"c2h": 1, "bucket": 0, "addr": piece_addr, "len": take, "slot": slot,
                              "slot_off": offset, "tag": tag, "last": int(k == len(pieces) - 1)})
            return addr

        def writes_in(slot):
            return [addr for _, addr, _ in env.host.aw_log if base[slot] <= addr < base[slot] + 0x10000]

        # A: data sent, host holds W, cancel arrives while the unit's beats wait
        content_a = bytes(rng.getrandbits(8) for _ in range(4096))
        await env.fill_slot(slot_a, content_a, list(range(128)))
        await env.bench.wait_until(lambda: env.bwr.idle(), 5000, "slot A fill")
        addr_a = send_unit(slot_a, 1)
        env.host.hold_w = True
        env.avail.send(slot_a)
        await env.bench.wait_until(lambda: len(writes_in(slot_a)) > 0, 2000, "slot A bursts")
        await env.bench.wait(20)
        env.cancel.send(slot_a)
        await env.bench.wait(300)
        assert not env.sent.items, "sent reported while the unit's beats were held"
        env.host.hold_w = False
        await env.bench.wait_until(lambda: len(env.sent.items) == 1, 5000, "slot A sent")
        sent_cycle = env.sent.items[0]["cycle"]
        last_w = max(entry[0] for entry in env.host.w_log)
        assert sent_cycle >= last_w, f"sent at {sent_cycle} before the last W beat at {last_w}"
        assert env.mem.read(addr_a, 4096) == content_a, "slot A data"
        log(dut, f"cancel: held unit reported sent at cycle {sent_cycle}, after its last W beat "
                 f"at {last_w}")

        # B: segments parked, cancelled before data, then late data for the slot
        send_unit(slot_b, 2)
        await env.bench.wait_until(lambda: env.seg.idle(), 2000, "slot B segments")
        env.cancel.send(slot_b)
        await env.bench.wait_until(lambda: len(env.sent.items) == 2, 2000, "slot B sent")
        await env.fill_slot(slot_b, bytes(4096), list(range(128)))
        env.avail.send(slot_b)
        await env.bench.wait(400)
        assert not writes_in(slot_b), "a cancelled parked unit wrote to the host"

        # C: cancel before the segments arrive
        env.cancel.send(slot_c)
        await env.bench.wait(5)
        send_unit(slot_c, 3)
        await env.bench.wait_until(lambda: len(env.sent.items) == 3, 2000, "slot C sent")
        await env.bench.wait(200)
        assert not writes_in(slot_c), "a unit cancelled ahead of its segments wrote to the host"
        assert [(e["slot"], e["tag"]) for e in env.sent.items] == [(slot_a, 1), (slot_b, 2),
                                                                  (slot_c, 3)], "sent events"
        log(dut, "cancel: parked and not yet arrived units dropped, one sent event each")

        # Free B and take it again: its next unit parks until its own data
        env.slots.free_queue.append(slot_b)
        await env.bench.wait(5)
        again = await env.alloc(126)
        assert slot_b in again, f"slot {slot_b} not handed out again"
        before = len(env.host.aw_log)
        addr_b = send_unit(slot_b, 4)
        await env.bench.wait(400)
        assert len(env.host.aw_log) == before, "a unit on a freed slot left before its data"
        content_b = bytes(rng.getrandbits(8) for _ in range(4096))
        env.avail.send(slot_b)
        await env.fill_slot(slot_b, content_b, list(range(128)))
        await env.bench.wait_until(lambda: len(env.sent.items) == 4, 5000, "slot B sent again")
        await env.drain()
        assert env.mem.read(addr_b, 4096) == content_b, "slot B data after reuse"
        assert env.mem.read(addr_a, 4096) == content_a, "slot A data overwritten"
        allowed = set(range(addr_a, addr_a + 4096)) | set(range(addr_b, addr_b + 4096))
        stray = env.host.written - allowed
        assert not stray, f"{len(stray)} host bytes written by cancelled units"
        log(dut, "cancel: freed slot reused, its next unit waited for its own data")


@pyuvm.test()
class MergeStressTest(DmaTest):
    """Many interleaved unaligned and extended-LBA units with reordered reads all place."""

    seed_scale = (59, 13)
    options = dict(busy=0.05, latency=(400, 800))

    async def body(self):
        dut, env = self.dut, self.env
        rng = env.rng
        total = 0
        for round_index in range(3):
            units = []
            for index in range(64):
                style = ["prp", "ext"][index % 2]
                units.append(make_h2c_unit(rng, style, 0x76_0000_0000 +
                                           (round_index * 64 + index) * 0x10000))
            # Keep short fetch and list reads in flight too, so the read tags run out
            for k in range(96):
                env.fetch.send({"addr": 0x77_0000_0000 + (round_index * 96 + k) * 64, "len": 64})
                env.list.send({"addr": 0x78_0000_0000 + (round_index * 96 + k) * 64, "len": 64})
            slots, expect, _ = await run_h2c(env, units, seed_tag=0x400 + round_index * 64)
            await check_slots(env, expect)
            for slot in slots:
                env.slots.free_queue.append(slot)
            await env.bench.wait(10)
            total += len(units)
            log(dut, f"merge: round {round_index} placed {len(units)} units, {total} so far, "
                     f"{env.host.max_outstanding_reads} reads outstanding at most, "
                     f"{env.host.reordered} returned out of order")
        await env.drain()
        # Placement reads hold landing space for all their beats (512 in total) and the
        # clients hold at most 48 reads, so 128 at once needs placement reads of six beats
        # on average. These units mostly use 16- and 17-beat reads, so 112 is the floor.
        assert env.host.max_outstanding_reads >= 112, \
            f"only {env.host.max_outstanding_reads} reads outstanding at once"
        assert env.events.stale == 0


@pyuvm.test()
class ParkFullTest(DmaTest):
    """More parked segments than the park holds wait at the input and are all written."""

    seed_scale = (61, 14)
    options = dict(busy=0.1, latency=(50, 50))

    async def body(self):
        dut, env = self.dut, self.env
        rng = env.rng
        count = 100
        slots = await env.alloc(count)
        units = []
        for index, slot in enumerate(slots):
            content = bytes(rng.getrandbits(8) for _ in range(4096))
            addr = 0x79_0000_0000 + index * 0x4000 + 100
            pieces = []
            for piece_addr, take in page_split(addr, 4096):
                for start in range(0, take, 1500):
                    pieces.append((piece_addr + start, min(1500, take - start),
                                   piece_addr + start - addr))
            units.append((slot, index, content, pieces))
            for k, (piece_addr, take, offset) in enumerate(pieces):
                env.seg.send({"c2h": 1, "bucket": 0, "addr": piece_addr, "len": take,
                              "slot": slot, "slot_off": offset, "tag": index,
                              "last": int(k == len(pieces) - 1)})
        await env.bench.wait(3 * count + 200)
        parked = len(env.seg.sent)
        assert parked == 256, f"{parked} segments taken with no slot data, the park holds 256"
        log(dut, f"park: {parked} segments parked, the rest wait at the input")
        order = list(units)
        rng.shuffle(order)
        for slot, _, content, _ in order:
            await env.fill_slot(slot, content, list(range(128)))
            env.avail.send(slot)
        await env.bench.wait_until(lambda: len(env.sent.items) == count, 100000, "sent events")
        await env.drain()
        for slot, index, content, pieces in units:
            assert env.mem.read(pieces[0][0], 4096) == content, f"host data of unit {index}"
        log(dut, f"park: all {count} units written after their data, {len(env.host.aw_log)} bursts")



@pyuvm.test()
class ParkRaceTest(DmaTest):
    """Avail pulses for three slots meet a middle slot's segments on their way into the park."""

    seed_scale = (67, 15)
    options = dict(busy=0.0, latency=(30, 30))

    async def body(self):
        dut, env = self.dut, self.env
        env.bwr.busy = 0.0
        rng = env.rng
        base = 0x7B_0000_0000
        checked = 0
        for round_index, offset in enumerate(range(-3, 9)):
            slots = await env.alloc(3)
            middle = slots[1]
            contents = {}
            for slot in slots:
                contents[slot] = bytes(rng.getrandbits(8) for _ in range(1024))
                await env.fill_slot(slot, contents[slot], list(range(32)))
            await env.bench.wait_until(lambda: env.bwr.idle(), 2000, "slot fill")
            first_sent = len(env.sent.items)
            first_seg = len(env.seg.sent)
            first_avail = len(env.avail.log)
            addr = {slot: base + (round_index * 3 + k) * 0x1000 for k, slot in enumerate(slots)}
            tag = {slot: round_index * 3 + k for k, slot in enumerate(slots)}

            # Park the outer slots first
            for slot in (slots[0], slots[2]):
                env.seg.send({"c2h": 1, "bucket": 0, "addr": addr[slot], "len": 512, "slot": slot,
                              "slot_off": 0, "tag": tag[slot], "last": 1})
            await env.bench.wait_until(lambda: env.seg.idle(), 1000, "outer segments")
            await env.bench.wait(8)

            # Offer two back-to-back segments of the middle slot around the three pulses
            def send_middle():
                for piece in range(2):
                    env.seg.send({"c2h": 1, "bucket": 0, "addr": addr[middle] + piece * 512,
                                  "len": 512, "slot": middle, "slot_off": piece * 512,
                                  "tag": tag[middle], "last": piece})

            def send_pulses():
                for slot in slots:
                    env.avail.send(slot)

            if offset < 0:
                send_pulses()
                await env.bench.wait(-offset)
                send_middle()
            else:
                send_middle()
                await env.bench.wait(offset)
                send_pulses()
            await env.bench.wait_until(lambda: len(env.sent.items) == first_sent + 3, 5000,
                                       "sent events")

            # A source logs the edge of its transfer, a pulser the edge before its pulse. The
            # order is owed only when the middle slot had a segment parked at its pulse.
            taken = min(cycle for cycle, item in env.seg.sent[first_seg:] if item["slot"] == middle)
            pulse = next(cycle for cycle, slot in env.avail.log[first_avail:] if slot == middle) + 1
            order = [item["tag"] for item in env.sent.items[first_sent:]]
            if taken <= pulse:
                checked += 1
                assert order == [tag[slot] for slot in slots], \
                    (f"offset {offset}: units sent as tags {order}, pulses named "
                     f"{[tag[slot] for slot in slots]}, middle segment taken at {taken}, "
                     f"its pulse at {pulse}")
            log(dut, f"park: offset {offset}, middle segment taken {taken - pulse:+d} cycles from "
                     f"its pulse, sent order {order}")
            for slot in slots:
                length = 1024 if slot == middle else 512
                assert env.mem.read(addr[slot], length) == contents[slot][:length], \
                    f"offset {offset}: host data of slot {slot}"
                env.slots.free_queue.append(slot)
            await env.bench.wait(5)
        await env.drain()
        assert checked >= 9, f"only {checked} offsets had the middle segment parked at its pulse"
        log(dut, f"park: units sent in avail order at all {checked} offsets with a parked segment")

def test_dma():
    import cocotb_tools.runner
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    # Share the machine: at most two compile jobs
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    # A mutant run points these at a patched copy of the sources
    rtl = Path(os.environ.get("BNV_RTL_ROOT", root))
    build = Path(os.environ.get("BNV_BUILD_ROOT", root / "build")) / "dma"
    sources = [rtl / "rtl/pkg/bnv_pkg.sv", rtl / "rtl/common/bnv_fifo.sv",
               rtl / "rtl/common/bnv_ram_sp_model.sv", rtl / "rtl/common/bnv_ram_sp.sv",
               rtl / "rtl/common/bnv_ram_1r1w.sv"]
    for listing in ("rtl/dma/dma.f", "rtl/buf/buf.f"):
        sources += [rtl / line.strip() for line in (rtl / listing).read_text().splitlines()
                    if line.strip()]
    sources += [here / "tb_dma.vlt", here / "tb_dma.sv"]
    # Cancel the runner's --public-flat-rw, with which the model evaluated all its logic again
    # whenever the bench drove an input. tb_dma.vlt makes public what the bench reaches
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_dma", build_dir=build,
                 build_args=["--assert", "-Wno-fatal", "-Werror-USERERROR", "-j", "2", "-Wno-UNUSEDPARAM",
                             "--x-assign", "unique", "--x-initial", "unique",
                             "--no-public-flat-rw"],
                 always=False)
    results = runner.test(hdl_toplevel="tb_dma", test_module="test_dma", build_dir=build,
                          test_dir=build, seed=seed(),
                          testcase=os.environ.get("BNV_TESTCASE") or None,
                          plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed()}"],
                          extra_env={"PYTHONPATH": str(here)})
    tests, failed = get_results(results)
    print(f"test_dma: {tests} tests, {failed} failed")
    expected = 1 if os.environ.get("BNV_TESTCASE") else 17
    assert tests >= expected and failed == 0
