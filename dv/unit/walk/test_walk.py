"""PRP and SGL walker testbench."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnv_types import (CTRL, HOST_RD_BEAT, HOST_RD_REQ, SEG, ST_DATA_SGL_LEN,  # noqa: E402
                       ST_DATA_XFER_ERROR, ST_INVALID_PRP_OFFSET, ST_INVALID_SGL_DESC,
                       ST_SGL_TYPE, ST_SUCCESS, WALK_CTX, XFER_ERR, XFER_REQ)
from streams import Sink, Source  # noqa: E402
from walk_model import (PAGE, SGL_BUCKET, SGL_DATA, SGL_LAST, SGL_SEGMENT, Command,  # noqa: E402
                        HostMemory, expect_unit)

CLOCK_NS = 2
NUM_SLOTS = 128
MASK64 = (1 << 64) - 1


class HostModel:
    """Answers list reads in order after a random latency, one beat per cycle at most."""

    def __init__(self, dut, rng, mem, busy):
        self.dut, self.rng, self.mem = dut, rng, mem
        self.requests = Sink(dut.clk, dut.o_list_rd_valid, dut.i_list_rd_ready, dut.o_list_rd, rng,
                             busy, dut.rst_n)
        self.beats = Source(dut.clk, dut.i_list_beat_valid, dut.o_list_beat_ready, dut.i_list_beat,
                            rng, busy)
        self.pending = []
        self.reads = 0
        self.latency = (4, 60)
        # Each read arrives after its own latency, so returns from the host come in
        # any order. Reads are delivered in request order, as the DMA's reorder buffer
        # delivers them, once every earlier read has arrived.
        self.out_of_order = 0
        self.max_outstanding = 0

    def start(self):
        cocotb.start_soon(self.requests.run())
        cocotb.start_soon(self.beats.run())
        cocotb.start_soon(self.serve())

    async def serve(self):
        cycle = 0
        ready_at = 0
        while True:
            await RisingEdge(self.dut.clk)
            cycle += 1
            while self.requests.items:
                req = HOST_RD_REQ.unpack(self.requests.items.popleft())
                addr, length = req["addr"], req["len"]
                assert 0 < length <= 512, f"list read of {length} bytes"
                assert (addr % PAGE) + length <= PAGE, f"list read {addr:#x}+{length} crosses a page"
                arrival = cycle + self.rng.randint(*self.latency)
                if self.pending and arrival < self.pending[-1][3]:
                    self.out_of_order += 1
                ready_at = max(ready_at, arrival)
                self.pending.append((ready_at, addr, length, arrival))
                self.reads += 1
                self.max_outstanding = max(self.max_outstanding, len(self.pending))
            while self.pending and self.pending[0][0] <= cycle:
                _, addr, length, _ = self.pending.pop(0)
                err = int(self.mem.range_bad(addr, length))
                first = addr & ~31
                last = (addr + length - 1) & ~31
                for beat_addr in range(first, last + 32, 32):
                    data = int.from_bytes(self.mem.read_bytes(beat_addr, 32), "little")
                    self.beats.send(HOST_RD_BEAT.pack(data=data, last=int(beat_addr == last), err=err))


class WalkerTb:
    def __init__(self, dut, seed, busy=0.3, sgl_enabled=True):
        self.dut = dut
        # A seed offset from the environment gives other fixed streams for soak runs
        self.rng = random.Random(seed + 1000 * int(os.environ.get("BNV_SEED_OFFSET", "0")))
        self.mem = HostMemory()
        self.sgl_enabled = sgl_enabled
        self.used_pages = set()
        self.ctx = Source(dut.clk, dut.i_ctx_valid, dut.o_ctx_ready, dut.i_ctx, self.rng, busy)
        self.xfer = Source(dut.clk, dut.i_xfer_valid, dut.o_xfer_ready, dut.i_xfer, self.rng, busy)
        self.segs = Sink(dut.clk, dut.o_seg_valid, dut.i_seg_ready, dut.o_seg, self.rng, busy,
                         dut.rst_n)
        self.xerrs = Sink(dut.clk, dut.o_xerr_valid, dut.i_xerr_ready, dut.o_xerr, self.rng, busy,
                          dut.rst_n)
        self.host = HostModel(dut, self.rng, self.mem, busy)
        self.free_slots = list(range(NUM_SLOTS))
        self.slot_event = Event()
        self.expected = {}
        self.units_checked = 0
        self.errors_checked = 0
        self.segments_checked = 0
        self.failures = []
        self.monitor_off = False

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        self.dut.rst_n.value = 0
        self.dut.i_ctrl.value = 0
        for stream in (self.ctx, self.xfer, self.segs, self.xerrs):
            cocotb.start_soon(stream.run())
        self.host.start()
        await ClockCycles(self.dut.clk, 5)
        self.dut.rst_n.value = 1
        self.dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)
        cocotb.start_soon(self.monitor())
        await ClockCycles(self.dut.clk, 2)

    # Host memory layout helpers

    def new_page(self):
        while True:
            page = self.rng.randrange(1, 1 << 36) << 12
            if page not in self.used_pages:
                self.used_pages.add(page)
                return page

    def build_prp(self, total, offset, list_offset=None, bad_entry=None):
        pages = (offset + total + PAGE - 1) // PAGE
        data_pages = [self.new_page() for _ in range(pages)]
        prp1 = data_pages[0] + offset
        if pages == 1:
            return prp1, self.rng.getrandbits(64), []
        if pages == 2:
            return prp1, data_pages[1], []
        if list_offset is None:
            list_offset = 8 * self.rng.randrange(512)
        cur = self.new_page() + list_offset
        prp2 = cur
        slots_left = (PAGE - list_offset) // 8
        remaining = pages - 1
        pointers, entries = [], []
        for page in data_pages[1:]:
            if slots_left == 1 and remaining > 1:
                nxt = self.new_page()
                self.mem.write_qword(cur, nxt)
                pointers.append(cur)
                cur, slots_left = nxt, PAGE // 8
            self.mem.write_qword(cur, page)
            entries.append(cur)
            cur += 8
            slots_left -= 1
            remaining -= 1
        return prp1, prp2, (entries, pointers)

    def write_desc(self, addr, kind, length, target):
        self.mem.write_qword(addr, target)
        self.mem.write_qword(addr + 8, (length & 0xFFFFFFFF) | (kind << 60))

    def build_sgl(self, total, c2h, max_list=4, short=0, odd=True, buckets=True):
        """Data blocks (and bit buckets on reads) covering total - short bytes."""
        left = total - min(short, total - 1)
        blocks = []
        while left > 0:
            length = min(left, self.rng.choice([1, 3, 17, 511, 513, 1000, 2049, 4095, 5000])
                         if odd else self.rng.choice([512, 1024, 4096]))
            kind = SGL_BUCKET if (buckets and c2h and self.rng.random() < 0.2) else SGL_DATA
            addr = self.rng.getrandbits(48) if odd else self.new_page()
            blocks.append((kind, length, addr))
            left -= length
        if len(blocks) == 1 and self.rng.random() < 0.5:
            kind, length, addr = blocks[0]
            return addr, (length | (kind << 60)), 0
        lists = []
        while blocks:
            take = self.rng.randint(1, max_list)
            lists.append(blocks[:take])
            blocks = blocks[take:]
        addrs = [self.new_page() + 16 * self.rng.randrange(200) for _ in lists]
        for index, descs in enumerate(lists):
            addr = addrs[index]
            for kind, length, target in descs:
                self.write_desc(addr, kind, length, target)
                addr += 16
            if index + 1 < len(lists):
                nxt = lists[index + 1]
                kind = SGL_LAST if index + 2 == len(lists) else SGL_SEGMENT
                self.write_desc(addr, kind, 16 * (len(nxt) + (0 if kind == SGL_LAST else 1)),
                                addrs[index + 1])
        first = lists[0]
        kind = SGL_LAST if len(lists) == 1 else SGL_SEGMENT
        length = 16 * (len(first) + (0 if kind == SGL_LAST else 1))
        return addrs[0], length | (kind << 60), len(lists)

    # Command flow

    async def alloc_slot(self):
        while not self.free_slots:
            self.slot_event.clear()
            await self.slot_event.wait()
        return self.free_slots.pop(self.rng.randrange(len(self.free_slots)))

    def release_slot(self, slot):
        self.free_slots.append(slot)
        self.slot_event.set()

    async def run_command(self, cmd, slba=0, pipelined=True, sent=None):
        if sent is None:
            sent = Event()
            self.ctx.send(WALK_CTX.pack(**cmd.ctx()), sent)
        await sent.wait()
        prev_pages = set()
        waits = []
        for first_block, nblocks in cmd.units(slba):
            status, segments, pages = expect_unit(cmd, self.mem, first_block, nblocks, prev_pages,
                                                  self.sgl_enabled)
            slot = await self.alloc_slot()
            done = Event()
            self.expected[slot] = dict(cmd=cmd, status=status, segments=segments, got=[],
                                       done=done, first_block=first_block)
            self.xfer.send(XFER_REQ.pack(tag=cmd.tag, slot=slot, c2h=int(cmd.c2h),
                                         first_block=first_block, nblocks=nblocks))
            waits.append(done)
            prev_pages = pages
            if status != ST_SUCCESS:
                await done.wait()
                break
            if not pipelined:
                await done.wait()
        for done in waits:
            await done.wait()

    def flush(self):
        """Drop all partner state, as when every partner is reset with the walker."""
        for source in (self.ctx, self.xfer, self.host.beats):
            source.flush()
        self.host.pending.clear()
        self.host.requests.items.clear()
        self.segs.items.clear()
        self.xerrs.items.clear()
        self.expected = {}
        self.free_slots = list(range(NUM_SLOTS))

    def fail(self, message):
        self.dut._log.error(message)
        self.failures.append(message)

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.monitor_off:
                self.segs.items.clear()
                self.xerrs.items.clear()
                continue
            while self.segs.items:
                seg = SEG.unpack(self.segs.items.popleft())
                unit = self.expected.get(seg["slot"])
                if unit is None:
                    self.fail(f"segment for idle slot {seg['slot']}: {seg}")
                    continue
                unit["got"].append(seg)
                if seg["last"]:
                    self.check_unit(seg["slot"], unit, None)
            while self.xerrs.items:
                err = XFER_ERR.unpack(self.xerrs.items.popleft())
                unit = self.expected.get(err["slot"])
                if unit is None:
                    self.fail(f"error for idle slot {err['slot']}")
                    continue
                self.check_unit(err["slot"], unit, err)

    def check_unit(self, slot, unit, err):
        cmd = unit["cmd"]
        where = f"tag {cmd.tag} slot {slot} block {unit['first_block']}"
        if err is not None:
            if unit["got"]:
                self.fail(f"{where}: error after {len(unit['got'])} segments")
            if err["tag"] != cmd.tag or err["status"] != unit["status"]:
                self.fail(f"{where}: error status {err['status']:#x}, expected {unit['status']:#x}")
            self.errors_checked += 1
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
        del self.expected[slot]
        self.release_slot(slot)
        unit["done"].set()

    async def run_all(self, commands, limit_cycles=400000, tasks=None):
        """Run (command, slba, pipelined) tuples concurrently."""
        tasks = list(tasks or [])
        tasks += [cocotb.start_soon(self.run_command(c, s, p)) for c, s, p in commands]
        for cycle in range(limit_cycles):
            await RisingEdge(self.dut.clk)
            if all(t.done() for t in tasks):
                break
            if cycle % 20000 == 19999:
                self.dut._log.info("  %d units checked so far", self.units_checked)
        else:
            self.fail("walker stopped answering")
        for task in tasks:
            if task.done():
                task.result()
        await ClockCycles(self.dut.clk, 20)
        if int(self.dut.o_idle.value) != 1:
            self.fail("walker not idle after traffic")
        self.dut._log.info("%d units (%d segments, %d errors), %d list reads", self.units_checked,
                           self.segments_checked, self.errors_checked, self.host.reads)
        assert not self.failures, f"{len(self.failures)} mismatches, first: {self.failures[0]}"

    # Command builders

    def command(self, tag=None, nlb=None, lbads4k=None, host_meta=None, ext_lba=None, c2h=None,
                sgl=False, offset=None, list_offset=None, **sgl_args):
        rng = self.rng
        lbads4k = rng.random() < 0.3 if lbads4k is None else lbads4k
        host_meta = rng.random() < 0.4 if host_meta is None else host_meta
        ext_lba = rng.random() < 0.5 if ext_lba is None else ext_lba
        c2h = rng.random() < 0.5 if c2h is None else c2h
        if nlb is None:
            nlb = rng.randint(0, 3) if lbads4k else rng.randint(0, 40)
        tag = rng.randrange(4096) if tag is None else tag
        cmd = Command(tag, 1 if sgl else 0, 0, 0, rng.getrandbits(48) & ~3, lbads4k, host_meta,
                      ext_lba, nlb, c2h)
        if sgl:
            cmd.dptr1, cmd.dptr2, _ = self.build_sgl(cmd.total, c2h, **sgl_args)
        else:
            if offset is None:
                offset = 4 * rng.randrange(1024) if rng.random() < 0.7 else 0
            cmd.dptr1, cmd.dptr2, cmd.layout = self.build_prp(cmd.total, offset, list_offset)
        return cmd


def unique_tags(rng, count):
    return rng.sample(range(4096), count)


async def send_units_after_context(tb, cmd, slots):
    """Queue a command's units once its context is taken, as the scheduler does."""
    sent = Event()
    tb.ctx.send(WALK_CTX.pack(**cmd.ctx()), sent)
    await sent.wait()
    for first_block, nblocks in cmd.units():
        tb.xfer.send(XFER_REQ.pack(tag=cmd.tag, slot=slots.randrange(NUM_SLOTS), c2h=int(cmd.c2h),
                                   first_block=first_block, nblocks=nblocks))


async def make_tb(dut, seed, busy=0.3):
    tb = WalkerTb(dut, seed, busy, sgl_enabled=os.environ.get("BNV_SGL_EN", "1") == "1")
    await tb.start()
    return tb


@cocotb.test()
async def prp1_only(dut):
    """Transfers that fit in the page of PRP1."""
    tb = await make_tb(dut, 101)
    cmds = []
    for tag in unique_tags(tb.rng, 20):
        cmd = tb.command(tag=tag, lbads4k=False, host_meta=False, nlb=tb.rng.randint(0, 3),
                         offset=4 * tb.rng.randrange(256))
        cmds.append((cmd, tb.rng.randrange(8), True))
    dut._log.info("running %d single-page commands", len(cmds))
    await tb.run_all(cmds)


@cocotb.test()
async def prp1_prp2(dut):
    """Transfers spanning exactly two pages, PRP2 as the second page."""
    tb = await make_tb(dut, 102)
    cmds = []
    for tag in unique_tags(tb.rng, 20):
        lbads4k = tb.rng.random() < 0.5
        nlb = (0 if lbads4k else 7) if tb.rng.random() < 0.5 else (1 if lbads4k else 15)
        offset = 4 * tb.rng.randrange(1, 1024) if nlb in (0, 7) else 0
        cmd = tb.command(tag=tag, lbads4k=lbads4k, host_meta=False, nlb=nlb, offset=offset)
        cmds.append((cmd, 0, True))
    dut._log.info("running %d two-page commands", len(cmds))
    await tb.run_all(cmds)


@cocotb.test()
async def prp_list_chain(dut):
    """PRP lists that chain across list pages."""
    tb = await make_tb(dut, 103)
    cmds = []
    tags = unique_tags(tb.rng, 13)
    for tag in tags[:12]:
        lbads4k = tb.rng.random() < 0.5
        nlb = tb.rng.randint(8, 20) if lbads4k else tb.rng.randint(60, 160)
        list_offset = PAGE - 8 * tb.rng.randint(1, 6)
        cmd = tb.command(tag=tag, lbads4k=lbads4k, nlb=nlb, list_offset=list_offset)
        cmds.append((cmd, tb.rng.randrange(8), True))
    # One long transfer with several full list pages
    big = tb.command(tag=tags[12], lbads4k=True, host_meta=False, nlb=1100, offset=0,
                     list_offset=PAGE - 16)
    cmds.append((big, 0, True))
    dut._log.info("running %d chained-list commands", len(cmds))
    await tb.run_all(cmds)


@cocotb.test()
async def prp_list_page_cross_offset(dut):
    """A PRP list crossing a page with a nonzero PRP1 offset."""
    tb = await make_tb(dut, 104)
    cmds = []
    for tag in unique_tags(tb.rng, 16):
        lbads4k = tb.rng.random() < 0.5
        nlb = tb.rng.randint(3, 8) if lbads4k else tb.rng.randint(24, 64)
        cmd = tb.command(tag=tag, lbads4k=lbads4k, nlb=nlb, offset=4 * tb.rng.randrange(1, 1024),
                         list_offset=PAGE - 8 * tb.rng.randint(1, 3))
        cmds.append((cmd, tb.rng.randrange(8), True))
    await tb.run_all(cmds)


@cocotb.test()
async def metadata_layouts(dut):
    """Extended LBAs and separate metadata, with PRP and SGL."""
    tb = await make_tb(dut, 105)
    cmds = []
    for index, tag in enumerate(unique_tags(tb.rng, 32)):
        cmd = tb.command(tag=tag, host_meta=True, ext_lba=index % 2 == 0 and index < 24,
                         sgl=index % 3 == 0)
        if index >= 24:
            # Separate metadata that runs across a 4 GiB boundary
            cmd.mptr = ((tb.rng.getrandbits(16) + 1) << 32) - 8 * tb.rng.randint(1, 24)
        cmds.append((cmd, tb.rng.randrange(8), True))
    await tb.run_all(cmds)


@cocotb.test()
async def many_interleaved(dut):
    """Many random PRP and SGL commands walked at once."""
    tb = await make_tb(dut, 106, busy=0.4)
    cmds = []
    for tag in unique_tags(tb.rng, 60):
        cmd = tb.command(tag=tag, sgl=tb.rng.random() < 0.3)
        cmds.append((cmd, tb.rng.randrange(8), True))
    await tb.run_all(cmds)


@cocotb.test()
async def invalid_offsets(dut):
    """PRP offset errors: PRP1, PRP2 page, list pointer, list entry, chain pointer."""
    tb = await make_tb(dut, 107)
    rng = tb.rng
    cmds = []
    tags = iter(unique_tags(rng, 40))
    for _ in range(4):
        cmd = tb.command(tag=next(tags), lbads4k=False, host_meta=False, nlb=3, offset=0)
        cmd.dptr1 += rng.choice([1, 2, 3])
        cmds.append((cmd, 0, True))
        cmd = tb.command(tag=next(tags), lbads4k=True, host_meta=False, nlb=1, offset=0)
        cmd.dptr2 += 8 * rng.randrange(1, 512)
        cmds.append((cmd, 0, True))
        cmd = tb.command(tag=next(tags), lbads4k=True, host_meta=False, nlb=5, offset=0)
        cmd.dptr2 += rng.choice([1, 4, 6])
        cmds.append((cmd, 0, True))
        cmd = tb.command(tag=next(tags), lbads4k=True, host_meta=False, nlb=6, offset=0)
        entries, _ = cmd.layout
        victim = rng.choice(entries)
        tb.mem.write_qword(victim, tb.mem.read_qword(victim) + rng.randrange(1, PAGE))
        cmds.append((cmd, 0, True))
        cmd = tb.command(tag=next(tags), lbads4k=True, host_meta=False, nlb=8, offset=0,
                         list_offset=PAGE - 16)
        _, pointers = cmd.layout
        tb.mem.write_qword(pointers[0], tb.mem.read_qword(pointers[0]) + rng.randrange(1, PAGE))
        cmds.append((cmd, 0, True))
    await tb.run_all(cmds)
    assert tb.errors_checked >= 16, "offset errors were not exercised"


@cocotb.test()
async def list_read_error(dut):
    """List reads that fail answer Data Transfer Error."""
    tb = await make_tb(dut, 108)
    rng = tb.rng
    cmds = []
    for index, tag in enumerate(unique_tags(rng, 16)):
        if index % 2 == 0:
            cmd = tb.command(tag=tag, lbads4k=True, host_meta=False, nlb=rng.randint(4, 9), offset=0,
                             list_offset=PAGE - 8 * rng.randint(1, 4))
            entries, pointers = cmd.layout
            tb.mem.bad.add(rng.choice(entries + pointers))
        else:
            cmd = tb.command(tag=tag, lbads4k=False, host_meta=False, nlb=rng.randint(8, 40),
                             sgl=True, odd=True)
            desc_pages = [q for q in tb.mem.qwords if (q >> 12) in {p >> 12 for p in tb.used_pages}]
            if desc_pages:
                tb.mem.bad.add(rng.choice(sorted(desc_pages)))
        cmds.append((cmd, 0, True))
    await tb.run_all(cmds)
    assert tb.errors_checked >= 4, "read errors were not exercised"


@cocotb.test()
async def sgl_odd_blocks(dut):
    """SGL data blocks of odd lengths and addresses."""
    tb = await make_tb(dut, 109)
    cmds = []
    for tag in unique_tags(tb.rng, 20):
        cmd = tb.command(tag=tag, sgl=True, c2h=False, host_meta=False, max_list=6)
        cmds.append((cmd, tb.rng.randrange(8), True))
    await tb.run_all(cmds)


@cocotb.test()
async def sgl_bit_buckets(dut):
    """Bit buckets on reads are skipped, on writes they are invalid."""
    tb = await make_tb(dut, 110)
    cmds = []
    for index, tag in enumerate(unique_tags(tb.rng, 20)):
        cmd = tb.command(tag=tag, sgl=True, c2h=True, host_meta=False)
        if index % 4 == 3:
            cmd.c2h = False
        cmds.append((cmd, tb.rng.randrange(8), True))
    await tb.run_all(cmds)


@cocotb.test()
async def sgl_segment_chains(dut):
    """Long SGL segment chains with one descriptor per list."""
    tb = await make_tb(dut, 111)
    cmds = []
    for tag in unique_tags(tb.rng, 12):
        cmd = tb.command(tag=tag, sgl=True, max_list=1, lbads4k=False, nlb=tb.rng.randint(8, 31))
        cmds.append((cmd, tb.rng.randrange(8), True))
    await tb.run_all(cmds)


@cocotb.test()
async def sgl_errors(dut):
    """SGL shorter than the transfer, unknown types and bad segment descriptors."""
    tb = await make_tb(dut, 112)
    rng = tb.rng
    cmds = []
    tags = iter(unique_tags(rng, 40))
    for _ in range(6):
        cmd = tb.command(tag=next(tags), sgl=True, short=rng.randint(1, 700), host_meta=False)
        cmds.append((cmd, 0, True))
        cmd = tb.command(tag=next(tags), sgl=True, host_meta=False, nlb=3, lbads4k=False)
        cmd.dptr2 = (cmd.dptr2 & ((1 << 60) - 1)) | (rng.choice([4, 5, 0xE, 0xF]) << 60)
        cmds.append((cmd, 0, True))
        cmd = tb.command(tag=next(tags), sgl=True, host_meta=False, nlb=3, lbads4k=False)
        cmd.dptr1 = rng.getrandbits(48) << 4
        cmd.dptr2 = (rng.choice([0, 8, 24]) | (SGL_SEGMENT << 60))
        cmds.append((cmd, 0, True))
        # Segment list at an address that is not a multiple of 16
        cmd = tb.command(tag=next(tags), sgl=True, host_meta=False, nlb=3, lbads4k=False)
        cmd.dptr1 = (rng.getrandbits(48) << 4) | 8
        cmd.dptr2 = 32 | (SGL_LAST << 60)
        cmds.append((cmd, 0, True))
        # Segment descriptor inside the Last Segment list
        cmd = tb.command(tag=next(tags), sgl=True, host_meta=False, nlb=3, lbads4k=False)
        last_list = tb.new_page()
        tb.write_desc(last_list, SGL_DATA, 1000, rng.getrandbits(48))
        tb.write_desc(last_list + 16, SGL_SEGMENT, 32, tb.new_page())
        cmd.dptr1, cmd.dptr2 = last_list, 32 | (SGL_LAST << 60)
        cmds.append((cmd, 0, True))
    await tb.run_all(cmds)
    assert tb.errors_checked >= 30, "SGL errors were not exercised"


@cocotb.test()
async def dsm_range_list(dut):
    """Dataset Management range lists placed at slot byte 0."""
    tb = await make_tb(dut, 113)
    rng = tb.rng
    cmds = []
    for index, tag in enumerate(unique_tags(rng, 16)):
        nr = rng.randrange(256)
        cmd = Command(tag, 1 if index % 2 else 0, 0, 0, 0, False, False, False, 0, False, True, nr)
        if cmd.psdt:
            cmd.dptr1, cmd.dptr2, _ = tb.build_sgl(cmd.total, False)
        else:
            cmd.dptr1, cmd.dptr2, cmd.layout = tb.build_prp(cmd.total, 4 * rng.randrange(1024))
        cmds.append((cmd, 0, True))
    await tb.run_all(cmds)


@cocotb.test()
async def stop_under_traffic(dut):
    """A controller stop drops walk state, drains list reads and reaches idle."""
    tb = await make_tb(dut, 114)
    rng = tb.rng
    tb.host.latency = (40, 200)
    tb.monitor_off = True
    for tag in unique_tags(rng, 16):
        cmd = tb.command(tag=tag, sgl=rng.random() < 0.3, lbads4k=True, nlb=rng.randint(4, 12))
        cocotb.start_soon(send_units_after_context(tb, cmd, rng))
    # Raise stop in mid-traffic, at the first cycle after 100 with a list read outstanding
    await ClockCycles(dut.clk, 100)
    for _ in range(2000):
        if tb.host.pending or tb.host.beats.queue or tb.host.beats.current:
            break
        await RisingEdge(dut.clk)
    assert tb.host.pending or tb.host.beats.queue or tb.host.beats.current, \
        "no list read outstanding when stop is raised"
    tb.expected = {}
    dut._log.info("stop raised with list reads outstanding")
    dut.i_ctrl.value = CTRL.pack(stop=1)
    for cycle in range(5000):
        await RisingEdge(dut.clk)
        if not tb.xfer.queue and not tb.ctx.queue and int(dut.o_idle.value):
            break
    else:
        raise AssertionError("walker never idle under stop")
    while tb.host.pending or tb.host.beats.queue or tb.host.beats.current:
        await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 4)
    assert int(dut.o_idle.value) == 1, "idle dropped while draining"
    dut._log.info("idle after %d cycles, pulsing clear", cycle)
    dut.i_ctrl.value = CTRL.pack(stop=1, clear=1)
    await RisingEdge(dut.clk)
    dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)
    tb.segs.items.clear()
    tb.xerrs.items.clear()
    tb.free_slots = list(range(NUM_SLOTS))
    tb.monitor_off = False
    cmds = [(tb.command(tag=tag), 0, True) for tag in unique_tags(rng, 16)]
    dut._log.info("traffic after clear")
    await tb.run_all(cmds)


@cocotb.test()
async def psdt_ignored_without_sgl(dut):
    """Without SGL support a command is always walked as PRPs, whatever its PSDT."""
    if os.environ.get("BNV_SGL_EN", "1") == "1":
        dut._log.info("SGL support is built in, nothing to check")
        return
    tb = await make_tb(dut, 117)
    cmds = []
    for tag in unique_tags(tb.rng, 12):
        cmd = tb.command(tag=tag)
        cmd.psdt = tb.rng.choice([1, 2, 3])
        cmds.append((cmd, 0, True))
    await tb.run_all(cmds)


@cocotb.test()
async def context_and_unit_same_cycle(dut):
    """A unit request taken in the same cycle as its command's context sees that context."""
    tb = await make_tb(dut, 118, busy=0.0)
    rng = tb.rng
    for round_index in range(8):
        tag = rng.randrange(4096)
        old = tb.command(tag=tag)
        await tb.run_all([(old, 0, True)])
        cmd = tb.command(tag=tag, lbads4k=False, nlb=rng.randint(0, 7), sgl=round_index % 2 == 1)
        first_block, nblocks = cmd.units()[0]
        status, segments, _ = expect_unit(cmd, tb.mem, first_block, nblocks, set())
        slot = await tb.alloc_slot()
        done = Event()
        tb.expected[slot] = dict(cmd=cmd, status=status, segments=segments, got=[], done=done,
                                 first_block=first_block)
        await RisingEdge(dut.clk)
        ctx_sent, xfer_sent = Event(), Event()
        tb.ctx.preload(WALK_CTX.pack(**cmd.ctx()), ctx_sent)
        tb.xfer.preload(XFER_REQ.pack(tag=tag, slot=slot, c2h=int(cmd.c2h), first_block=first_block,
                                      nblocks=nblocks), xfer_sent)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert ctx_sent.is_set() and xfer_sent.is_set(), "context and unit not taken together"
        await with_timeout(done.wait(), 20000, "ns")
    dut._log.info("%d units checked against a context written in their own cycle",
                  tb.units_checked)
    assert not tb.failures, tb.failures[0]


@cocotb.test()
async def sgl_data_block_no_stall(dut):
    """SGL units inside one data block do not hold back the list reads of other commands."""
    tb = await make_tb(dut, 119, busy=0.0)
    tb.host.latency = (400, 400)
    tags = unique_tags(tb.rng, 3)
    first = tb.command(tag=tags[0], lbads4k=True, host_meta=False, nlb=5, offset=0)
    inline = tb.command(tag=tags[1], lbads4k=True, host_meta=False, nlb=5, c2h=True)
    addr = tb.new_page()
    inline.psdt, inline.dptr1, inline.dptr2 = 1, addr, inline.total | (SGL_DATA << 60)
    last = tb.command(tag=tags[2], lbads4k=True, host_meta=False, nlb=5, offset=0)
    cmds = (first, inline, last)
    for cmd in cmds:
        sent = Event()
        tb.ctx.send(WALK_CTX.pack(**cmd.ctx()), sent)
    await sent.wait()
    start = cocotb.utils.get_sim_time("ns")
    waits = []
    # Interleave the units so that every SGL unit sits between two list reads
    for first_block in range(6):
        for cmd in cmds:
            status, segments, _ = expect_unit(cmd, tb.mem, first_block, 1, set())
            slot = await tb.alloc_slot()
            done = Event()
            tb.expected[slot] = dict(cmd=cmd, status=status, segments=segments, got=[], done=done,
                                     first_block=first_block)
            tb.xfer.send(XFER_REQ.pack(tag=cmd.tag, slot=slot, c2h=int(cmd.c2h),
                                       first_block=first_block, nblocks=1))
            waits.append(done)
    for done in waits:
        await with_timeout(done.wait(), 100000, "ns")
    cycles = (cocotb.utils.get_sim_time("ns") - start) / CLOCK_NS
    dut._log.info("18 units with list reads around SGL units in %d cycles", cycles)
    assert not tb.failures, tb.failures[0]
    assert cycles < 1200, "SGL units held back the list reads behind them"


@cocotb.test()
async def list_read_overlap(dut):
    """List reads of queued units overlap, so a PRP-list command streams at 400-cycle latency."""
    tb = await make_tb(dut, 116, busy=0.0)
    tb.host.latency = (400, 400)
    units = 64
    cmd = tb.command(tag=77, lbads4k=True, host_meta=False, nlb=units - 1, offset=0,
                     list_offset=PAGE - 8 * 100)
    start = cocotb.utils.get_sim_time("ns")
    await tb.run_all([(cmd, 0, True)])
    cycles = (cocotb.utils.get_sim_time("ns") - start) / CLOCK_NS
    per_unit = cycles / units
    dut._log.info("%d units of 4 KiB in %d cycles, %.1f cycles per unit (%.0f bytes per cycle)",
                  units, cycles, per_unit, 4096 / per_unit)
    # A unit moves 128 beats on the host side, so the walker must stay well ahead of that
    assert per_unit < 128, "list reads do not overlap"


@cocotb.test()
async def reset_under_traffic(dut):
    """A reset in mid-traffic, no transfer during it, and a context in the first cycle after."""
    tb = await make_tb(dut, 115)
    rng = tb.rng
    tb.monitor_off = True
    for tag in unique_tags(rng, 12):
        cmd = tb.command(tag=tag, sgl=rng.random() < 0.3, lbads4k=True, nlb=rng.randint(4, 12))
        cocotb.start_soon(send_units_after_context(tb, cmd, rng))
    await ClockCycles(dut.clk, 120)
    dut._log.info("reset asserted in mid-traffic")
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    tb.flush()
    for cycle in range(8):
        await RisingEdge(dut.clk)
        for name in ("o_ctx_ready", "o_xfer_ready", "o_list_beat_ready", "o_seg_valid",
                     "o_xerr_valid", "o_list_rd_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset cycle {cycle}"
        tb.host.requests.items.clear()
    assert int(dut.o_idle.value) == 1, "not idle after reset"
    first = tb.command(tag=rng.randrange(4096), lbads4k=False, nlb=20)
    sent = Event()
    dut.rst_n.value = 1
    tb.ctx.preload(WALK_CTX.pack(**first.ctx()), sent)
    tb.monitor_off = False
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    assert sent.is_set(), "context not taken in the first cycle after reset"
    dut._log.info("context taken in the first cycle after reset")
    task = cocotb.start_soon(tb.run_command(first, 0, True, sent))
    cmds = [(tb.command(tag=tag), 0, True) for tag in unique_tags(rng, 16) if tag != first.tag]
    await tb.run_all(cmds, tasks=[task])


def write_sgl_lists(tb, lists, list_addrs):
    """Write descriptor lists chained by Segment and Last Segment descriptors.

    Each list is a sequence of (kind, length, address). Returns DPTR as (dptr1, dptr2).
    """
    for index, descs in enumerate(lists):
        addr = list_addrs[index]
        for kind, length, target in descs:
            tb.write_desc(addr, kind, length, target)
            addr += 16
        if index + 1 < len(lists):
            kind = SGL_LAST if index + 2 == len(lists) else SGL_SEGMENT
            count = len(lists[index + 1]) + (0 if kind == SGL_LAST else 1)
            tb.write_desc(addr, kind, 16 * count, list_addrs[index + 1])
    kind = SGL_LAST if len(lists) == 1 else SGL_SEGMENT
    count = len(lists[0]) + (0 if kind == SGL_LAST else 1)
    return list_addrs[0], (16 * count) | (kind << 60)


def sgl_command(tb, tag, lengths, per_list, c2h=False, lbads4k=False, nlb=None):
    """SGL command of data blocks with the given lengths, per_list descriptors to a list."""
    total = sum(lengths)
    block = 4096 if lbads4k else 512
    nlb = total // block - 1 if nlb is None else nlb
    cmd = Command(tag, 1, 0, 0, 0, lbads4k, False, False, nlb, c2h)
    blocks = [(SGL_DATA, length, tb.rng.getrandbits(48)) for length in lengths]
    lists = [blocks[i:i + per_list] for i in range(0, len(blocks), per_list)]
    addrs = [tb.new_page() + 16 * tb.rng.randrange(256 - per_list - 1) for _ in lists]
    cmd.dptr1, cmd.dptr2 = write_sgl_lists(tb, lists, addrs)
    return cmd


@cocotb.test()
async def many_commands_random_return(dut):
    """Chained PRP lists and SGL segments of many commands in flight, host returns in any order."""
    tb = await make_tb(dut, 120, busy=0.2)
    rng = tb.rng
    tb.host.latency = (20, 900)
    cmds = []
    for index, tag in enumerate(unique_tags(rng, 48)):
        if index % 3 == 0:
            cmd = tb.command(tag=tag, lbads4k=True, host_meta=rng.random() < 0.3,
                             nlb=rng.randint(6, 40), list_offset=PAGE - 8 * rng.randint(1, 6))
        elif index % 3 == 1:
            cmd = tb.command(tag=tag, lbads4k=False, host_meta=False, nlb=rng.randint(40, 200),
                             list_offset=PAGE - 8 * rng.randint(1, 12))
        else:
            cmd = tb.command(tag=tag, sgl=True, lbads4k=rng.random() < 0.5, host_meta=False,
                             nlb=rng.randint(8, 60), max_list=rng.choice([2, 6, 40]),
                             odd=rng.random() < 0.5)
        cmds.append((cmd, rng.randrange(8), True))
    dut._log.info("running %d commands at once with host latency %d to %d cycles", len(cmds),
                  *tb.host.latency)
    await tb.run_all(cmds)
    dut._log.info("%d reads returned ahead of an earlier read, at most %d outstanding",
                  tb.host.out_of_order, tb.host.max_outstanding)
    assert tb.host.out_of_order > 50, "host returns were not reordered"
    assert tb.host.max_outstanding >= 8, "list reads of different commands did not overlap"


@cocotb.test()
async def list_read_rate(dut):
    """Outstanding list reads and segment rate of PRP and SGL commands at 400-cycle host reads."""
    tb = await make_tb(dut, 121, busy=0.0)
    rng = tb.rng
    tb.host.latency = (400, 400)
    units_per_cmd = 32
    cmds = []
    tags = unique_tags(rng, 16)
    for index, tag in enumerate(tags):
        if index % 2 == 0:
            # 128 KiB with a PRP list that chains part way through
            cmd = tb.command(tag=tag, lbads4k=True, host_meta=False, nlb=units_per_cmd - 1,
                             offset=0, list_offset=PAGE - 8 * rng.randint(2, 30))
        else:
            # 128 KiB of 4 KiB data blocks in segment lists of eight
            cmd = sgl_command(tb, tag, [PAGE] * units_per_cmd, 8, c2h=index % 4 == 1,
                              lbads4k=True)
        cmds.append(cmd)
    for cmd in cmds:
        sent = Event()
        tb.ctx.send(WALK_CTX.pack(**cmd.ctx()), sent)
    await sent.wait()
    start = cocotb.utils.get_sim_time("ns")
    waits = []
    # Interleave units of all commands, as the scheduler issues them
    for block in range(units_per_cmd):
        for cmd in cmds:
            status, segments, _ = expect_unit(cmd, tb.mem, block, 1, set())
            slot = await tb.alloc_slot()
            done = Event()
            tb.expected[slot] = dict(cmd=cmd, status=status, segments=segments, got=[], done=done,
                                     first_block=block)
            tb.xfer.send(XFER_REQ.pack(tag=cmd.tag, slot=slot, c2h=int(cmd.c2h),
                                       first_block=block, nblocks=1))
            waits.append(done)
    for done in waits:
        await with_timeout(done.wait(), 2000000, "ns")
    cycles = (cocotb.utils.get_sim_time("ns") - start) / CLOCK_NS
    units = len(waits)
    per_unit = cycles / units
    dut._log.info("%d units of 4 KiB (%d segments) in %d cycles: %.1f cycles per unit, "
                  "%.0f bytes per cycle, %d list reads, at most %d outstanding", units,
                  tb.segments_checked, cycles, per_unit, 4096 / per_unit, tb.host.reads,
                  tb.host.max_outstanding)
    assert not tb.failures, tb.failures[0]
    assert tb.units_checked == units and tb.errors_checked == 0
    # A 4 KiB unit holds the host data path for 128 beats. Half of that per unit
    # keeps the walker out of the way of a 256-bit bus even with 400-cycle reads.
    assert per_unit <= 64, f"{per_unit:.1f} cycles per unit"
    # Every 400-cycle round trip must be shared by the reads of many commands
    assert tb.host.max_outstanding >= 12, "list reads did not overlap"


@cocotb.test()
async def sgl_descriptor_limit(dut):
    """A unit may use 31 data descriptors; the 32nd answers Invalid SGL Descriptor."""
    tb = await make_tb(dut, 122)
    rng = tb.rng
    tags = iter(unique_tags(rng, 40))
    cmds = []
    expect_errors = 0
    for _ in range(4):
        # One 4 KiB unit over 31 descriptors, within limit
        lengths = [128] * 30 + [256]
        rng.shuffle(lengths)
        cmds.append((sgl_command(tb, next(tags), lengths, rng.choice([31, 8, 5])), 0, True))
        # One 4 KiB unit over 32 descriptors
        cmds.append((sgl_command(tb, next(tags), [128] * 32, rng.choice([32, 7, 40])), 0, True))
        expect_errors += 1
        # Eight units of 16 descriptors each from lists that cross block boundaries
        cmds.append((sgl_command(tb, next(tags), [256] * 128, rng.choice([128, 50, 33])), 0, True))
        # A later unit that needs 32 descriptors fails after earlier units pass
        lengths = [512] * 16 + [64] * 64
        cmds.append((sgl_command(tb, next(tags), lengths, rng.choice([80, 20])), 0, True))
        expect_errors += 1
    await tb.run_all(cmds)
    dut._log.info("%d units within the descriptor limit, %d over it", tb.units_checked -
                  tb.errors_checked, tb.errors_checked)
    assert tb.errors_checked == expect_errors, "descriptor limit not reached as planned"


def run_walker(name, sgl_en, testcase=None):
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    root = Path(__file__).resolve().parents[3]
    rtl = Path(os.environ.get("BNV_RTL_ROOT", root))
    build = (Path(os.environ.get("BNV_BUILD_ROOT", root / "build")) / "walk"
             / os.environ.get("BNV_BUILD_NAME", name))
    sources = [rtl / "rtl/pkg/bnv_pkg.sv", rtl / "rtl/common/bnv_fifo.sv",
               rtl / "rtl/common/bnv_ram_1r1w.sv"]
    sources += [rtl / line.strip() for line in (rtl / "rtl/walk/walk.f").read_text().splitlines()
                if line.strip()]
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="bnv_walker", build_dir=build,
                 parameters={"SGL_EN": sgl_en},
                 build_args=["--assert", "-Wno-fatal", "-j", "2"], always=True)
    results = runner.test(hdl_toplevel="bnv_walker", test_module="test_walk", build_dir=build,
                          test_dir=build, seed=int(os.environ.get("BNV_SEED", "1")),
                          testcase=os.environ.get("BNV_TESTCASE") or testcase,
                          extra_env={"PYTHONPATH": str(Path(__file__).resolve().parent),
                                     "BNV_SGL_EN": str(sgl_en)})
    tests, failed = get_results(results)
    print(f"{name}: {tests} tests, {failed} failed")
    assert tests >= 1 and failed == 0


def test_walk():
    run_walker("walker", 1)


def test_walk_without_sgl():
    run_walker("walker_nosgl", 0, ["prp1_only", "prp1_prp2", "prp_list_chain",
                                   "prp_list_page_cross_offset", "invalid_offsets",
                                   "psdt_ignored_without_sgl"])
