"""PRP and SGL walker tests"""

import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Combine, FallingEdge, RisingEdge, SimTimeoutError, Timer, \
    with_timeout
from cocotb.utils import get_sim_time
from pyuvm import ConfigDB, uvm_test

from bnv_types import CTRL, ST_DATA_XFER_ERROR, ST_SUCCESS
from stream_agent import send
from walk_env import CLOCK_NS, NUM_SLOTS, WalkConfig, WalkEnv
from walk_model import PAGE, SGL_BLOCK_BYTES, SGL_BUCKET, SGL_DATA, SGL_LAST, SGL_SEGMENT, \
    Command, expect_unit
from walk_seq import NUM_LANES, NUM_TAGS, CommandSeq, Layout, UnitsAfterContextSeq, ctx_sent, \
    ctx_word, send_unit, xfer_word

# The test classes keep the names that the test plan and the mutant table use.
# pylint: disable=invalid-name


# Descriptor blocks read ahead may still be on their way when the last unit is
# answered, so the walker gets two of the slowest host round trips to go idle.
IDLE_CYCLES = 20 + 2 * 400


async def wait_idle(dut, limit=IDLE_CYCLES):
    """Wait at least 20 and up to limit cycles for o_idle and return whether it rose."""
    await ClockCycles(dut.clk, 20)
    for _ in range(limit - 20):
        await RisingEdge(dut.clk)
        if int(dut.o_idle.value):
            return True
    return False


class WalkTest(uvm_test):
    """Clock, reset, the command runner and the final checks shared by every test."""

    seed = 0
    busy = 0.3

    def build_phase(self):
        self.cfg = WalkConfig(self.seed, self.busy)
        ConfigDB().set(None, "*", "WALK_CFG", self.cfg)
        self.env = WalkEnv.create("env", self)

    async def run_phase(self):
        self.raise_objection()
        try:
            dut = cocotb.top
            self.dut = dut
            self.rng = random.Random(self.cfg.seed)
            self.layout = Layout(self.rng, self.env.mem)
            self.background = []
            cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
            await ClockCycles(dut.clk, 5)
            dut.rst_n.value = 1
            dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)
            await ClockCycles(dut.clk, 2)
            await self.body()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def check_phase(self):
        errors = self.env.errors()
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"

    @property
    def board(self):
        return self.env.scoreboard

    def command(self, **args):
        return self.layout.command(**args)

    def start_command(self, cmd, slba=0, pipelined=True, sent=None):
        seq = CommandSeq(env=self.env, cmd=cmd, slba=slba, pipelined=pipelined, sent=sent)
        return cocotb.start_soon(seq.start())

    def start_unchecked(self, cmd):
        """Run a command's units in the background with the scoreboard off."""
        seq = UnitsAfterContextSeq(env=self.env, cmd=cmd, rng=self.rng)
        self.background.append(cocotb.start_soon(seq.start()))

    def cancel_background(self):
        for task in self.background:
            if not task.done():
                task.cancel()
        self.background = []

    async def run_all(self, commands, limit_cycles=400000, tasks=None):
        """Run (command, slba, pipelined) tuples concurrently."""
        dut, board = self.dut, self.board
        tasks = list(tasks or [])
        tasks += [self.start_command(c, s, p) for c, s, p in commands]
        try:
            await with_timeout(Combine(*[task.complete for task in tasks]),
                               limit_cycles * CLOCK_NS, "ns")
        except SimTimeoutError:
            board.fail(f"walker stopped answering, {board.units_checked} units checked")
        await RisingEdge(dut.clk)
        for task in tasks:
            if task.done():
                task.result()
        if not await wait_idle(dut):
            board.fail("walker not idle after traffic")
        self.logger.info(f"{board.units_checked} units ({board.segments_checked} segments, "
                         f"{board.errors_checked} errors), {self.env.host.reads} list reads")
        errors = self.env.errors()
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


@pyuvm.test()
class prp1_only(WalkTest):
    """Transfers that fit in the page of PRP1."""

    seed = 101

    async def body(self):
        cmds = []
        for tag in self.layout.unique_tags(20):
            cmd = self.command(tag=tag, lbads4k=False, host_meta=False,
                               nlb=self.rng.randint(0, 3), offset=4 * self.rng.randrange(256))
            cmds.append((cmd, self.rng.randrange(8), True))
        self.logger.info(f"running {len(cmds)} single-page commands")
        await self.run_all(cmds)


@pyuvm.test()
class prp1_prp2(WalkTest):
    """Transfers spanning exactly two pages, PRP2 as the second page."""

    seed = 102

    async def body(self):
        rng = self.rng
        cmds = []
        for tag in self.layout.unique_tags(20):
            lbads4k = rng.random() < 0.5
            nlb = (0 if lbads4k else 7) if rng.random() < 0.5 else (1 if lbads4k else 15)
            offset = 4 * rng.randrange(1, 1024) if nlb in (0, 7) else 0
            cmd = self.command(tag=tag, lbads4k=lbads4k, host_meta=False, nlb=nlb, offset=offset)
            cmds.append((cmd, 0, True))
        self.logger.info(f"running {len(cmds)} two-page commands")
        await self.run_all(cmds)


@pyuvm.test()
class prp_list_chain(WalkTest):
    """PRP lists that chain across list pages."""

    seed = 103

    async def body(self):
        rng = self.rng
        cmds = []
        tags = self.layout.unique_tags(13)
        for tag in tags[:12]:
            lbads4k = rng.random() < 0.5
            nlb = rng.randint(8, 20) if lbads4k else rng.randint(60, 160)
            list_offset = PAGE - 8 * rng.randint(1, 6)
            cmd = self.command(tag=tag, lbads4k=lbads4k, nlb=nlb, list_offset=list_offset)
            cmds.append((cmd, rng.randrange(8), True))
        # Add one long transfer with several full list pages
        big = self.command(tag=tags[12], lbads4k=True, host_meta=False, nlb=1100, offset=0,
                           list_offset=PAGE - 16)
        cmds.append((big, 0, True))
        self.logger.info(f"running {len(cmds)} chained-list commands")
        await self.run_all(cmds)


@pyuvm.test()
class prp_list_page_cross_offset(WalkTest):
    """A PRP list crossing a page with a nonzero PRP1 offset."""

    seed = 104

    async def body(self):
        rng = self.rng
        cmds = []
        for tag in self.layout.unique_tags(16):
            lbads4k = rng.random() < 0.5
            nlb = rng.randint(3, 8) if lbads4k else rng.randint(24, 64)
            cmd = self.command(tag=tag, lbads4k=lbads4k, nlb=nlb,
                               offset=4 * rng.randrange(1, 1024),
                               list_offset=PAGE - 8 * rng.randint(1, 3))
            cmds.append((cmd, rng.randrange(8), True))
        await self.run_all(cmds)


@pyuvm.test()
class metadata_layouts(WalkTest):
    """Extended LBAs and separate metadata, with PRP and SGL."""

    seed = 105

    async def body(self):
        rng = self.rng
        cmds = []
        for index, tag in enumerate(self.layout.unique_tags(32)):
            cmd = self.command(tag=tag, host_meta=True, ext_lba=index % 2 == 0 and index < 24,
                               sgl=index % 3 == 0)
            if index >= 24:
                # Place separate metadata across a 4 GiB boundary
                cmd.mptr = ((rng.getrandbits(16) + 1) << 32) - 8 * rng.randint(1, 24)
            cmds.append((cmd, rng.randrange(8), True))
        await self.run_all(cmds)


@pyuvm.test()
class many_interleaved(WalkTest):
    """Many random PRP and SGL commands walked at once."""

    seed = 106
    busy = 0.4

    async def body(self):
        cmds = []
        for tag in self.layout.unique_tags(60):
            cmd = self.command(tag=tag, sgl=self.rng.random() < 0.3)
            cmds.append((cmd, self.rng.randrange(8), True))
        await self.run_all(cmds)


@pyuvm.test()
class invalid_offsets(WalkTest):
    """PRP offset errors: PRP1, PRP2 page, list pointer, list entry, chain pointer."""

    seed = 107

    async def body(self):
        rng, mem = self.rng, self.env.mem
        cmds = []
        tags = iter(self.layout.unique_tags(40))
        for _ in range(4):
            cmd = self.command(tag=next(tags), lbads4k=False, host_meta=False, nlb=3, offset=0)
            cmd.dptr1 += rng.choice([1, 2, 3])
            cmds.append((cmd, 0, True))
            cmd = self.command(tag=next(tags), lbads4k=True, host_meta=False, nlb=1, offset=0)
            cmd.dptr2 += 8 * rng.randrange(1, 512)
            cmds.append((cmd, 0, True))
            cmd = self.command(tag=next(tags), lbads4k=True, host_meta=False, nlb=5, offset=0)
            cmd.dptr2 += rng.choice([1, 4, 6])
            cmds.append((cmd, 0, True))
            cmd = self.command(tag=next(tags), lbads4k=True, host_meta=False, nlb=6, offset=0)
            entries, _ = cmd.layout
            victim = rng.choice(entries)
            mem.write_qword(victim, mem.read_qword(victim) + rng.randrange(1, PAGE))
            cmds.append((cmd, 0, True))
            cmd = self.command(tag=next(tags), lbads4k=True, host_meta=False, nlb=8, offset=0,
                               list_offset=PAGE - 16)
            _, pointers = cmd.layout
            mem.write_qword(pointers[0], mem.read_qword(pointers[0]) + rng.randrange(1, PAGE))
            cmds.append((cmd, 0, True))
        await self.run_all(cmds)
        assert self.board.errors_checked >= 16, "offset errors were not exercised"


@pyuvm.test()
class list_read_error(WalkTest):
    """List reads that fail answer Data Transfer Error."""

    seed = 108

    async def body(self):
        rng, mem, layout = self.rng, self.env.mem, self.layout
        cmds = []
        for index, tag in enumerate(layout.unique_tags(16)):
            if index % 2 == 0:
                cmd = self.command(tag=tag, lbads4k=True, host_meta=False, nlb=rng.randint(4, 9),
                                   offset=0, list_offset=PAGE - 8 * rng.randint(1, 4))
                entries, pointers = cmd.layout
                mem.bad.add(rng.choice(entries + pointers))
            else:
                cmd = self.command(tag=tag, lbads4k=False, host_meta=False, nlb=rng.randint(8, 40),
                                   sgl=True, odd=True)
                pages = {p >> 12 for p in layout.used_pages}
                desc_pages = [q for q in mem.qwords if (q >> 12) in pages]
                if desc_pages:
                    mem.bad.add(rng.choice(sorted(desc_pages)))
            cmds.append((cmd, 0, True))
        await self.run_all(cmds)
        assert self.board.errors_checked >= 4, "read errors were not exercised"


@pyuvm.test()
class sgl_odd_blocks(WalkTest):
    """SGL data blocks of odd lengths and addresses."""

    seed = 109

    async def body(self):
        cmds = []
        for tag in self.layout.unique_tags(20):
            cmd = self.command(tag=tag, sgl=True, c2h=False, host_meta=False, max_list=6)
            cmds.append((cmd, self.rng.randrange(8), True))
        await self.run_all(cmds)


@pyuvm.test()
class sgl_bit_buckets(WalkTest):
    """Bit buckets on reads are skipped, on writes they are invalid."""

    seed = 110

    async def body(self):
        cmds = []
        for index, tag in enumerate(self.layout.unique_tags(20)):
            cmd = self.command(tag=tag, sgl=True, c2h=True, host_meta=False)
            if index % 4 == 3:
                cmd.c2h = False
            cmds.append((cmd, self.rng.randrange(8), True))
        await self.run_all(cmds)


@pyuvm.test()
class sgl_segment_chains(WalkTest):
    """Long SGL segment chains with one descriptor per list."""

    seed = 111

    async def body(self):
        cmds = []
        for tag in self.layout.unique_tags(12):
            cmd = self.command(tag=tag, sgl=True, max_list=1, lbads4k=False,
                               nlb=self.rng.randint(8, 31))
            cmds.append((cmd, self.rng.randrange(8), True))
        await self.run_all(cmds)


@pyuvm.test()
class sgl_errors(WalkTest):
    """SGL shorter than the transfer, unknown types and bad segment descriptors."""

    seed = 112

    async def body(self):
        rng, layout = self.rng, self.layout
        cmds = []
        tags = iter(layout.unique_tags(40))
        for _ in range(6):
            cmd = self.command(tag=next(tags), sgl=True, short=rng.randint(1, 700),
                               host_meta=False)
            cmds.append((cmd, 0, True))
            cmd = self.command(tag=next(tags), sgl=True, host_meta=False, nlb=3, lbads4k=False)
            cmd.dptr2 = (cmd.dptr2 & ((1 << 60) - 1)) | (rng.choice([4, 5, 0xE, 0xF]) << 60)
            cmds.append((cmd, 0, True))
            cmd = self.command(tag=next(tags), sgl=True, host_meta=False, nlb=3, lbads4k=False)
            cmd.dptr1 = rng.getrandbits(48) << 4
            cmd.dptr2 = (rng.choice([0, 8, 24]) | (SGL_SEGMENT << 60))
            cmds.append((cmd, 0, True))
            # Point a Last Segment at an address that is not a multiple of 16
            cmd = self.command(tag=next(tags), sgl=True, host_meta=False, nlb=3, lbads4k=False)
            cmd.dptr1 = (rng.getrandbits(48) << 4) | 8
            cmd.dptr2 = 32 | (SGL_LAST << 60)
            cmds.append((cmd, 0, True))
            # Put a Segment descriptor inside the Last Segment list
            cmd = self.command(tag=next(tags), sgl=True, host_meta=False, nlb=3, lbads4k=False)
            last_list = layout.new_page()
            layout.write_desc(last_list, SGL_DATA, 1000, rng.getrandbits(48))
            layout.write_desc(last_list + 16, SGL_SEGMENT, 32, layout.new_page())
            cmd.dptr1, cmd.dptr2 = last_list, 32 | (SGL_LAST << 60)
            cmds.append((cmd, 0, True))
        await self.run_all(cmds)
        assert self.board.errors_checked >= 30, "SGL errors were not exercised"


@pyuvm.test()
class dsm_range_list(WalkTest):
    """Dataset Management range lists placed at slot byte 0."""

    seed = 113

    async def body(self):
        rng, layout = self.rng, self.layout
        cmds = []
        for index, tag in enumerate(layout.unique_tags(16)):
            nr = rng.randrange(256)
            cmd = Command(tag, 1 if index % 2 else 0, 0, 0, 0, False, False, False, 0, False,
                          True, nr)
            if cmd.psdt:
                cmd.dptr1, cmd.dptr2, _ = layout.build_sgl(cmd.total, False)
            else:
                cmd.dptr1, cmd.dptr2, cmd.layout = layout.build_prp(cmd.total,
                                                                    4 * rng.randrange(1024))
            cmds.append((cmd, 0, True))
        await self.run_all(cmds)


@pyuvm.test()
class stop_under_traffic(WalkTest):
    """A controller stop drops walk state, drains list reads and reaches idle."""

    seed = 114

    async def body(self):
        dut, env, rng = self.dut, self.env, self.rng
        host = env.host
        host.latency = (40, 200)
        self.board.enabled = False
        for tag in self.layout.unique_tags(16):
            cmd = self.command(tag=tag, sgl=rng.random() < 0.3, lbads4k=True,
                               nlb=rng.randint(4, 12))
            self.start_unchecked(cmd)

        # Raise stop in mid-traffic, at the first cycle after 100 with a list read outstanding
        await ClockCycles(dut.clk, 100)
        for _ in range(2000):
            if host.busy():
                break
            await RisingEdge(dut.clk)
        assert host.busy(), "no list read outstanding when stop is raised"
        self.logger.info("stop raised with list reads outstanding")
        dut.i_ctrl.value = CTRL.pack(stop=1)
        ctx, xfer = env.agents["ctx"].driver, env.agents["xfer"].driver
        for cycle in range(5000):
            await RisingEdge(dut.clk)
            if not xfer.queue and not ctx.queue and int(dut.o_idle.value):
                break
        else:
            raise AssertionError("walker never idle under stop")
        while host.busy():
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 4)
        assert int(dut.o_idle.value) == 1, "idle dropped while draining"
        self.logger.info(f"idle after {cycle} cycles, pulsing clear")
        dut.i_ctrl.value = CTRL.pack(stop=1, clear=1)
        await RisingEdge(dut.clk)
        dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)
        self.cancel_background()
        self.board.restart()
        env.slots.reset()
        self.board.enabled = True
        cmds = [(self.command(tag=tag), 0, True) for tag in self.layout.unique_tags(16)]
        self.logger.info("traffic after clear")
        await self.run_all(cmds)


@pyuvm.test()
class stop_request_pacing(WalkTest):
    """Unit requests discarded during a stop are taken every other cycle at most."""

    seed = 123
    busy = 0.0

    async def body(self):
        dut, env, rng = self.dut, self.env, self.rng
        self.board.enabled = False
        for tag in self.layout.unique_tags(8):
            cmd = self.command(tag=tag, lbads4k=True, nlb=rng.randint(4, 12))
            self.start_unchecked(cmd)
        await ClockCycles(dut.clk, 100)

        # Queue requests to be discarded and note the cycle each one is taken
        dut.i_ctrl.value = CTRL.pack(stop=1)
        cmd = self.command(tag=rng.randrange(NUM_TAGS), lbads4k=True, nlb=0)
        words = [xfer_word(cmd, rng.randrange(NUM_SLOTS), 0, 1) for _ in range(32)]
        items = await send(env.seqr("xfer"), *words)
        taken = []
        for item in items:
            await with_timeout(item.accepted.wait(), 10000, "ns")
            taken.append(int(get_sim_time("ns") // CLOCK_NS))
        gaps = [later - earlier for earlier, later in zip(taken, taken[1:])]
        self.logger.info(f"{len(items)} requests taken during the stop, {gaps.count(1)} of them "
                         "in the cycle after the one before")
        self.cancel_background()
        assert min(gaps) >= 2, "unit requests taken in two cycles in a row during a stop"


@pyuvm.test()
class stop_boundary(WalkTest):
    """Requests, contexts and outputs in the first and last cycles of a stop or clear."""

    seed = 131
    busy = 0.0

    async def body(self):
        await self.context_keeps_idle()
        for kind in ("stop", "clear"):
            await self.request_after_drop(kind, 1, True)
        await self.request_in_first_stop_cycle()
        await self.offers_withdrawn("segment")
        await self.offers_withdrawn("error")
        await self.request_after_drop("stop", 6, False)
        errors = self.env.errors()
        assert not errors, errors[0]

    async def settled(self):
        """Move to the middle of the next cycle, where outputs are settled."""
        await FallingEdge(self.dut.clk)

    async def context_keeps_idle(self):
        """An idle walker stays idle while it takes a context and in the cycle after."""
        dut = self.dut
        cmd = self.command(lbads4k=False, nlb=3)
        await self.settled()
        assert int(dut.o_idle.value) == 1, "walker not idle at the start"
        (item,) = await send(self.env.seqr("ctx"), ctx_word(cmd), at_once=True)
        assert int(dut.o_ctx_ready.value) == 1, "context port not ready on an idle walker"
        for cycle in range(3):
            await self.settled()
            assert int(dut.o_idle.value) == 1, f"o_idle low in cycle {cycle + 1} after a context"
        assert item.accepted.is_set(), "context not taken"
        self.logger.info("o_idle stayed high while a context was taken and after it")

    async def request_after_drop(self, kind, length, with_context):
        """Drop for length cycles, then request a unit in the first cycle after."""
        dut, env, rng = self.dut, self.env, self.rng
        tag = rng.randrange(NUM_TAGS)
        old = self.command(tag=tag, lbads4k=False, host_meta=False, nlb=7)
        await self.run_all([(old, 0, True)])
        cmd = self.command(tag=tag, lbads4k=False, host_meta=False, nlb=rng.randint(0, 7))
        first_block, nblocks = cmd.units()[0]
        expected = expect_unit(cmd, env.mem, first_block, nblocks, set(), True)[1]
        stale = expect_unit(Command(tag, 0, old.dptr1, old.dptr2, old.mptr, False, False,
                                    old.ext_lba, cmd.nlb, cmd.c2h),
                            env.mem, first_block, nblocks, set(), True)[1]
        assert expected != stale, "old and new context give the same segments"
        if not with_context:
            await ctx_sent(env, [cmd])
            await ClockCycles(dut.clk, 4)
        slot, done = await env.slots.alloc()
        units = self.board.units_checked

        # Raise stop or clear on an idle walker
        await self.settled()
        assert int(dut.o_idle.value) == 1, "walker not idle before the drop"
        dut.i_ctrl.value = CTRL.pack(**{kind: 1})
        for _ in range(length):
            await self.settled()
        dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)

        # Offer the request, with its context when asked, in the first cycle after
        items = []
        if with_context:
            items += await send(env.seqr("ctx"), ctx_word(cmd), at_once=True)
        items += await send(env.seqr("xfer"), xfer_word(cmd, slot, first_block, nblocks),
                            at_once=True)
        taken = int(dut.o_xfer_ready.value) == 1 and \
            (not with_context or int(dut.o_ctx_ready.value) == 1)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert taken and all(item.accepted.is_set() for item in items), \
            f"request not taken in the first cycle after a {length}-cycle {kind}"
        try:
            await with_timeout(done.wait(), 2000 * CLOCK_NS, "ns")
        except SimTimeoutError:
            self.board.fail(f"request after a {length}-cycle {kind} not answered in 2000 cycles")
            raise AssertionError(f"request after a {length}-cycle {kind} not answered") from None
        errors = env.errors()
        assert not errors, errors[0]
        assert self.board.units_checked == units + 1
        what = "context and request" if with_context else "request"
        self.logger.info(f"{what} in the first cycle after a {length}-cycle {kind}: answered "
                         f"from the new context, segments: {len(expected)}")

    async def request_in_first_stop_cycle(self):
        """A request offered in the first cycle of a stop is taken and never answered."""
        dut, env, board = self.dut, self.env, self.board
        cmd = self.command(lbads4k=False, host_meta=False, nlb=7)
        await ctx_sent(env, [cmd])
        await ClockCycles(dut.clk, 4)
        seg_monitor, xerr_monitor = env.agents["seg"].monitor, env.agents["xerr"].monitor
        answers = seg_monitor.transfers + xerr_monitor.transfers
        board.enabled = False

        await self.settled()
        assert int(dut.o_idle.value) == 1 and int(dut.o_xfer_ready.value) == 1
        dut.i_ctrl.value = CTRL.pack(stop=1)
        (item,) = await send(env.seqr("xfer"), xfer_word(cmd, 0, 0, 8), at_once=True)
        await self.settled()
        assert item.accepted.is_set(), "request in the first stop cycle not taken"
        dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)

        # Give a kept unit ample time to come out
        await ClockCycles(dut.clk, 200)
        assert await wait_idle(dut), "walker not idle after the stop"
        got = seg_monitor.transfers + xerr_monitor.transfers - answers
        assert got == 0, f"{got} segments or errors for a request taken in the first stop cycle"
        board.restart()
        board.enabled = True
        self.logger.info("request taken in the first stop cycle, no segment in 200 cycles")

    async def offer_units(self, kind):
        """Write two commands and request a unit of each, the first in cycle 0.

        The first unit gives a segment or a unit error, the second a list read.
        Returns the names of the valids that these units raise.
        """
        env, layout = self.env, self.layout
        tags = layout.unique_tags(2)
        first = self.command(tag=tags[0], lbads4k=False, host_meta=False, nlb=3, offset=0)
        if kind == "error":
            first.dptr1 += 1
        listed = self.command(tag=tags[1], lbads4k=False, host_meta=False, nlb=40,
                              offset=4 * self.rng.randrange(1, 1024))
        await ctx_sent(env, [first, listed])
        await ClockCycles(self.dut.clk, 4)
        await self.settled()
        words = [xfer_word(first, 1, 0, 4), xfer_word(listed, 2, 0, 8)]
        await send(env.seqr("xfer"), *words, at_once=True)
        return ("o_seg_valid" if kind == "segment" else "o_xerr_valid", "o_list_rd_valid")

    async def drop_all(self):
        """Stop until the walker is idle again, and forget what it held."""
        dut = self.dut
        dut.i_ctrl.value = CTRL.pack(stop=1)
        await ClockCycles(dut.clk, 4)
        dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)
        assert await wait_idle(dut), "walker not idle after the stop"
        self.board.restart()

    async def offers_withdrawn(self, kind):
        """Valids held against low readies fall in the second stop cycle, and none rises then.

        A unit error is presented only once the unit's earlier segments are
        taken, and the next segment only after the error, so a segment and a
        unit error are never offered together. Each goes with a list read.
        """
        dut, env = self.dut, self.env
        readies = ("i_seg_ready", "i_xerr_ready", "i_list_rd_ready")
        valids = ("o_seg_valid", "o_xerr_valid", "o_list_rd_valid")
        self.board.enabled = False
        for name in readies:
            getattr(dut, name).value = 0

        # Find the cycle in which each valid first rises, with no stop
        wanted = await self.offer_units(kind)
        first_rise = {}
        for cycle in range(1, 200):
            await self.settled()
            for name in wanted:
                if name not in first_rise and int(getattr(dut, name).value):
                    first_rise[name] = cycle
            if len(first_rise) == len(wanted):
                break
        assert len(first_rise) == len(wanted), f"not all of {wanted} offered: {first_rise}"
        self.logger.info(f"{kind} round, first offered in cycle: {first_rise}")

        # Raise stop with every offer held, then with stop rising at each cycle before
        onsets = [None] + list(range(max(first_rise.values()) + 1))
        boundary = set()
        for onset in onsets:
            if onset is not None:
                await self.drop_all()
                await self.offer_units(kind)
                for _ in range(onset):
                    await self.settled()
            dut.i_ctrl.value = CTRL.pack(stop=1)
            before = {name: int(getattr(dut, name).value) for name in valids}
            if onset is None:
                assert all(before[name] for name in wanted), f"offers not held: {before}"
            for name in wanted:
                if onset == first_rise[name] - 1:
                    assert not before[name], f"{name} offered early in cycle {onset}"
                    boundary.add(name)
            for stop_cycle in range(2, 7):
                await self.settled()
                high = [name for name in valids if int(getattr(dut, name).value)]
                assert not high, (f"{high} high in stop cycle {stop_cycle}, stop raised in "
                                  f"cycle {onset if onset is not None else 'held'}, "
                                  f"valid in the first stop cycle: {before}")
            dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)
        assert boundary == set(wanted), "a valid's first offer was not met by the stop"
        await self.drop_all()
        for name in readies:
            getattr(dut, name).value = 1
        self.board.enabled = True
        self.logger.info(f"{kind} round: {len(onsets)} stops, every valid low from the second "
                         "stop cycle")


@pyuvm.test()
class psdt_ignored_without_sgl(WalkTest):
    """PSDT decides the walk only with SGL support built in.

    Without SGL support every command is walked as PRPs, whatever its PSDT.
    With it, 01b walks the pointers as an SGL and 10b and 11b answer
    Invalid Field.
    """

    seed = 117

    async def body(self):
        cmds = []
        for tag in self.layout.unique_tags(12):
            cmd = self.command(tag=tag)
            cmd.psdt = self.rng.choice([1, 2, 3])
            cmds.append((cmd, 0, True))
        rejected = sum(1 for cmd, _, _ in cmds if cmd.psdt & 2)
        built = "with" if self.cfg.sgl_enabled else "without"
        self.logger.info(f"running {len(cmds)} PRP commands with PSDT set, {built} SGL support")
        await self.run_all(cmds)
        if not self.cfg.sgl_enabled:
            assert self.board.errors_checked == 0, "PSDT not ignored without SGL support"
        else:
            assert self.board.errors_checked >= rejected, "PSDT 10b and 11b not rejected"


@pyuvm.test()
class context_and_unit_same_cycle(WalkTest):
    """A unit request taken in the same cycle as its command's context sees that context."""

    seed = 118
    busy = 0.0

    async def body(self):
        dut, env, rng = self.dut, self.env, self.rng
        for round_index in range(8):
            tag = rng.randrange(NUM_TAGS)
            old = self.command(tag=tag)
            await self.run_all([(old, 0, True)])
            cmd = self.command(tag=tag, lbads4k=False, nlb=rng.randint(0, 7),
                               sgl=round_index % 2 == 1)
            first_block, nblocks = cmd.units()[0]
            slot, done = await env.slots.alloc()
            await RisingEdge(dut.clk)
            (ctx,) = await send(env.seqr("ctx"), ctx_word(cmd), at_once=True)
            (xfer,) = await send(env.seqr("xfer"), xfer_word(cmd, slot, first_block, nblocks),
                                 at_once=True)
            await RisingEdge(dut.clk)
            await Timer(1, unit="ns")
            assert ctx.accepted.is_set() and xfer.accepted.is_set(), \
                "context and unit not taken together"
            await with_timeout(done.wait(), 20000, "ns")
        self.logger.info(f"{self.board.units_checked} units checked against a context written "
                         "in their own cycle")


@pyuvm.test()
class sgl_data_block_no_stall(WalkTest):
    """SGL units inside one data block do not hold back the list reads of other commands."""

    seed = 119
    busy = 0.0

    async def body(self):
        layout = self.layout
        self.env.host.latency = (400, 400)
        tags = layout.unique_tags(3)
        first = self.command(tag=tags[0], lbads4k=True, host_meta=False, nlb=5, offset=0)
        inline = self.command(tag=tags[1], lbads4k=True, host_meta=False, nlb=5, c2h=True)
        addr = layout.new_page()
        inline.psdt, inline.dptr1, inline.dptr2 = 1, addr, inline.total | (SGL_DATA << 60)
        last = self.command(tag=tags[2], lbads4k=True, host_meta=False, nlb=5, offset=0)
        cmds = (first, inline, last)
        await ctx_sent(self.env, cmds)
        start = get_sim_time("ns")
        waits = []
        # Interleave the units so that every SGL unit sits between two list reads
        for first_block in range(6):
            for cmd in cmds:
                waits.append(await send_unit(self.env, cmd, first_block, 1))
        for done in waits:
            await with_timeout(done.wait(), 100000, "ns")
        cycles = int((get_sim_time("ns") - start) // CLOCK_NS)
        self.logger.info(f"18 units with list reads around SGL units in {cycles} cycles")
        errors = self.env.errors()
        assert not errors, errors[0]
        assert self.board.units_checked == 18, "not every unit was answered"
        assert cycles < 1200, "SGL units held back the list reads behind them"


@pyuvm.test()
class list_read_overlap(WalkTest):
    """List reads of queued units overlap, so a PRP-list command streams at 400-cycle latency."""

    seed = 116
    busy = 0.0

    async def body(self):
        self.env.host.latency = (400, 400)
        units = 64
        cmd = self.command(tag=77, lbads4k=True, host_meta=False, nlb=units - 1, offset=0,
                           list_offset=PAGE - 8 * 100)
        start = get_sim_time("ns")
        await self.run_all([(cmd, 0, True)])
        cycles = int((get_sim_time("ns") - start) // CLOCK_NS)
        per_unit = cycles / units
        self.logger.info(f"{units} units of 4 KiB in {cycles} cycles, {per_unit:.1f} cycles per "
                         f"unit ({4096 / per_unit:.0f} bytes per cycle)")
        # A unit moves 128 beats on the host side, so the walker must stay well ahead of that
        assert per_unit < 128, "list reads do not overlap"


@pyuvm.test()
class reset_under_traffic(WalkTest):
    """A reset in mid-traffic, no transfer during it, and a context in the first cycle after."""

    seed = 115

    async def body(self):
        dut, env, rng = self.dut, self.env, self.rng
        self.board.enabled = False
        for tag in self.layout.unique_tags(12):
            cmd = self.command(tag=tag, sgl=rng.random() < 0.3, lbads4k=True,
                               nlb=rng.randint(4, 12))
            self.start_unchecked(cmd)
        await ClockCycles(dut.clk, 120)
        self.logger.info("reset asserted in mid-traffic")
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        self.cancel_background()
        env.flush()
        for cycle in range(8):
            await RisingEdge(dut.clk)
            for name in ("o_ctx_ready", "o_xfer_ready", "o_list_beat_ready", "o_seg_valid",
                         "o_xerr_valid", "o_list_rd_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset cycle {cycle}"
            env.host.requests.flush()
        assert int(dut.o_idle.value) == 1, "not idle after reset"
        first = self.command(tag=rng.randrange(NUM_TAGS), lbads4k=False, nlb=20)
        dut.rst_n.value = 1
        (item,) = await send(env.seqr("ctx"), ctx_word(first), at_once=True)
        self.board.enabled = True
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert item.accepted.is_set(), "context not taken in the first cycle after reset"
        self.logger.info("context taken in the first cycle after reset")
        task = self.start_command(first, 0, True, item.accepted)
        cmds = [(self.command(tag=tag), 0, True) for tag in self.layout.unique_tags(16)
                if tag != first.tag]
        await self.run_all(cmds, tasks=[task])


@pyuvm.test()
class many_commands_random_return(WalkTest):
    """Chained PRP lists and SGL segments of many commands in flight, host returns in any order."""

    seed = 120
    busy = 0.2

    async def body(self):
        rng, host = self.rng, self.env.host
        host.latency = (20, 900)
        cmds = []
        for index, tag in enumerate(self.layout.unique_tags(48)):
            if index % 3 == 0:
                cmd = self.command(tag=tag, lbads4k=True, host_meta=rng.random() < 0.3,
                                   nlb=rng.randint(6, 40),
                                   list_offset=PAGE - 8 * rng.randint(1, 6))
            elif index % 3 == 1:
                cmd = self.command(tag=tag, lbads4k=False, host_meta=False,
                                   nlb=rng.randint(40, 200),
                                   list_offset=PAGE - 8 * rng.randint(1, 12))
            else:
                cmd = self.command(tag=tag, sgl=True, lbads4k=rng.random() < 0.5,
                                   host_meta=False, nlb=rng.randint(8, 60),
                                   max_list=rng.choice([2, 6, 40]), odd=rng.random() < 0.5)
            cmds.append((cmd, rng.randrange(8), True))
        self.logger.info(f"running {len(cmds)} commands at once with host latency "
                         f"{host.latency[0]} to {host.latency[1]} cycles")
        # Allow for one lane, which holds one command at a time
        await self.run_all(cmds, limit_cycles=400000 if NUM_LANES > 1 else 4000000)
        self.logger.info(f"{host.out_of_order} reads returned ahead of an earlier read, "
                         f"at most {host.max_outstanding} outstanding")
        assert host.out_of_order > 50, "host returns were not reordered"
        # One lane overlaps only the reads of its own queued units and descriptor blocks
        assert host.max_outstanding >= (8 if NUM_LANES > 1 else 2), \
            "list reads of different commands did not overlap"


@pyuvm.test()
class list_read_rate(WalkTest):
    """Outstanding list reads and segment rate of PRP and SGL commands at 400-cycle host reads."""

    seed = 121
    busy = 0.0

    async def body(self):
        rng, env, host, board = self.rng, self.env, self.env.host, self.board
        host.latency = (400, 400)
        units_per_cmd = 32
        cmds = []
        for index, tag in enumerate(self.layout.unique_tags(16)):
            if index % 2 == 0:
                # Chain a 128 KiB PRP list part way through
                cmd = self.command(tag=tag, lbads4k=True, host_meta=False,
                                   nlb=units_per_cmd - 1, offset=0,
                                   list_offset=PAGE - 8 * rng.randint(2, 30))
            else:
                # Describe 128 KiB in 4 KiB data blocks, eight to a segment list
                cmd = self.layout.sgl_command(tag, [PAGE] * units_per_cmd, 8,
                                              c2h=index % 4 == 1, lbads4k=True)
            cmds.append(cmd)
        await ctx_sent(env, cmds)
        start = get_sim_time("ns")
        waits = []
        # Interleave units of all commands, as the scheduler issues them
        for block in range(units_per_cmd):
            for cmd in cmds:
                waits.append(await send_unit(env, cmd, block, 1))
        for done in waits:
            await with_timeout(done.wait(), 2000000, "ns")
        cycles = int((get_sim_time("ns") - start) // CLOCK_NS)
        units = len(waits)
        per_unit = cycles / units
        self.logger.info(f"{units} units of 4 KiB ({board.segments_checked} segments) in "
                         f"{cycles} cycles: {per_unit:.1f} cycles per unit, "
                         f"{4096 / per_unit:.0f} bytes per cycle, {host.reads} list reads, "
                         f"at most {host.max_outstanding} outstanding")
        errors = env.errors()
        assert not errors, errors[0]
        assert board.units_checked == units and board.errors_checked == 0
        # A 4 KiB unit holds the host data path for 128 beats. Half of that per unit
        # keeps the walker out of the way of a 256-bit bus even with 400-cycle reads.
        assert per_unit <= 64, f"{per_unit:.1f} cycles per unit"
        # Every 400-cycle round trip must be shared by the reads of many commands
        assert host.max_outstanding >= 12, "list reads did not overlap"


@pyuvm.test()
class sgl_descriptor_count(WalkTest):
    """Units of 31, 32 and more data descriptors, from lists that cross block boundaries."""

    seed = 122

    async def body(self):
        rng, layout = self.rng, self.layout
        tags = iter(layout.unique_tags(40))
        cmds = []
        for _ in range(4):
            # Cover one 4 KiB unit with 31 and with 32 descriptors
            lengths = [128] * 30 + [256]
            rng.shuffle(lengths)
            cmds.append((layout.sgl_command(next(tags), lengths, rng.choice([31, 8, 5])), 0, True))
            cmds.append((layout.sgl_command(next(tags), [128] * 32, rng.choice([32, 7, 40])), 0,
                         True))
            # Use 16 descriptors in each of eight units
            cmds.append((layout.sgl_command(next(tags), [256] * 128, rng.choice([128, 50, 33])),
                         0, True))
            # Follow eight units of 16 descriptors with eight of 64
            lengths = [512] * 16 + [64] * 64 + [512] * 8
            cmds.append((layout.sgl_command(next(tags), lengths, rng.choice([80, 20])), 0, True))
        await self.run_all(cmds)
        board = self.board
        self.logger.info(f"{board.units_checked} units of up to 64 descriptors")
        assert board.errors_checked == 0, "a unit failed on its descriptor count"


def scatter_pieces(layout, count, c2h, total=4096):
    """Data blocks, bit buckets on reads and zero-length blocks covering total bytes."""
    rng = layout.rng
    lengths = layout.split(total, count)
    pieces = []
    for length in lengths:
        if rng.random() < 0.05:
            pieces.append((SGL_DATA, 0))
        kind = SGL_BUCKET if c2h and rng.random() < 0.3 else SGL_DATA
        pieces.append((kind, length))
    return pieces


@pyuvm.test()
class sgl_scatter(WalkTest):
    """4 KiB reads and writes scattered over 64 data blocks and over 4,096 one-byte blocks."""

    seed = 124

    async def body(self):
        layout, rng = self.layout, self.layout.rng
        tags = iter(layout.unique_tags(40))
        cmds = []
        for count in (64, 4096):
            for c2h in (False, True):
                for lbads4k in (True, False):
                    pieces = scatter_pieces(layout, count, c2h)
                    cmd = layout.scatter_command(next(tags), pieces, [1, 7, 33, 200], c2h,
                                                 lbads4k=lbads4k)
                    cmds.append((cmd, rng.randrange(8), True))
                    self.logger.info(f"{'read' if c2h else 'write'} of 4 KiB over {count} "
                                     f"blocks, {sum(1 for k, _ in pieces if k == SGL_BUCKET)} "
                                     f"bit buckets, {'4 KiB' if lbads4k else '512-byte'} blocks")
        # Carry the position across units, with separate metadata after each
        for c2h in (False, True):
            pieces = scatter_pieces(layout, 64 * 4, c2h, total=4 * 4096)
            cmd = layout.scatter_command(next(tags), pieces, [31, 64, 254], c2h, lbads4k=True,
                                         host_meta=True)
            cmds.append((cmd, 0, True))
        await self.run_all(cmds, limit_cycles=1000000)
        board = self.board
        self.logger.info(f"{board.units_checked} scattered units, {board.segments_checked} "
                         "segments")
        assert board.errors_checked == 0, "a scattered unit failed"
        assert board.segments_checked >= 2 * 4096, "the one-byte blocks were not walked"


@pyuvm.test()
class sgl_block_read_once(WalkTest):
    """Each descriptor block of a unit of 512 descriptors is read from the host once."""

    seed = 125

    async def body(self):
        layout, host = self.layout, self.env.host
        tags = layout.unique_tags(4)
        cmds = []
        watched = []
        for index, tag in enumerate(tags):
            c2h = index % 2 == 1
            cmd = layout.scatter_command(tag, scatter_pieces(layout, 512, c2h), [250], c2h,
                                         lbads4k=True)
            # Fail a descriptor's block on its second read, which must never happen
            qword = cmd.dptr1 + 16 * (200 + 8 * index)
            host.fail_once[qword] = 2
            watched.append(qword)
            cmds.append((cmd, 0, True))
        await self.run_all(cmds)
        self.logger.info(f"{host.reads} list reads, {host.failed_once} blocks read twice")
        assert host.failed_once == 0, "a descriptor block was read twice"
        assert all(host.fail_once.get(q) == 1 for q in watched), "a watched block was not read"
        assert self.board.errors_checked == 0, "a unit failed"


async def send_every_unit(env, cmds, limit_ns):
    """Issue every unit of every command at once, as the scheduler does once they are bound, and wait for them."""
    waits = []
    for cmd in cmds:
        for first_block, nblocks in cmd.units():
            waits.append(await send_unit(env, cmd, first_block, nblocks))
    for done in waits:
        await with_timeout(done.wait(), limit_ns, "ns")
    return len(waits)


async def run_failing_unit(test, cmd, limit):
    """Run a one-unit command alone and return the cycles until its closing segment."""
    env = test.env
    await ctx_sent(env, [cmd])
    start = get_sim_time("ns")
    done = await send_unit(env, cmd, 0, 1)
    try:
        await with_timeout(done.wait(), limit * CLOCK_NS, "ns")
    except SimTimeoutError:
        test.board.fail(f"tag {cmd.tag}: no answer within {limit} cycles")
        return limit
    return int((get_sim_time("ns") - start) // CLOCK_NS)


class FailingUnitTest(WalkTest):
    """4 KiB reads and writes over 64 descriptors that fail part way, each followed by a good one.

    The walker is idle before each command and loads the lowest free lane, so
    the command after a failed one runs on the failed command's lane.
    """

    limit = 3000
    expected = None

    def spoil(self, cmd):
        raise NotImplementedError

    async def body(self):
        layout, board = self.layout, self.board
        tags = iter(layout.unique_tags(8))
        for c2h in (True, False):
            for _ in range(2):
                pieces = [(SGL_DATA, 64)] * 64
                cmd = layout.scatter_command(next(tags), pieces, [64], c2h, lbads4k=True)
                self.spoil(cmd)
                errors, segments = board.errors_checked, board.segments_checked
                cycles = await run_failing_unit(self, cmd, self.limit)
                sent = board.segments_checked - segments
                self.logger.info(f"{'read' if c2h else 'write'} tag {cmd.tag}: answered in "
                                 f"{cycles} cycles after {sent} segments")
                assert board.errors_checked == errors + 1, "the unit did not fail"
                assert sent > 0, "no segment went out before the failure"
                good = layout.scatter_command(next(tags), pieces, [64], c2h, lbads4k=True)
                units = board.units_checked
                cycles = await run_failing_unit(self, good, self.limit)
                self.logger.info(f"next command tag {good.tag}: done in {cycles} cycles")
                assert board.units_checked == units + 1 and board.errors_checked == errors + 1, \
                    "the command after the failed one did not complete"
        assert await wait_idle(self.dut), "walker not idle after the failed units"
        errors = self.env.errors()
        assert not errors, errors[0]


@pyuvm.test()
class sgl_failed_block_read(FailingUnitTest):
    """The read of the second descriptor block fails: Data Transfer Error after the first block."""

    seed = 127

    def spoil(self, cmd):
        second = (cmd.dptr1 | (SGL_BLOCK_BYTES - 1)) + 1
        self.env.mem.bad.add(second + 8 * self.rng.randrange(4))


@pyuvm.test()
class sgl_invalid_type_mid_unit(FailingUnitTest):
    """The 41st descriptor has an invalid type: SGL Descriptor Type Invalid after 40 blocks."""

    seed = 128

    def spoil(self, cmd):
        addr = cmd.dptr1 + 16 * 40
        self.layout.write_desc(addr, self.rng.choice([0x6, 0xE]), 64, self.rng.getrandbits(48))


@pyuvm.test()
class sgl_empty_run_bound(WalkTest):
    """A segment that points to itself fails, a long run of empty descriptors under the bound passes."""

    seed = 129

    async def body(self):
        layout, board = self.layout, self.board
        tags = iter(layout.unique_tags(8))
        cmds = []
        for c2h in (True, False):
            # Loop one Segment descriptor onto itself
            cmd = layout.scatter_command(next(tags), [(SGL_DATA, 4096)], [1], c2h, lbads4k=True)
            loop = layout.new_page() + 16 * self.rng.randrange(200)
            layout.write_desc(loop, SGL_SEGMENT, 16, loop)
            cmd.dptr1, cmd.dptr2 = loop, 16 | (SGL_SEGMENT << 60)
            cmds.append((cmd, 0, True))
            # Skip 1,000 and 1,100 zero-length data blocks, with segment descriptors between
            for empty in (1000, 1100):
                pieces = [(SGL_DATA, 0)] * empty + [(SGL_DATA, 4096)]
                cmd = layout.scatter_command(next(tags), pieces, [250], c2h, lbads4k=True)
                cmds.append((cmd, 0, True))
        await self.run_all(cmds, limit_cycles=200000)
        self.logger.info(f"{board.errors_checked} of {len(cmds)} commands failed")
        assert board.errors_checked == 4, "a run of empty descriptors was not bounded as specified"


@pyuvm.test()
class prp_chain_pointer_read_error(WalkTest):
    """A failed read of a PRP chain pointer fails its unit and every later unit already issued."""

    seed = 130

    async def body(self):
        rng, env, layout, board = self.rng, self.env, self.layout, self.board
        cmds = []
        for tag in layout.unique_tags(6):
            cmd = self.command(tag=tag, lbads4k=True, host_meta=False, nlb=11, offset=0,
                               c2h=rng.random() < 0.5,
                               list_offset=PAGE - 8 * rng.randint(2, 6))
            _, pointers = cmd.layout
            env.mem.bad.add(pointers[0])
            cmds.append(cmd)
        await ctx_sent(env, cmds)
        units = await send_every_unit(env, cmds, 200000)
        self.logger.info(f"{board.units_checked} units, {board.errors_checked} failed")
        assert board.units_checked == units
        assert board.errors_checked > len(cmds), "units after the failed pointer did not fail"
        assert await wait_idle(self.dut), "walker not idle"
        errors = env.errors()
        assert not errors, errors[0]


@pyuvm.test()
class sgl_small_descriptor_rate(WalkTest):
    """Unit rate of 4 KiB units of 64 data blocks of 64 bytes at 400-cycle host reads."""

    seed = 126
    busy = 0.0

    async def body(self):
        env, host, board, layout = self.env, self.env.host, self.board, self.layout
        host.latency = (400, 400)
        units_per_cmd = 8
        cmds = []
        for index, tag in enumerate(layout.unique_tags(16)):
            pieces = [(SGL_DATA, 64)] * (64 * units_per_cmd)
            cmds.append(layout.scatter_command(tag, pieces, [63], index % 2 == 1, lbads4k=True))
        await ctx_sent(env, cmds)
        start = get_sim_time("ns")
        waits = []
        sent_at = []
        for block in range(units_per_cmd):
            for cmd in cmds:
                waits.append(await send_unit(env, cmd, block, 1))
                sent_at.append(get_sim_time("ns"))
        done_at = []
        for done in waits:
            await with_timeout(done.wait(), 4000000, "ns")
            done_at.append(get_sim_time("ns"))
        cycles = int((get_sim_time("ns") - start) // CLOCK_NS)
        units = len(waits)
        per_unit = cycles / units
        # Time from a unit's request to its answer, in order, bounds what a lane can overlap
        spans = [(end - begin) / CLOCK_NS for begin, end in zip(sent_at, done_at)]
        self.logger.info(f"request to answer: {sum(spans) / len(spans):.0f} cycles on average, "
                         f"{min(spans):.0f} at least")
        self.logger.info(f"{units} units of 64 descriptors ({board.segments_checked} segments) in "
                         f"{cycles} cycles: {per_unit:.1f} cycles per unit, "
                         f"{board.segments_checked / cycles:.2f} segments per cycle, "
                         f"{host.reads} list reads, at most {host.max_outstanding} outstanding")
        errors = env.errors()
        assert not errors, errors[0]
        assert board.units_checked == units and board.errors_checked == 0
        # A 4 KiB unit is 128 beats on the host data path, which moves one beat a cycle
        assert per_unit <= 128, f"{per_unit:.1f} cycles per unit, more than 128"


@pyuvm.test()
class sgl_metadata_between_prp_units(WalkTest):
    """Separate metadata of SGL writes over small data blocks, with PRP units between them.

    Units of the two kinds alternate, so with one lane each SGL unit's
    metadata extent meets the reservation of the PRP unit loaded after it.
    """

    seed = 132

    async def body(self):
        env, layout, rng, board = self.env, self.layout, self.rng, self.board
        # Hold the segment port back, so the extent FIFO stays full across the change of command
        env.agents["seg"].driver.busy = 0.9
        units_per_cmd = 4
        tags = iter(layout.unique_tags(16))
        cmds = []
        for _ in range(8):
            lengths = layout.split(units_per_cmd * PAGE, 12 * units_per_cmd, 8)
            cmds.append(layout.scatter_command(next(tags), [(SGL_DATA, n) for n in lengths],
                                               [63], False, lbads4k=True, host_meta=True))
            cmds.append(self.command(tag=next(tags), lbads4k=False, host_meta=False,
                                     nlb=8 * units_per_cmd - 1, c2h=False,
                                     offset=rng.choice([0, 512 * rng.randrange(1, 8)])))
        await ctx_sent(env, cmds)

        # Alternate the units of SGL and PRP commands
        waits = []
        for index in range(units_per_cmd):
            for cmd in cmds:
                first_block, nblocks = cmd.units()[index]
                waits.append(await send_unit(env, cmd, first_block, nblocks))
        for done in waits:
            await with_timeout(done.wait(), 1000000, "ns")
        self.logger.info(f"{board.units_checked} units ({board.segments_checked} segments), "
                         "SGL units with separate metadata between PRP units")
        assert await wait_idle(self.dut), "walker not idle"
        errors = env.errors()
        assert not errors, errors[0]
        assert board.units_checked == len(waits) and board.errors_checked == 0


@pyuvm.test()
class sgl_list_read_error_later_units(WalkTest):
    """A failed SGL list read fails its unit and every later unit already issued.

    Each Read has four units, all issued at once as the scheduler issues bound
    units. The first or the second segment list, of 1 KiB or of 64-byte data
    blocks, is answered with an error. Good commands follow the failed ones.
    """

    seed = 133

    async def body(self):
        rng, env, layout, board = self.rng, self.env, self.layout, self.board
        tags = iter(layout.unique_tags(16))
        cmds = []
        for length, per_list in ((1024, 4), (64, 63)):
            for bad_list in (0, 1):
                pieces = [(SGL_DATA, length)] * (4 * PAGE // length)
                cmd = layout.scatter_command(next(tags), pieces, [per_list], True, lbads4k=True)
                # Find the second list through the Segment descriptor that ends the first
                lists = (cmd.dptr1, env.mem.read_qword(cmd.dptr1 + 16 * per_list))
                bad = lists[bad_list] + 16 * rng.randrange(per_list) + 8 * rng.randrange(2)
                env.mem.bad.add(bad)
                cmds.append(cmd)

        # Count the failing units from the model, every one with Data Transfer Error
        failing = 0
        for cmd in cmds:
            prev_pages, poisoned = set(), False
            for first_block, nblocks in cmd.units():
                if not poisoned:
                    status, _, prev_pages, poisoned = expect_unit(cmd, env.mem, first_block,
                                                                  nblocks, prev_pages, True)
                    assert status in (ST_SUCCESS, ST_DATA_XFER_ERROR), f"status {status:#x}"
                failing += int(poisoned)
        assert failing >= 2 * len(cmds), "later units of a failed command were not exercised"
        await ctx_sent(env, cmds)

        units = await send_every_unit(env, cmds, 400000)
        self.logger.info(f"{board.units_checked} units, {board.errors_checked} failed, "
                         f"{failing} expected to fail")
        assert board.units_checked == units and board.errors_checked == failing

        # Run good commands after the failed ones
        good = [(self.command(tag=next(tags), sgl=True, c2h=True, lbads4k=True, nlb=3), 0, True)
                for _ in range(4)]
        await self.run_all(good)
        assert board.errors_checked == failing, "a command after the failed ones failed"
