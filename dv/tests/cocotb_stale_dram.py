"""Stale DRAM write responses while a bitmap line write is outstanding"""

import warnings

import cocotb
import pyuvm
from cocotb.triggers import Event

from cocotb_top import BITMAP_BASE, NvmeTest
from env import regmap as R
from env.firmware import Namespace
from env.ports import AxiPortMonitor
from model import OP_COMPARE, OP_FLUSH, OP_VERIFY, OP_WRITE_ZEROES, Sqe, rw_sqe, status_name

warnings.filterwarnings("ignore", category=DeprecationWarning)

# Bitmap layout and cache geometry (allocation tracker, Bitmap and Cache)
LEVEL0_OFFSET = 0x0400_0000
LINE_BYTES = 32
BLOCKS_PER_LINE = 256
LEVEL0_SETS = 32
CACHE_WAYS = 4

# DRAM write responses and the stale one, whose ID no write uses
RESPONSE_DELAY = 3000
STALE_BID = 5
STALE_AFTER_W = 2
EVENT_WINDOW = 40
STALE_PERIOD = 97


def level0_line(glba):
    return glba // BLOCKS_PER_LINE


def level0_address(line):
    return BITMAP_BASE + LEVEL0_OFFSET + LINE_BYTES * line


class StaleDramTest(NvmeTest):
    """One namespace of 512-byte blocks, DRAM port monitor and delayed DRAM write responses."""

    def build_phase(self):
        super().build_phase()
        self.namespaces = {1: Namespace(1, nsze=1 << 26, base=0, drb=1)}

    def connect_phase(self):
        self.dram_port = AxiPortMonitor(self.dut, self.dut.clk, self.p.cycles, "dram_axi")

    def delay_dram_writes(self, delay):
        """Answer DRAM writes delay cycles after their data, and let each land only with its response."""
        self.p.dram.write_delay = delay
        self.p.dram.writes_land_at_response = True

    async def event_count(self):
        return await self.fw.read(R.EVENT_COUNT)


# A stale B two cycles after a line write's data, the write's own B 3,000 cycles later
@pyuvm.test()
class StaleDramResponseTest(StaleDramTest):
    config = dict(watchdog=200_000)

    TARGET_LBA = 4096
    PATH_LBA = 4104
    BLOCKS = 8

    async def send_stale(self, ready):
        await self.cycles(STALE_AFTER_W)
        self.stale_sent = self.now
        self.p.dram.send_stale_write_response(STALE_BID)
        ready.set()

    def on_dram_write(self, written, cycle, awid):
        self.line_writes.append((cycle, [a for a, _ in written], awid))
        if self.armed and len(self.line_writes) == 1:
            self.stale_task = cocotb.start_soon(self.send_stale(self.stale_ready))

    async def body(self):
        ns = self.namespaces[1]
        line = level0_line(ns.base + self.TARGET_LBA)
        address = level0_address(line)
        self.line_writes = []
        self.armed = False
        self.stale_ready = Event()

        # Set the path bits above the line with a block written at format time
        self.preformat(1, [self.PATH_LBA], lambda lba: bytes([lba & 0xFF]) * ns.block_bytes)
        await self.bring_up(queues=(1,), depth=64, reload=True)
        self.dram_port.start()
        await self.fw.read_error_log()
        await self.fw.read_events()
        base_count = await self.event_count()

        # Bring the line and its path into the cache
        self.info("read of LBA %d to %d brings level 0 line %#x (DRAM %#x) into the cache", self.TARGET_LBA,
                  self.TARGET_LBA + self.BLOCKS - 1, line, address)
        await self.rw(1, "r", 1, self.TARGET_LBA, self.BLOCKS)

        # Write the same blocks with DRAM write responses delayed
        self.delay_dram_writes((RESPONSE_DELAY, RESPONSE_DELAY))
        self.p.dram.write_hooks.append(self.on_dram_write)
        self.armed = True
        sqe, lists = self.write_cmd(1, 1, self.TARGET_LBA, self.BLOCKS)
        write = self.issue(1, sqe, lists)
        await self.ring(1)
        self.info("write of the same %d blocks, DRAM writes answered %d cycles after their data", self.BLOCKS,
                  RESPONSE_DELAY)
        start = self.now
        while not self.stale_ready.is_set() and self.now - start < 5000:
            await self.cycles(1)
        if not self.check(self.line_writes, "the write made no bitmap line write within 5,000 cycles"):
            return
        cycle, addresses, awid = self.line_writes[0]
        self.info("line write at cycle %d, ID %d, address %s; stale B with ID %d sent at cycle %d", cycle, awid,
                  [hex(a) for a in addresses], STALE_BID, self.stale_sent)
        self.check(awid == 0 and addresses == [address], f"first bitmap write has ID {awid} and addresses "
                   f"{[hex(a) for a in addresses]}, expected ID 0 and line {address:#x}")

        # EVENT_COUNT must count the stale B at once
        counted = None
        value = base_count
        while self.now <= self.stale_sent + EVENT_WINDOW:
            value = await self.event_count()
            if counted is None and value == base_count + 1:
                counted = self.now
        stale_taken = [c for c, bid in zip(self.dram_port.b, self.dram_port.b_ids) if bid == STALE_BID]
        self.info("stale B taken at %s, EVENT_COUNT %s", stale_taken,
                  f"counted it at cycle {counted}" if counted is not None else f"unchanged at {value - base_count}")
        self.check(len(stale_taken) == 1, f"stale B taken {len(stale_taken)} times, expected once")
        self.check(counted is not None, f"EVENT_COUNT rose by {value - base_count} within {EVENT_WINDOW} cycles of "
                   "the stale B, expected 1 (stale_dram_rsp)")
        events = await self.fw.read_events()
        self.check(events == {"stale_dram_rsp"}, f"events {sorted(events)}, expected stale_dram_rsp")

        # Evict the line and read it again before its own B is due
        evicting = [(line + LEVEL0_SETS * k) * BLOCKS_PER_LINE + 17 for k in range(1, 3 * CACHE_WAYS + 1)]
        self.info("%d reads of other level 0 lines of the set, then the written blocks again", len(evicting))
        reads_from = self.now
        exps = []
        for lba in evicting:
            sqe, lists = self.read_cmd(1, 1, lba, 1)
            exps.append(self.issue(1, sqe, lists))
        await self.ring(1)
        await self.wait_done(20_000, exps)
        sqe, lists = self.read_cmd(1, 1, self.TARGET_LBA, self.BLOCKS + 1)
        reread = self.issue(1, sqe, lists)
        await self.ring(1)
        await self.wait_done(20_000, [write, reread])

        # The write must be retired by its own B only
        own = [c for c, bid in zip(self.dram_port.b, self.dram_port.b_ids) if bid == 0 and c > cycle]
        own_b = own[0] if own else None
        self.info("own B of the line write at cycle %s (%s cycles after its data), write CQE at %s, re-read CQE at %s",
                  own_b, None if own_b is None else own_b - cycle, write.completed, reread.completed)
        if not self.check(own_b is not None, "the line write got no B with ID 0"):
            return
        self.check(write.completed is not None and write.completed > own_b,
                   f"write CQE at cycle {write.completed}, before the line write's own B at cycle {own_b}")
        line_reads = [c for c, _, addr, _ in self.dram_port.ar if addr == address and c >= reads_from]
        self.info("line %#x read from DRAM at cycles %s", address, line_reads)
        self.check(bool(line_reads), f"line {address:#x} was not read from DRAM after {len(evicting)} reads of its "
                   "set, so the case is not reached")
        self.check(all(c > own_b for c in line_reads), f"line {address:#x} read from DRAM at cycle {line_reads[0]}, "
                   f"while its write was outstanding until cycle {own_b}")

        # Only the stale B may have counted
        await self.cycles(50)
        delta = await self.event_count() - base_count
        self.check(delta == 1, f"EVENT_COUNT rose by {delta} in all, expected 1 for the one stale B")

        # Compare the line in DRAM after a flush
        self.check(await self.fw.flush_bitmap(), "tracker FLUSH did not finish")
        bits = set(range(self.BLOCKS)) | {self.PATH_LBA - self.TARGET_LBA}
        want = sum(1 << bit for bit in bits).to_bytes(LINE_BYTES, "little")
        got = self.p.dram.mem.read(address, LINE_BYTES)
        self.check(got == want, f"line {address:#x} in DRAM reads {got.hex()}, expected {want.hex()}")
        self.sb.final_check()


# Random commands on two SQs, a stale B every 97 cycles while a line write is outstanding
@pyuvm.test()
class StaleDramMixTest(StaleDramTest):
    config = dict(watchdog=600_000)

    WAVES = 24
    SPAN = 1 << 16

    async def send_stale_periodically(self):
        while self.sending:
            await self.cycles(STALE_PERIOD)
            if self.sending and self.p.dram.writes_outstanding:
                self.p.dram.send_stale_write_response(STALE_BID)
                self.stale_sent += 1

    def command(self, sqid, kind, slba, n):
        ns = self.namespaces[1]
        if kind == "write":
            return self.write_cmd(sqid, 1, slba, n, offset=self.rng.randrange(0, 4096, 4))
        if kind == "read":
            return self.read_cmd(sqid, 1, slba, n, offset=self.rng.randrange(0, 4096, 4))
        if kind == "compare":
            sqe, lists = self.read_cmd(sqid, 1, slba, n, opcode=OP_COMPARE)
            content = bytearray(b"".join(self.model._stored(ns, slba + k)[0] for k in range(n)))
            if self.rng.random() < 0.25:
                content[self.rng.randrange(len(content))] ^= 1 << self.rng.randrange(8)
            self.host.fill(sqe.prp1, content)
            return sqe, lists
        if kind == "verify":
            return rw_sqe(OP_VERIFY, self.cid(sqid), 1, slba, n), []
        if kind == "zeroes":
            return rw_sqe(OP_WRITE_ZEROES, self.cid(sqid), 1, slba, n), []
        if kind == "flush":
            return Sqe(OP_FLUSH, self.cid(sqid), nsid=1), []
        return self.dsm_cmd(sqid, 1, [(0, n, slba)]), []

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=64)
        self.dram_port.start()
        await self.fw.read_error_log()
        await self.fw.read_events()
        base_count = await self.event_count()
        self.delay_dram_writes((RESPONSE_DELAY, RESPONSE_DELAY))
        self.stale_sent = 0
        self.sending = True
        sender = cocotb.start_soon(self.send_stale_periodically())

        kinds = ["write", "write", "read", "read", "compare", "verify", "zeroes", "flush", "dsm"]
        touched = set()
        issued = []
        for wave in range(self.WAVES):
            taken = set()
            exps = []
            for _ in range(8):
                kind = self.rng.choice(kinds)
                slba = self.rng.randrange(self.SPAN - 8)
                n = self.rng.randint(1, 8)
                blocks = set(range(slba, slba + n))
                if kind != "flush" and blocks & taken:
                    continue
                if kind != "flush":
                    taken |= blocks
                sqid = self.rng.choice((1, 2))
                sqe, lists = self.command(sqid, kind, slba, n)
                exps.append(self.issue(sqid, sqe, lists))
                if kind in ("write", "zeroes", "dsm"):
                    touched |= blocks
            for sqid in (1, 2):
                if self.pending_ring.get(sqid):
                    await self.ring(sqid)
            await self.wait_done(60_000, exps)
            issued += exps
            self.info("wave %d: %d commands (%s), %d stale B sent so far", wave, len(exps),
                      ", ".join(sorted({status_name(e.cqe.status) for e in exps if e.completed is not None})),
                      self.stale_sent)

        # Read every written or deallocated block back
        ranges = []
        for lba in sorted(touched):
            if ranges and ranges[-1][0] + ranges[-1][1] == lba and ranges[-1][1] < 8:
                ranges[-1][1] += 1
            else:
                ranges.append([lba, 1])
        self.info("read back %d blocks in %d reads", len(touched), len(ranges))
        for first in range(0, len(ranges), 32):
            exps = []
            for slba, n in ranges[first:first + 32]:
                sqe, lists = self.read_cmd(1, 1, slba, n)
                exps.append(self.issue(1, sqe, lists))
            await self.ring(1)
            await self.wait_done(60_000, exps)
            issued += exps

        # End with a wave of writes, whose line writes the stale responses meet, and count them 50 cycles after
        # the last completion
        exps = []
        for index in range(8):
            slba = self.SPAN + 64 * index
            sqid = 1 + index % 2
            sqe, lists = self.command(sqid, "write" if index % 4 else "zeroes", slba, 8)
            exps.append(self.issue(sqid, sqe, lists))
        self.info("last wave: %d writes and Write Zeroes", len(exps))
        for sqid in (1, 2):
            await self.ring(sqid)
        start = self.now
        while not all(e.completed is not None for e in exps) and self.now - start < 60_000:
            await self.cycles(1)
        self.sending = False
        issued += exps
        if not self.check(all(e.completed is not None for e in exps), "last wave not done within 60,000 cycles"):
            return
        last = max(e.completed for e in issued)
        await self.cycles(max(0, last + 50 - self.now))
        delta = await self.event_count() - base_count
        taken = sum(1 for bid in self.dram_port.b_ids if bid == STALE_BID)
        self.info("%d stale B sent, %d taken, EVENT_COUNT rose by %d, %d cycles after the last completion",
                  self.stale_sent, taken, delta, self.now - last)
        self.check(self.stale_sent > 0, "no stale B was sent, so the case is not reached")
        self.check(delta == self.stale_sent, f"EVENT_COUNT rose by {delta} by 50 cycles after the last completion, "
                   f"expected {self.stale_sent} for the stale B responses sent")
        events = await self.fw.read_events()
        self.check(events == {"stale_dram_rsp"}, f"events {sorted(events)}, expected stale_dram_rsp only")
        await sender
        self.sb.final_check()
