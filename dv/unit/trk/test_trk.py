"""Allocation tracker testbench: cocotb tests and the pytest entry."""

import os
import random
from pathlib import Path

import cocotb
from cocotb.triggers import with_timeout
import pyuvm
from pyuvm import ConfigDB, uvm_test

from trk_env import L0_OFFSET, LINE_BYTES, TrkConfig, TrkUvmEnv
from trk_model import (BE_DEALLOC, BE_FLUSH, BE_READ, BE_WRITE, DMRL, DMRSL, DMSL_HI,
                       DMSL_LO, DSM_CONFLICT, DSM_CTRL, DSM_READ_ONLY, DSM_SIZE_LIMIT,
                       FMT_BAD_NAMESPACE, FMT_BUSY, FMT_CTRL, FMT_NLB_HI, FMT_NLB_LO,
                       FMT_NSWR, FMT_OK, ns_write_refused,
                       FMT_OUTSIDE, FMT_SLBA_HI, FMT_SLBA_LO, FMT_STATUS, NS_TABLE,
                       LBA_RANGE, SUCCESS, TRK_CTRL, DRAM_WRITE_RETRIES, TRK_FLUSH, TRK_LOOKUP, TRK_MARK,
                       TRK_READ, TRK_STATUS, DRAM_FAIL_LINES, FAIL_LINE_BASE, FAIL_OVERFLOW,
                       FAIL_STATUS, TRK_FATAL, TRK_RELOAD_BUSY, TRK_RELOAD_REFUSED, AllocModel, Limits, Range, dsm_evaluate,
                       format_evaluate, ro_addr, rule_mask_addr, rule_value_addr)


NSZE_MAX = (1 << 40) - 1
SEED_OFFSET = int(os.environ.get("TRK_SEED", "0"))


def log(dut, text):
    dut._log.info(text)


async def write_blocks(env, model, start, end, step=8):
    """Mark [start, end) unit by unit, a few operations in flight at a time."""
    pending = []
    for glba in range(start, end, step):
        n = min(step, end - glba)
        pending.append(env.send_op(TRK_MARK, glba, n))
        model.mark(glba, n)
        if len(pending) == 8:
            for event, _ in pending:
                await event.wait()
            pending = []
    for event, _ in pending:
        await event.wait()


async def cold_restart(env):
    """Hard reset with DRAM kept, then RELOAD, so every line is a miss."""
    await env.hard_reset()
    await env.cfg_write(0x200, 0)
    await env.cfg_write(TRK_CTRL, 1)
    for _ in range(100):
        if not await env.cfg_read(TRK_STATUS) & 1:
            return
        await env.wait(20)
    raise AssertionError("reload did not finish")


async def program_limits(env, limits):
    await env.cfg_write(DMRL, limits.dmrl)
    await env.cfg_write(DMRSL, limits.dmrsl)
    await env.cfg_write(DMSL_LO, limits.dmsl & 0xFFFFFFFF)
    await env.cfg_write(DMSL_HI, limits.dmsl >> 32)
    await env.cfg_write(DSM_CTRL, int(limits.variants))
    for i in range(16):
        mask, value = limits.rules[i] if i < len(limits.rules) else (0, 0)
        await env.cfg_write(rule_mask_addr(i), mask)
        await env.cfg_write(rule_value_addr(i), value)
    for j in range(8):
        start, end = limits.read_only[j] if j < len(limits.read_only) else (0, 0)
        await env.cfg_write(ro_addr(j), start & 0xFFFFFFFF)
        await env.cfg_write(ro_addr(j) + 4, start >> 32)
        await env.cfg_write(ro_addr(j) + 8, end & 0xFFFFFFFF)
        await env.cfg_write(ro_addr(j) + 12, end >> 32)


async def check_lookups(env, model, blocks, what):
    """Look up every 8-block unit that holds one of the blocks and compare."""
    units = sorted({b // 8 for b in blocks})
    pending = []
    for unit in units:
        pending.append((unit, env.send_op(TRK_LOOKUP, unit * 8, 8)))
        if len(pending) == 4:
            await settle(env, model, pending, what)
            pending = []
    await settle(env, model, pending, what)


async def settle(env, model, pending, what):
    for unit, (event, answer) in pending:
        await event.wait()
        expect = model.lookup(unit * 8, 8)
        assert answer["dealloc"] == expect, (
            f"{what}: unit at {unit * 8} reads {answer['dealloc']:08b}, model {expect:08b}")


async def run_dsm(env, model, tag, ranges, limits, ad=1, base=0, nsze=NSZE_MAX, slot=3):
    status, processed = dsm_evaluate(ranges, limits, nsze, base, ad)
    before_hints = len(env.hints)
    before_deallocs = len(env.dealloc_requests())
    result = await env.dsm(tag, slot, ranges, ad=ad, base=base, nsze=nsze)
    assert result["status"] == status, f"DSM {tag}: status {result['status']}, model {status}"
    hints = env.hints[before_hints:]
    deallocs = env.dealloc_requests()[before_deallocs:]
    assert [(h["slba"], h["nlb"], h["cattr"]) for h in hints] == \
        [(slba, clip, cattr) for _, slba, clip, cattr in processed], f"DSM {tag}: hint records"
    expect_deallocs = [(base + slba, clip) for _, slba, clip, _ in processed] if ad else []
    assert [(d["glba"], d["nblocks"]) for d in deallocs] == expect_deallocs, \
        f"DSM {tag}: deallocate requests"
    if ad:
        for _, slba, clip, _ in processed:
            model.deallocate(base + slba, clip)
    return result, processed


# Test length limit, 150,000 cycles of the 10 ns testbench clock
WATCHDOG_NS = 1_500_000


class TrkTest(uvm_test):
    """Tracker harness from the configuration database, base registers, then the body."""

    config = {}

    def build_phase(self):
        ConfigDB().set(None, "*", "TRK_CFG", TrkConfig(**self.config))
        self.env = TrkUvmEnv("env", self)
        self.failure = None

    async def run_phase(self):
        self.raise_objection()
        try:
            env = self.env.harness
            await env.start()
            await env.cfg_write(0x200, 0)
            await env.cfg_write(0x204, 0)
            await program_limits(env, Limits())
            # Cycle watchdog: the longest test needs under 70,000 cycles
            await with_timeout(self.body(cocotb.top, env), WATCHDOG_NS, "ns")
            assert not env.dram.hold_violations, \
                f"AW or W offer dropped or changed before its handshake: {env.dram.hold_violations[:4]}"
        except Exception as error:
            self.failure = error
            self.logger.exception("test body failed")
        finally:
            self.drop_objection()

    async def body(self, dut, env):
        raise NotImplementedError

    def check_phase(self):
        if self.failure is not None:
            raise self.failure


@pyuvm.test()
class RegistersTest(TrkTest):
    """Every register reads back what was written."""

    config = dict(seed=11)

    async def body(self, dut, env):
        rng = random.Random(11)
        regs = [0x200, 0x204, 0x208, 0x20C, 0x210, 0x214, 0x218]
        regs += [0x240 + 4 * i for i in range(32)] + [0x300 + 4 * i for i in range(32)]
        widths = {0x204: 8, 0x208: 8, 0x218: 1}
        for addr in regs:
            if addr >= 0x300:
                width = 32 if addr % 8 == 0 else 4
            else:
                width = widths.get(addr, 32)
            value = rng.getrandbits(width)
            await env.cfg_write(addr, value)
            got = await env.cfg_read(addr)
            assert got == value, f"register {addr:#x}: wrote {value:#x}, read {got:#x}"
        status = await env.cfg_read(TRK_STATUS)
        assert status == 0, f"TRK_STATUS {status:#x} after reset"
        log(dut, f"{len(regs)} registers checked")


@pyuvm.test()
class LookupMarkTest(TrkTest):
    """Unwritten blocks read deallocated, marked blocks read written."""

    config = dict(seed=12)

    async def body(self, dut, env):
        model = AllocModel()
        await check_lookups(env, model, [0, 8, 1000], "cold")
        for glba, n in [(0, 8), (10, 3), (1000, 2), (70000, 8), (1 << 30, 5)]:
            answer = await env.op(TRK_MARK, glba, n)
            assert answer["op"] == TRK_MARK
            model.mark(glba, n)
            log(dut, f"mark {glba}+{n} answered in {answer['cycle'] - answer['sent']} cycles")
        await check_lookups(env, model, [0, 8, 10, 1000, 70000, 1 << 30], "after marks")
        answer = await env.op(TRK_FLUSH, 0, 0, slot=5)
        assert answer["op"] == TRK_FLUSH and env.be_log[-1]["op"] == BE_FLUSH
        assert env.be_log[-1]["slot"] == 5
        answer = await env.op(TRK_READ, 16, 8, slot=9)
        assert answer["slot"] == 9
        reads = [r for r in env.be_log if r["op"] == BE_READ]
        assert len(reads) == 1 and reads[0]["glba"] == 16 and reads[0]["slot"] == 9
        writes = [(r["glba"], r["nblocks"]) for r in env.be_log if r["op"] == BE_WRITE]
        assert writes == [(0, 8), (10, 3), (1000, 2), (70000, 8), (1 << 30, 5)]
        for glba in [0, 10, 1000, 70000, 1 << 30]:
            assert env.dram.block_written(0, glba), f"block {glba} not written through to DRAM"


@pyuvm.test()
class DsmWorkedExamplesTest(TrkTest):
    """DMRL 5, DMRSL 100 and DMSL 200 with the support-variants bit set and clear."""

    config = dict(seed=13)

    async def body(self, dut, env):
        model = AllocModel()
        tag = 1
        cases = [
            ("DMRL 5", Limits(dmrl=5), [Range(0, 10, 100 * i) for i in range(7)]),
            ("DMRSL 100", Limits(dmrsl=100), [Range(0, 150, 200)]),
            ("DMSL 200", Limits(dmsl=200), [Range(0, 120, 1000), Range(0, 100, 2000)]),
        ]
        for name, limits, ranges in cases:
            for variants in (True, False):
                limits.variants = variants
                await program_limits(env, limits)
                for r in ranges:
                    for b in range(r.slba, r.slba + r.nlb, 8):
                        await env.op(TRK_MARK, b, min(8, r.slba + r.nlb - b))
                        model.mark(b, min(8, r.slba + r.nlb - b))
                result, processed = await run_dsm(env, model, tag, ranges, limits)
                tag += 1
                clipped = [(i, clip) for i, _, clip, _ in processed]
                log(dut, f"{name} variants={int(variants)}: status {result['status']}, "
                         f"processed {clipped}")
                blocks = [b for r in ranges for b in range(r.slba, r.slba + r.nlb)]
                await check_lookups(env, model, blocks, name)
        # The reference's figures
        _, processed = dsm_evaluate([Range(0, 150, 200)], Limits(dmrsl=100, variants=True), NSZE_MAX,
                                    0, 1)
        assert processed[0][2] == 100
        _, processed = dsm_evaluate([Range(0, 120, 0), Range(0, 100, 500)],
                                    Limits(dmsl=200, variants=True), NSZE_MAX, 0, 1)
        assert [p[2] for p in processed] == [120, 80]


@pyuvm.test()
class DsmFailuresTest(TrkTest):
    """83h, LBA Out of Range, 80h and 82h fail the command and touch no range."""

    config = dict(seed=14)

    async def body(self, dut, env):
        model = AllocModel()
        await write_blocks(env, model, 0, 4096)
        deallocs_before = len(env.dealloc_requests())
        hints_before = len(env.hints)
        cases = [
            ("83h", Limits(dmrsl=16), [Range(0, 8, 0), Range(0, 40, 100)], 1, NSZE_MAX),
            ("LBA range", Limits(), [Range(0, 8, 0), Range(0, 40, 4090)], 1, 4096),
            ("80h", Limits(rules=[(0x0F, 0x03)]), [Range(0, 8, 0), Range(0x13, 8, 64)], 1, NSZE_MAX),
            ("82h", Limits(read_only=[(1000, 1010)]), [Range(0, 8, 0), Range(0, 8, 1005)], 1,
             NSZE_MAX),
        ]
        tag = 20
        for name, limits, ranges, ad, nsze in cases:
            await program_limits(env, limits)
            result, _ = await run_dsm(env, model, tag, ranges, limits, ad=ad, nsze=nsze)
            tag += 1
            log(dut, f"{name}: status {result['status']}")
            assert result["status"] != SUCCESS
        assert len(env.dealloc_requests()) == deallocs_before, "a failed DSM touched a range"
        assert len(env.hints) == hints_before, "a failed DSM wrote hint records"
        assert await env.table_used() == 0
        await check_lookups(env, model, list(range(0, 4096, 8)), "after failed DSMs")
        # 82h applies only with AD set
        limits = Limits(read_only=[(1000, 1010)])
        await program_limits(env, limits)
        result, _ = await run_dsm(env, model, tag, [Range(0, 8, 1005)], limits, ad=0)
        assert result["status"] == SUCCESS
        assert env.hints[-1]["ad"] == 0


async def random_mix(dut, env, rng, pick_start, batches, label):
    """Batches of concurrent operations on disjoint blocks, checked against the model."""
    model = AllocModel()
    limits = Limits()
    tag = 100
    touched = set()
    for batch in range(batches):
        used = set()
        events = []
        marks = []

        def free(start, length):
            return not any(b in used for b in range(start, start + length))

        # One DSM job per batch on blocks no other operation of the batch touches
        dsm_event = None
        if rng.random() < 0.6:
            ranges = []
            for _ in range(rng.randint(1, 12)):
                start = pick_start()
                length = rng.randint(0, 64)
                if free(start, length):
                    ranges.append(Range(rng.getrandbits(8) & 0x0F, length, start))
                    used.update(range(start, start + length))
            if ranges:
                _, processed = dsm_evaluate(ranges, limits, NSZE_MAX, 0, 1)
                dsm_event = (env.send_dsm(tag, 5, ranges), processed)
                tag = (tag + 1) % 4096
        for _ in range(rng.randint(4, 16)):
            glba = pick_start()
            n = rng.randint(1, 8 - glba % 8)
            if not free(glba, n):
                continue
            used.update(range(glba, glba + n))
            kind = rng.choice([TRK_LOOKUP, TRK_LOOKUP, TRK_MARK])
            event = env.send_op(kind, glba, n)
            if kind == TRK_MARK:
                marks.append((glba, n))
            else:
                events.append((glba, n, model.lookup(glba, n), event))
        touched |= used
        for glba, n, expect, (event, answer) in events:
            await event.wait()
            assert answer["dealloc"] == expect, (
                f"{label} batch {batch}: lookup {glba}+{n} reads {answer['dealloc']:08b}, "
                f"model {expect:08b}")
        await env.idle()
        for glba, n in marks:
            model.mark(glba, n)
        if dsm_event:
            (event, result), processed = dsm_event
            await event.wait()
            assert result["status"] == SUCCESS
            for _, slba, clip, _ in processed:
                model.deallocate(slba, clip)
        if batch % 10 == 9:
            log(dut, f"{label} batch {batch + 1}: {len(model.written)} blocks written, "
                     f"{await env.table_used()} entries pending")
    units = sorted({b - b % 8 for b in touched})
    await check_lookups(env, model, units, f"{label} before drain")
    await env.drain_table()
    await check_lookups(env, model, units, f"{label} after walker")
    for block in touched:
        assert (block in env.ftl.has_data) == (block in model.written), \
            f"back end and model disagree on block {block}"
    # Drain flush writes every dirty line back, so DRAM then equals the model
    answer = await env.op(TRK_FLUSH, 0, 0, drain=1)
    assert answer["op"] == TRK_FLUSH
    assert env.be_log[-1]["op"] == BE_FLUSH
    for block in touched:
        assert env.dram.block_written(0, block) == (block in model.written), \
            f"DRAM bitmap disagrees at block {block}"
    log(dut, f"{label}: {len(touched)} blocks checked, DRAM reads {env.dram.reads}, "
             f"writes {env.dram.writes}, reads outstanding at most {env.dram.max_outstanding}")


@pyuvm.test()
class RandomMixTest(TrkTest):
    """Random inserts, lookups, marks and walker steps on a small index space."""

    config = dict(seed=15 + SEED_OFFSET)

    async def body(self, dut, env):
        rng = random.Random(15 + SEED_OFFSET)
        await random_mix(dut, env, rng, lambda: rng.randrange(4096 - 64), 60, "narrow")


@pyuvm.test()
class RandomMixWideTest(TrkTest):
    """The same mix over 600 lines spread across the index, so lines are evicted."""

    config = dict(seed=24 + SEED_OFFSET, dram_busy=20)

    async def body(self, dut, env):
        rng = random.Random(24 + SEED_OFFSET)
        lines = [rng.randrange(1 << 27) for _ in range(600)]
        await random_mix(dut, env, rng, lambda: rng.choice(lines) * 256 + rng.randrange(192), 80,
                         "wide")


@pyuvm.test()
class LookupBurstTest(TrkTest):
    """A burst of 128 lookups over cold lines, with its drain time."""

    config = dict(seed=16, busy=0)

    async def body(self, dut, env):
        rng = random.Random(16)
        model = AllocModel()
        targets = [rng.randrange(1 << 20) * 256 for _ in range(64)]
        for t in targets[:32]:
            await env.op(TRK_MARK, t, 8)
            model.mark(t, 8)
        # Start from a cold cache with level 3 reloaded
        await cold_restart(env)
        env.dram.max_outstanding = 0
        start = env.cycle
        pending = [(t, env.send_op(TRK_LOOKUP, t + 8 * (i % 2), 8))
                   for i, t in enumerate(targets + targets)]
        for t, (event, answer) in pending:
            await event.wait()
        drain = env.cycle - start
        for i, (t, (event, answer)) in enumerate(pending):
            glba = t + 8 * (i % 2)
            assert answer["dealloc"] == model.lookup(glba, 8), f"lookup {glba}"
        log(dut, f"128 lookups drained in {drain} cycles, DRAM reads outstanding at most "
                 f"{env.dram.max_outstanding}")
        assert drain <= BURST_BOUND, f"burst drained in {drain} cycles, bound {BURST_BOUND}"


@pyuvm.test()
class Dsm256MaxTest(TrkTest):
    """A 256-range deallocate at maximum lengths on an empty table."""

    config = dict(seed=17, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        env.enable = 0
        ranges = [Range(0, 0xFFFFFFFF, i << 32) for i in range(15)]
        ranges += [Range(0, 0xFFFFFF, (15 << 32) + (i << 24)) for i in range(241)]
        result, processed = await run_dsm(env, model, 7, ranges, Limits(), nsze=1 << 36)
        cycles = result["cycle"] - result["sent"]
        log(dut, f"256-range deallocate: {cycles} cycles from job to done, "
                 f"{await env.table_used()} entries")
        assert len(processed) == 256
        assert cycles <= 800, f"256-range deallocate took {cycles} cycles"
        answer = await env.op(TRK_LOOKUP, 5 << 32, 8)
        assert answer["dealloc"] == 0xFF

        # A second job right behind waits for the walker to free entries
        env.enable = 1
        ranges2 = [Range(0, 0xFFFFFFFF - 7 * i, (i << 32) + 3 + i) for i in range(15)]
        ranges2 += [Range(0, 0xFFFFF0, (15 << 32) + (i << 24) + 5) for i in range(241)]
        result2, _ = await run_dsm(env, model, 8, ranges2, Limits(), nsze=1 << 36)
        log(dut, f"second 256-range deallocate behind a full table: "
                 f"{result2['cycle'] - result2['sent']} cycles from job to done")
        answer = await env.op(TRK_LOOKUP, (3 << 32) + 64, 8)
        assert answer["dealloc"] == 0xFF


@pyuvm.test()
class FullTableWriteTest(TrkTest):
    """A write into the middle of a pending range waits for one retirement."""

    config = dict(seed=18)

    async def body(self, dut, env):
        model = AllocModel()
        await write_blocks(env, model, 0, 256 * 64)
        env.enable = 0
        ranges = [Range(0, 40 + (i % 7), i * 64) for i in range(256)]
        await run_dsm(env, model, 8, ranges, Limits())
        used = await env.table_used()
        assert used == 256, f"table holds {used} entries"
        env.enable = 1
        start = env.cycle
        answer = await env.op(TRK_MARK, 100 * 64 + 16, 4)
        model.mark(100 * 64 + 16, 4)
        log(dut, f"write into a pending range with the table full: {env.cycle - start} cycles")
        # A second DSM needs the walker as well
        ranges2 = [Range(0, 8, 256 * 64 + i * 16) for i in range(4)]
        result, _ = await run_dsm(env, model, 9, ranges2, Limits())
        log(dut, f"insert into a full table: {result['cycle'] - result['sent']} cycles")
        await check_lookups(env, model, range(0, 256 * 64 + 64, 8), "full table")
        assert answer["op"] == TRK_MARK


@pyuvm.test()
class OverlapOneFreeTest(TrkTest):
    """255 nested entries, one free entry, and a write inside all of them."""

    config = dict(seed=19)

    async def body(self, dut, env):
        model = AllocModel()
        center = 4096
        await write_blocks(env, model, center - 256, center + 256)
        env.enable = 0
        ranges = [Range(0, 2 * k, center - k) for k in range(1, 256)]
        await run_dsm(env, model, 10, ranges, Limits())
        assert await env.table_used() == 255
        answer = await env.op(TRK_MARK, center, 1)
        model.mark(center, 1)
        assert answer["op"] == TRK_MARK
        assert await env.table_used() == 256
        await check_lookups(env, model, range(center - 256, center + 256, 8), "nested split")
        env.enable = 1
        await env.drain_table()
        await check_lookups(env, model, range(center - 256, center + 256, 8), "nested after walker")


@pyuvm.test()
class HardResetTest(TrkTest):
    """Hard reset after a deallocate and a write into its range, then RELOAD."""

    config = dict(seed=20)

    async def body(self, dut, env):
        model = AllocModel()
        await write_blocks(env, model, 0, 1024)
        env.enable = 0
        await run_dsm(env, model, 11, [Range(0, 512, 256)], Limits())
        await env.op(TRK_MARK, 500, 4)
        model.mark(500, 4)
        await cold_restart(env)
        env.enable = 1
        units = list(range(0, 2048, 8))
        pending = [(u, env.send_op(TRK_LOOKUP, u, 8)) for u in units]
        for u, (event, answer) in pending:
            await event.wait()
            for i in range(8):
                block = u + i
                dealloc = (answer["dealloc"] >> i) & 1
                if block in model.written:
                    assert not dealloc, f"written block {block} reads deallocated after reset"
                if block >= 1024:
                    assert dealloc, f"never written block {block} reads written after reset"
        log(dut, "written blocks survive the hard reset, unwritten blocks read deallocated")


@pyuvm.test()
class DramEventsTest(TrkTest):
    """Stale responses are dropped, and bitmap DRAM errors are reported with a record."""

    config = dict(seed=21)

    async def body(self, dut, env):
        env.dram.inject_stale_read(33)
        await env.wait(20)
        assert env.events["stale_dram_rsp"] == 1
        model = AllocModel()
        await write_blocks(env, model, 1 << 20, (1 << 20) + 16)
        await cold_restart(env)

        # A failed line read makes the line read as written, so the back end decides
        line0 = 0x0400_0000 + ((1 << 20) >> 8) * 32
        env.dram.error_lines.add(line0)
        answer = await env.op(TRK_LOOKUP, (1 << 20) + 8, 8)
        assert env.events["dram_err"] == 1, f"events {env.events}"
        assert answer["dealloc"] == 0 and answer["err"] == 0
        await env.wait(20)
        assert len(env.err_records) == 1, f"records {env.err_records}"
        record = env.err_records[0]
        assert (record["status"]["sct"], record["status"]["sc"]) == (2, 0x81)
        assert record["lba"] == line0 and record["sqid"] == 0xFF and record["cid"] == 0xFFFF
        env.dram.error_lines.clear()

        # A write-through that fails on every attempt still answers the mark, with one write
        # fault record once the retries run out
        glba = (1 << 21) + 40
        line1 = 0x0400_0000 + (glba >> 8) * 32
        env.dram.write_error_lines.add(line1)
        answer = await env.op(TRK_MARK, glba, 4)
        model.mark(glba, 4)
        assert answer["op"] == TRK_MARK and answer["err"] == 0
        await env.wait(20)
        assert env.events["dram_err"] == 2 + DRAM_WRITE_RETRIES, f"events {env.events}"
        assert len(env.err_records) == 2, f"records {env.err_records}"
        record = env.err_records[1]
        assert (record["status"]["sct"], record["status"]["sc"]) == (2, 0x80)
        assert record["lba"] == line1
        env.dram.write_error_lines.clear()
        # The cache copy still holds the write
        assert (await env.op(TRK_LOOKUP, glba, 8))["dealloc"] == model.lookup(glba, 8)

        # Several lookups on a failed line all answer written
        await cold_restart(env)
        env.dram.error_lines.add(line0)
        pending = [env.send_op(TRK_LOOKUP, (1 << 20) + 8 * k, 8) for k in range(16)]
        for event, answer in pending:
            await event.wait()
            assert answer["dealloc"] == 0
        env.dram.error_lines.clear()
        await env.wait(20)
        assert env.err_records[-1]["lba"] == line0
        log(dut, f"events {env.events}, {len(env.err_records)} error records")


@pyuvm.test()
class ResetMidTrafficTest(TrkTest):
    """Hard reset with operations and a DSM in flight, then traffic in the first cycle."""

    config = dict(seed=22)

    async def body(self, dut, env):
        rng = random.Random(22)
        model = AllocModel()
        await write_blocks(env, model, 0, 512)
        acked = set(model.written)
        env.send_dsm(30, 4, [Range(0, 64, 1000 + 128 * i) for i in range(40)])
        for _ in range(24):
            env.send_op(rng.choice([TRK_LOOKUP, TRK_MARK, TRK_READ]), 2048 + 8 * rng.randrange(64), 8)
        await env.wait(150)
        env.rsp_wait.clear()
        env.dsm_wait.clear()
        env.dut.rst_n.value = 0
        env.dram.stop()
        env.ops.clear()
        env.cur_op = None
        env.cur_dsm = None
        env.op_sent = False
        env.dsm_sent = False
        env.drd_returns.clear()
        await env.wait(3)
        env.dram.start()
        env.dut.rst_n.value = 1
        # Every port accepts in the first cycle after reset
        await env.wait(1)
        assert int(dut.o_op_ready.value) == 1 and int(dut.o_dsm_ready.value) == 1
        assert int(dut.o_be_req_valid.value) == 0 and int(dut.o_rsp_valid.value) == 0
        await env.cfg_write(0x200, 0)
        await env.cfg_write(TRK_CTRL, 1)
        while await env.cfg_read(TRK_STATUS) & 1:
            await env.wait(20)
        pending = [(u, env.send_op(TRK_LOOKUP, u, 8)) for u in range(0, 512, 8)]
        for u, (event, answer) in pending:
            await event.wait()
            assert answer["dealloc"] == 0, f"acknowledged write at {u} lost in the reset"
        assert all(b in acked for b in range(512))
        await env.idle()
        log(dut, "acknowledged writes survive a reset in mid-traffic")


@pyuvm.test()
class MissConcurrencyTest(TrkTest):
    """Lookups over 32 cold lines, reporting how many DRAM reads overlap."""

    config = dict(seed=23, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        lines = [(i * 977 + 13) * 256 for i in range(32)]
        for glba in lines:
            await env.op(TRK_MARK, glba, 8)
            model.mark(glba, 8)
        await cold_restart(env)
        env.dram.max_outstanding = 0
        start = env.cycle
        pending = [(glba, env.send_op(TRK_LOOKUP, glba, 8)) for glba in lines]
        for glba, (event, answer) in pending:
            await event.wait()
            assert answer["dealloc"] == model.lookup(glba, 8)
        log(dut, f"32 cold lookups took {env.cycle - start} cycles, DRAM reads outstanding at most "
                 f"{env.dram.max_outstanding}")

        # Slow DRAM so that every miss identifier is in use at once
        lines = [(1 << 16) + i * 256 for i in range(64)]
        for glba in lines[::2]:
            await env.op(TRK_MARK, glba, 4)
            model.mark(glba, 4)
        await cold_restart(env)
        await env.op(TRK_LOOKUP, (1 << 16) + 200 * 256, 8)
        env.dram.latency = 300
        env.dram.max_outstanding = 0
        start = env.cycle
        pending = [(glba, env.send_op(TRK_LOOKUP, glba, 8)) for glba in lines]
        for glba, (event, answer) in pending:
            await event.wait()
            assert answer["dealloc"] == model.lookup(glba, 8), f"lookup {glba}"
        log(dut, f"64 lookups with 300-cycle DRAM took {env.cycle - start} cycles, DRAM reads "
                 f"outstanding at most {env.dram.max_outstanding}")
        assert env.dram.max_outstanding == MISS_IDS, \
            f"{env.dram.max_outstanding} DRAM reads outstanding, {MISS_IDS} miss identifiers"


@pyuvm.test()
class RacesTest(TrkTest):
    """Marks, lookups and deallocates racing on the same blocks follow the stream order."""

    config = dict(seed=25 + SEED_OFFSET)

    async def body(self, dut, env):
        rng = random.Random(25 + SEED_OFFSET)
        model = AllocModel()
        await write_blocks(env, model, 0, 2048)
        tag = 200
        for round_index in range(25):
            ranges = [Range(0, rng.randint(1, 120), rng.randrange(1900)) for _ in range(3)]
            touched = {b for r in ranges for b in range(r.slba, r.slba + r.nlb)}
            dsm_event, dsm_result = env.send_dsm(tag, 6, ranges)
            tag += 1
            pending = []
            for _ in range(12):
                unit = rng.choice(sorted(touched)) // 8 * 8
                kind = rng.choice([TRK_MARK, TRK_LOOKUP])
                n = rng.randint(1, 8)
                before = model.lookup(unit, n)
                pending.append((kind, unit, n, before, env.send_op(kind, unit, n)))
                touched.update(range(unit, unit + n))
                await env.wait(rng.randrange(40))
            await dsm_event.wait()
            assert dsm_result["status"] == SUCCESS
            for kind, unit, n, before, (event, answer) in pending:
                await event.wait()
                if kind == TRK_LOOKUP:
                    # Each block reads its state from before or after a racing request
                    for i in range(n):
                        old = (before >> i) & 1
                        now = (answer["dealloc"] >> i) & 1
                        assert now == old or now == 1 or any(
                            k == TRK_MARK and u <= unit + i < u + m for k, u, m, _, _ in pending), \
                            f"round {round_index}: block {unit + i} reads {now}"
            await env.idle()
            # The request stream decides the final state of every block
            model.written = set(env.ftl.has_data)
            units = sorted({b - b % 8 for b in touched})
            await check_lookups(env, model, units, f"race round {round_index}")
            if round_index % 5 == 4:
                log(dut, f"race round {round_index + 1}: {len(touched)} blocks checked against "
                         f"the stream, {await env.table_used()} entries pending")
        await env.drain_table()
        await check_lookups(env, model, range(0, 2048, 8), "races after walker")


@pyuvm.test()
class FirmwareFlushTest(TrkTest):
    """TRK_CTRL.FLUSH retires every entry and writes back every dirty line."""

    config = dict(seed=26)

    async def body(self, dut, env):
        model = AllocModel()
        await write_blocks(env, model, 0, 3000)
        env.enable = 0
        ranges = [Range(0, 37 * (i + 1), 300 * i + 5) for i in range(9)]
        await run_dsm(env, model, 40, ranges, Limits())
        assert await env.table_used() == 9
        start = env.cycle
        await env.cfg_write(TRK_CTRL, 2)
        while (await env.cfg_read(TRK_STATUS)) & 2:
            await env.wait(10)
        log(dut, f"firmware flush took {env.cycle - start} cycles with the controller disabled")
        assert await env.table_used() == 0
        for block in range(3000):
            assert env.dram.block_written(0, block) == (block in model.written), \
                f"DRAM bitmap disagrees at block {block} after the firmware flush"
        await check_lookups(env, model, range(0, 3000, 8), "after firmware flush")

        # A reload right behind marks sees their level 3 write-through
        env.enable = 1
        for glba in [(9 << 24) + 64, (11 << 24) + 128]:
            env.send_op(TRK_MARK, glba, 8)
            model.mark(glba, 8)
        await env.cfg_write(TRK_CTRL, 1)
        await env.idle()
        while (await env.cfg_read(TRK_STATUS)) & 1:
            await env.wait(10)
        await check_lookups(env, model, [(9 << 24) + 64, (11 << 24) + 128], "after reload")


# Cache figures. A cold lookup costs one DRAM read per missing line, and 32 reads can be
# outstanding. A read takes 60 cycles in the DRAM model plus about 12 cycles through the AR
# register, the R stream, the fill write, the replay and the answer, so 32 misses complete every
# 72 cycles at best (0.44 lookups a cycle with one miss each). The bounds below allow for the
# level 1 misses of the first pass and the set conflicts of random lines.
# A lookup that hits crosses the three table-pipeline stages, the four cache stages and two
# answer registers, so a run of hits ends within 40 cycles of one a cycle.
HIT_LATENCY = 40
RATE_LOOKUPS = 2000
RATE_MIN = 0.25
BURST_BOUND = 700
MISS_IDS = 48
# Cold bursts of 128 lookups. With levels 1 and 2 cached the tracker must take one cold lookup
# every two cycles. With every level cold a lookup needs three DRAM reads, so the 48 miss
# identifiers over a 72-cycle turnaround allow one lookup every 4.5 cycles.
COLD_BURST = 128
COLD_LINE_CYCLES = 2 * COLD_BURST
# Operations a cycle that the front end offers when a command arrives every two cycles
MIX_RATE_MIN = 0.95
MIX_READ_LAG = 8
COLD_PATH_CYCLES = int(4.5 * COLD_BURST) + 72


async def warm_bitmap(env, model, lines):
    """Mark one block in every given level-0 line, then restart cold."""
    pending = []
    for line in lines:
        pending.append(env.send_op(TRK_MARK, line * 256 + 255, 1))
        model.mark(line * 256 + 255, 1)
        if len(pending) == 16:
            for event, _ in pending:
                await event.wait()
            pending = []
    for event, _ in pending:
        await event.wait()
    await cold_restart(env)


@pyuvm.test()
class CacheRateTest(TrkTest):
    """Sustained rate of random cold lookups with 60-cycle DRAM reads."""

    config = dict(seed=27, busy=0)

    async def body(self, dut, env):
        rng = random.Random(27)
        model = AllocModel()
        # Level 1 and level 2 lines of the region are written, level 0 lines stay cold
        await warm_bitmap(env, model, [i * 256 for i in range(16)])
        env.dram.extra = 0
        env.dram.max_outstanding = 0
        lines = rng.sample(range(4096), RATE_LOOKUPS)
        start = env.cycle
        glbas = [line * 256 + 8 * rng.randrange(32) for line in lines]
        # Unit IDs are 10 bits, so at most 256 lookups are kept outstanding
        pending = []
        for i, glba in enumerate(glbas):
            if i >= 256:
                await pending[i - 256][1][0].wait()
            pending.append((glba, env.send_op(TRK_LOOKUP, glba, 8)))
        for glba, (event, answer) in pending:
            await event.wait()
        cycles = env.cycle - start
        rate = RATE_LOOKUPS / cycles
        log(dut, f"{RATE_LOOKUPS} random cold lookups in {cycles} cycles: {rate:.3f} lookups a cycle, "
                 f"DRAM reads {env.dram.reads}, outstanding at most {env.dram.max_outstanding}")
        for glba, (event, answer) in pending:
            assert answer["dealloc"] == model.lookup(glba, 8), f"lookup at {glba}"
        assert rate >= RATE_MIN, f"{rate:.3f} lookups a cycle, bound {RATE_MIN}"

        # Lookups that hit: the tag stage takes one a cycle
        for line in lines[-8:]:
            await env.op(TRK_LOOKUP, line * 256, 8)
        start = env.cycle
        pending = [env.send_op(TRK_LOOKUP, line * 256 + 8 * k, 8) for k in range(8)
                   for line in lines[-8:]]
        for event, answer in pending:
            await event.wait()
        hits = env.cycle - start
        log(dut, f"64 lookups that hit: {hits} cycles")
        assert hits <= 64 + HIT_LATENCY, f"64 hits took {hits} cycles"


async def cold_burst(dut, env, model, glbas, what):
    """Send every lookup at once on a cold cache and return the cycles to the last answer."""
    env.dram.extra = 0
    env.dram.max_outstanding = 0
    reads = env.dram.reads
    start = env.cycle
    pending = [(glba, env.send_op(TRK_LOOKUP, glba, 8)) for glba in glbas]
    for glba, (event, answer) in pending:
        await event.wait()
    drain = env.cycle - start
    for glba, (event, answer) in pending:
        assert answer["dealloc"] == model.lookup(glba, 8), f"{what}: lookup at {glba}"
    log(dut, f"{what}: {len(glbas)} lookups in {drain} cycles, "
             f"{len(glbas) / drain:.3f} lookups a cycle, {env.dram.reads - reads} DRAM reads, "
             f"at most {env.dram.max_outstanding} outstanding")
    return drain, env.dram.reads - reads


@pyuvm.test()
class ColdLineBurstTest(TrkTest):
    """128 lookups over 128 cold level-0 lines under cached level 1 and 2 lines."""

    config = dict(seed=30, busy=0)

    async def body(self, dut, env):
        rng = random.Random(30)
        model = AllocModel()
        base = (5 << 24) + (3 << 16)
        lines = [base // 256 + i for i in range(COLD_BURST)]
        await warm_bitmap(env, model, lines)
        # Bring the level 1 and level 2 lines in through a line outside the burst
        await env.op(TRK_LOOKUP, base + 200 * 256, 8)
        await env.idle()
        glbas = [line * 256 + 8 * rng.randrange(32) for line in lines]
        drain, reads = await cold_burst(dut, env, model, glbas, "cold level-0 lines")
        assert reads == COLD_BURST, f"{reads} DRAM reads for {COLD_BURST} cold level-0 lines"
        assert drain <= COLD_LINE_CYCLES, \
            f"{COLD_BURST} cold lookups took {drain} cycles, bound {COLD_LINE_CYCLES}"


@pyuvm.test()
class ColdMixBurstTest(TrkTest):
    """A lookup and a read of each of 128 commands on cold level-0 lines, offered back to back."""

    config = dict(seed=32, busy=0)

    async def body(self, dut, env):
        rng = random.Random(32)
        model = AllocModel()
        base = (6 << 24) + (9 << 16)
        lines = [base // 256 + i for i in range(COLD_BURST)]
        await warm_bitmap(env, model, lines)
        await env.op(TRK_LOOKUP, base + 200 * 256, 8)
        await env.idle()
        env.dram.extra = 0
        glbas = [line * 256 + 8 * rng.randrange(32) for line in lines]
        # The front end sends a command's read a few lookups behind its lookup
        order = []
        for i, glba in enumerate(glbas):
            order.append((TRK_LOOKUP, glba))
            if i >= MIX_READ_LAG:
                order.append((TRK_READ, glbas[i - MIX_READ_LAG]))
        order += [(TRK_READ, glba) for glba in glbas[-MIX_READ_LAG:]]
        accepts = len(env.op_accepts)
        reads = len([r for r in env.be_log if r["op"] == BE_READ])
        pending = [(op, glba, env.send_op(op, glba, 8)) for op, glba in order]
        for op, glba, (event, answer) in pending:
            await event.wait()
            if op == TRK_LOOKUP:
                assert answer["dealloc"] == model.lookup(glba, 8), f"lookup at {glba}"
        taken = env.op_accepts[accepts:]
        span = taken[-1] - taken[0] + 1
        rate = len(taken) / span
        log(dut, f"{len(taken)} operations (a cold lookup and a read of each of {COLD_BURST} "
                 f"commands) taken in {span} cycles: {rate:.3f} a cycle")
        got = [r["glba"] for r in env.be_log if r["op"] == BE_READ][reads:]
        assert got == [glba for op, glba in order if op == TRK_READ], "back-end reads out of order"
        assert rate >= MIX_RATE_MIN, f"{rate:.3f} operations a cycle, bound {MIX_RATE_MIN}"


@pyuvm.test()
class ColdPathBurstTest(TrkTest):
    """128 lookups whose level 0, 1 and 2 lines are all cold."""

    config = dict(seed=31, busy=0)

    async def body(self, dut, env):
        rng = random.Random(31)
        model = AllocModel()
        # Spread the lines of each level over its sets
        glbas = [(i << 24) + ((i % 16) << 16) + ((i % 32) << 8) + 8 * rng.randrange(32)
                 for i in range(COLD_BURST)]
        await warm_bitmap(env, model, [glba // 256 for glba in glbas])
        drain, reads = await cold_burst(dut, env, model, glbas, "cold paths")
        assert reads == 3 * COLD_BURST, f"{reads} DRAM reads for {COLD_BURST} cold paths"
        assert drain <= COLD_PATH_CYCLES, \
            f"{COLD_BURST} cold paths took {drain} cycles, bound {COLD_PATH_CYCLES}"


@pyuvm.test()
class WalkerSmallestFirstTest(TrkTest):
    """With the table full, the walker retires the shortest entry first."""

    config = dict(seed=28, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        env.enable = 0
        lengths = [300 + (i * 37) % 200 for i in range(256)]
        smallest = 201
        lengths[smallest] = 17
        ranges = [Range(0, n, i * 1024 + 3) for i, n in enumerate(lengths)]
        await run_dsm(env, model, 50, ranges, Limits())
        assert await env.table_used() == 256
        # Two full sweeps of the table scan before the walker may step
        await env.wait(200)
        table = dut.u_dut.u_pipe.u_table
        full = (1 << 256) - 1
        assert int(table.entry_valid.value) == full
        expect = min(range(256), key=lambda i: (lengths[i], i))
        env.enable = 1
        start = env.cycle
        while int(table.entry_valid.value) == full:
            await env.wait(1)
            assert env.cycle - start < 5000, "walker retired nothing"
        valid = int(table.entry_valid.value)
        retired = [i for i in range(256) if not (valid >> i) & 1]
        env.enable = 0
        log(dut, f"first retired entry {retired} after {env.cycle - start} cycles, model {expect}")
        assert retired == [expect], f"walker retired {retired} first, shortest is {expect}"
        env.enable = 1
        await env.drain_table()
        await check_lookups(env, model, [r.slba for r in ranges[:8]] + [ranges[smallest].slba],
                            "after the walker")


@pyuvm.test()
class LineOrderTest(TrkTest):
    """Operations meeting on one line: read after write, chains behind a miss, eviction."""

    config = dict(seed=29, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        base = 1 << 22
        await warm_bitmap(env, model, [base // 256])

        # A lookup right behind a mark of the same line sees the mark
        for k in range(8):
            glba = base + 16 * k
            env.send_op(TRK_MARK, glba, 4)
            model.mark(glba, 4)
            event, answer = env.send_op(TRK_LOOKUP, glba, 8)
            await event.wait()
            assert answer["dealloc"] == model.lookup(glba, 8), f"lookup behind mark at {glba}"

        # Marks and lookups queued behind one cold line apply in order
        await cold_restart(env)
        pending = []
        for k in range(12):
            glba = base + 128 + 8 * (k % 4)
            if k % 3 == 2:
                pending.append((glba, model.lookup(glba, 8), env.send_op(TRK_LOOKUP, glba, 8)))
            else:
                env.send_op(TRK_MARK, glba + (k % 8), 1)
                model.mark(glba + (k % 8), 1)
                pending.append((glba, model.lookup(glba, 8), None))
        for glba, expect, sent in pending:
            if sent is not None:
                event, answer = sent
                await event.wait()
                assert answer["dealloc"] == expect, \
                    f"chained lookup at {glba}: {answer['dealloc']:08b}, model {expect:08b}"

        # A dirty line evicted and read again comes back with its walker clears
        await env.idle()
        await run_dsm(env, model, 51, [Range(0, 64, base + 128)], Limits())
        await env.drain_table()
        same_set = [base // 256 + 32 * j for j in range(1, 7)]
        for line in same_set:
            env.send_op(TRK_LOOKUP, line * 256, 8)
        event, answer = env.send_op(TRK_LOOKUP, base + 128, 8)
        await event.wait()
        assert answer["dealloc"] == model.lookup(base + 128, 8), "line read back after eviction"
        await check_lookups(env, model, range(base, base + 256, 8), "after eviction")
        log(dut, "read after write, chained misses and eviction agree with the model")


# Cache stage rules

@pyuvm.test()
class WritebackReuseTest(TrkTest):
    """A line under write-back keeps a mark behind it and leaves the other lines of its set alone."""

    config = dict(seed=29, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        base = 1 << 22
        same_set = [base // 256 + 32 * j for j in range(1, 7)]
        fillers = [(3 << 24) // 256 + 5 * i for i in range(6)]
        # Every line of the set holds a written block, so a DRAM copy overwritten by another
        # line's contents shows up after a restart
        await warm_bitmap(env, model, [base // 256] + same_set + fillers)
        # Blocks that only the evicted line holds
        await write_blocks(env, model, base, base + 24)
        for turn in range(4):
            await write_blocks(env, model, base + 128, base + 192)
            await run_dsm(env, model, 60 + turn, [Range(0, 64, base + 128)], Limits())
            await env.drain_table()
            for line in fillers:
                await env.op(TRK_LOOKUP, line * 256, 8)
            # The walker left the line dirty. With DRAM writes held, marks of other lines fill
            # the write queue, so the write-back of the line waits in the cache while six misses
            # of its set evict it and a mark of the line follows
            env.dram.aw.pause = True
            for line in fillers:
                glba = line * 256 + 32 + turn
                env.send_op(TRK_MARK, glba, 1)
                model.mark(glba, 1)
            await env.wait(20)
            for line in same_set:
                env.send_op(TRK_LOOKUP, line * 256, 8)
            mark = base + 130 + 16 * turn
            env.send_op(TRK_MARK, mark, 1)
            model.mark(mark, 1)
            await env.wait(150 + 40 * turn)
            env.dram.aw.pause = False
            await env.idle()
            log(dut, f"round {turn}: mark at {mark} behind the eviction of its line")
        await firmware_flush(env)
        await cold_restart(env)
        await check_lookups(env, model, range(base, base + 256, 8), "evicted line after a restart")
        await check_lookups(env, model, [line * 256 + 8 * k for line in same_set + fillers
                                         for k in range(32)],
                            "other lines after a restart")
        log(dut, "marks behind evictions under write-back kept, other lines' DRAM copies intact")


@pyuvm.test()
class PendingWriteReadTest(TrkTest):
    """A line read waits for the write-back of its line while DRAM writes are held."""

    config = dict(seed=29, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        base = 1 << 22
        same_set = [base // 256 + 32 * j for j in range(1, 7)]
        await warm_bitmap(env, model, [base // 256] + same_set)
        for turn in range(4):
            await write_blocks(env, model, base + 128, base + 192)
            await run_dsm(env, model, 60 + turn, [Range(0, 64, base + 128)], Limits())
            await env.drain_table()
            # The write-back of the dirty line leaves the cache and waits behind the held
            # channel, and the mark behind the evictions reads the line again
            env.dram.aw.pause = True
            for line in same_set:
                env.send_op(TRK_LOOKUP, line * 256, 8)
            mark = base + 130 + 16 * turn
            env.send_op(TRK_MARK, mark, 1)
            model.mark(mark, 1)
            await env.wait(150 + 40 * turn)
            env.dram.aw.pause = False
            await env.idle()
            log(dut, f"round {turn}: mark at {mark} after its line was written back")
        await firmware_flush(env)
        await cold_restart(env)
        await check_lookups(env, model, range(base, base + 256, 8), "line after a restart")


@pyuvm.test()
class StageFlagTest(TrkTest):
    """Marks queued in front of a stalled read stage leave no hold behind once they drain."""

    config = dict(seed=33, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        lines = [(9 << 24) // 256 + 7 * i for i in range(6)]
        await warm_bitmap(env, model, lines)
        for line in lines:
            await env.op(TRK_LOOKUP, line * 256, 8)
        for turn in range(3):
            # Hold DRAM writes so that the first mark stops in the write stage and the others
            # queue behind it in the update, read and intake stages
            env.dram.aw.pause = True
            for i, line in enumerate(lines):
                glba = line * 256 + 16 * turn + i
                env.send_op(TRK_MARK, glba, 1)
                model.mark(glba, 1)
            await env.wait(30)
            env.dram.aw.pause = False
            await env.wait(10 + 5 * turn)
            start = env.cycle
            await check_lookups(env, model, [line * 256 + 8 * k for line in lines for k in range(4)],
                                f"round {turn}: lookups after the marks drained")
            took = env.cycle - start
            log(dut, f"round {turn}: 24 lookups behind {len(lines)} held marks answered in {took} cycles")
            assert took < 2000, f"lookups after the drain took {took} cycles"
            await env.idle()


# Namespace format
async def program_namespace(env, namespaces, nsid, nsze, base, active=True, lbads4k=0, meta8=0):
    entry = NS_TABLE + 32 * (nsid - 1)
    await env.cfg_write(entry, nsze & 0xFFFFFFFF)
    await env.cfg_write(entry + 4, nsze >> 32)
    await env.cfg_write(entry + 8, base & 0xFFFFFFFF)
    await env.cfg_write(entry + 12, base >> 32)
    await env.cfg_write(entry + 16, lbads4k | meta8 << 1 | int(active) << 31)
    namespaces[nsid] = (nsze, base, active)


async def start_format(env, nsid, slba, nlb, hint=0):
    await env.cfg_write(FMT_SLBA_LO, slba & 0xFFFFFFFF)
    await env.cfg_write(FMT_SLBA_HI, slba >> 32)
    await env.cfg_write(FMT_NLB_LO, nlb & 0xFFFFFFFF)
    await env.cfg_write(FMT_NLB_HI, nlb >> 32)
    await env.cfg_write(FMT_CTRL, (nsid & 0x3F) | hint << 8 | 1 << 31)


async def wait_format(env, limit=20000):
    """Poll FMT_STATUS until DONE; return the error code."""
    start = env.cycle
    while True:
        status = await env.cfg_read(FMT_STATUS)
        if status & 2 and not status & 1:
            return (status >> 2) & 3
        assert env.cycle - start < limit, f"format not done after {limit} cycles"
        await env.wait(4)


async def firmware_flush(env, limit=400000):
    start = env.cycle
    await env.cfg_write(TRK_CTRL, 2)
    while (await env.cfg_read(TRK_STATUS)) & 2:
        assert env.cycle - start < limit, "firmware flush did not finish"
        await env.wait(10)
    return env.cycle - start


async def run_format(env, model, namespaces, nsid, slba, nlb, hint=0):
    """Run one format and check its outcome, requests and hint records against the model."""
    error, pieces = format_evaluate(nsid, slba, nlb, namespaces)
    before_hints = len(env.hints)
    before_deallocs = len(env.dealloc_requests())
    start = env.cycle
    await start_format(env, nsid, slba, nlb, hint)
    got = await wait_format(env)
    assert got == error, f"format NSID {nsid} {slba}+{nlb}: error {got}, model {error}"
    base = namespaces[nsid][1] if error == FMT_OK else 0
    deallocs = env.dealloc_requests()[before_deallocs:]
    assert [(d["ns"], d["glba"], d["nblocks"]) for d in deallocs] == \
        [(nsid - 1, base + p, n) for p, n in pieces], f"format NSID {nsid}: deallocate requests"
    expect_hints = [(nsid - 1, p, n, 0, 1, 0, 0) for p, n in pieces] if hint else []
    assert [(h["ns"], h["slba"], h["nlb"], h["cattr"], h["ad"], h["idr"], h["idw"])
            for h in env.hints[before_hints:]] == expect_hints, f"format NSID {nsid}: hint records"
    for p, n in pieces:
        model.deallocate(base + p, n)
    return error, pieces, env.cycle - start


@pyuvm.test()
class FormatChecksTest(TrkTest):
    """Format registers, errors, clipping, pieces and an ignored second START."""

    config = dict(seed=41)

    async def body(self, dut, env):
        rng = random.Random(41)
        model = AllocModel()
        namespaces = {}

        # Register read-back
        for addr in [FMT_SLBA_LO, FMT_SLBA_HI, FMT_NLB_LO, FMT_NLB_HI]:
            value = rng.getrandbits(32)
            await env.cfg_write(addr, value)
            assert await env.cfg_read(addr) == value, f"register {addr:#x} read back"
        await env.cfg_write(FMT_CTRL, 0x125)
        assert await env.cfg_read(FMT_CTRL) == 0x125, "FMT_CTRL read back"
        assert await env.cfg_read(FMT_STATUS) == 0, "FMT_STATUS after reset"

        # Namespaces: small, inactive, empty, and one of five pieces
        big_base = 1 << 33
        big_size = 4 * (1 << 31) + 100
        await program_namespace(env, namespaces, 1, 5000, 0)
        await program_namespace(env, namespaces, 2, 1000, 8192, active=False)
        await program_namespace(env, namespaces, 3, 0, 16384)
        await program_namespace(env, namespaces, 4, big_size, big_base)
        await write_blocks(env, model, 0, 512)
        marks = [big_base + 8, big_base + (1 << 31) - 8, big_base + (3 << 31) + 800,
                 big_base + big_size - 8]
        for glba in marks:
            await env.op(TRK_MARK, glba, 8)
            model.mark(glba, 8)
        await check_lookups(env, model, marks, "marks before the format")

        # Errors touch nothing
        before = len(env.be_log), len(env.hints)
        for nsid, slba, nlb, error in [(0, 0, 0, FMT_BAD_NAMESPACE), (33, 0, 0, FMT_BAD_NAMESPACE),
                                       (2, 0, 10, FMT_BAD_NAMESPACE), (3, 0, 0, FMT_OUTSIDE),
                                       (1, 5000, 1, FMT_OUTSIDE), (1, 1 << 32, 1, FMT_OUTSIDE)]:
            got, _, _ = await run_format(env, model, namespaces, nsid, slba, nlb, hint=1)
            assert got == error
        assert (len(env.be_log), len(env.hints)) == before, "a failed format sent a request"
        log(dut, "six failing formats checked, no request or hint sent")

        # Clipping at the namespace end, then a range inside
        await run_format(env, model, namespaces, 1, 400, 10000, hint=1)
        await run_format(env, model, namespaces, 1, 100, 50, hint=0)
        await check_lookups(env, model, range(0, 512, 8), "after clipped format")

        # Whole namespace in five pieces
        _, pieces, cycles = await run_format(env, model, namespaces, 4, 0, 0, hint=1)
        assert len(pieces) == 5
        await check_lookups(env, model, marks, "after whole-namespace format")
        log(dut, f"whole namespace of {big_size} blocks inserted as {len(pieces)} pieces in "
                 f"{cycles} cycles")

        # A second START while busy is ignored
        env.be_ready_hold = True
        await start_format(env, 1, 0, 64)
        await env.cfg_write(FMT_CTRL, 4 | 1 << 31)
        assert (await env.cfg_read(FMT_STATUS)) & 1, "format not busy while the back end waits"
        before = len(env.dealloc_requests())
        env.be_ready_hold = False
        assert await wait_format(env) == FMT_OK
        deallocs = env.dealloc_requests()[before:]
        assert [(d["ns"], d["glba"], d["nblocks"]) for d in deallocs] == [(0, 0, 64)], \
            "START while busy changed the running format"
        model.deallocate(0, 64)

        # Clean bitmap after a flush
        cycles = await firmware_flush(env)
        assert await env.table_used() == 0
        for glba in marks + list(range(0, 512)):
            assert env.dram.block_written(0, glba) == (glba in model.written), \
                f"DRAM bitmap disagrees at block {glba:#x} after the flush"
        log(dut, f"flush after the formats took {cycles} cycles, DRAM bitmap clean")


@pyuvm.test()
class FormatUnderTrafficTest(TrkTest):
    """Format one namespace while lookups, marks and DSM inserts run on another."""

    config = dict(seed=42 + SEED_OFFSET)

    async def body(self, dut, env):
        rng = random.Random(42 + SEED_OFFSET)
        model = AllocModel()
        namespaces = {}
        await program_namespace(env, namespaces, 1, 4096, 0)
        await program_namespace(env, namespaces, 3, 4096, 4096)
        await write_blocks(env, model, 0, 8192)
        tag = 300
        formatted = 0
        for round_index in range(6):
            slba = rng.randrange(0, 2048)
            nlb = rng.randrange(1, 4096 - slba) if round_index % 3 else 0
            error, pieces = format_evaluate(3, slba, nlb, namespaces)
            assert error == FMT_OK
            before = len(env.be_log)
            await start_format(env, 3, slba, nlb)

            # Traffic on namespace 1 while the format runs
            used = set()
            dsm_jobs = []
            for _ in range(2):
                ranges = []
                for _ in range(3):
                    start = rng.randrange(0, 4000)
                    length = rng.randint(1, 90)
                    if not any(b in used for b in range(start, start + length)):
                        used.update(range(start, start + length))
                        ranges.append(Range(0, length, start))
                _, processed = dsm_evaluate(ranges, Limits(), 4096, 0, 1)
                slot = 7 + len(dsm_jobs)
                dsm_jobs.append((tag, env.send_dsm(tag, slot, ranges, nsze=4096, ns=0), processed))
                tag += 1
            lookups, marks = [], []
            for _ in range(24):
                glba = rng.randrange(0, 4096 - 8)
                n = rng.randint(1, 8 - glba % 8)
                if any(b in used for b in range(glba, glba + n)):
                    continue
                used.update(range(glba, glba + n))
                if rng.random() < 0.4:
                    marks.append((glba, n, env.send_op(TRK_MARK, glba, n)))
                else:
                    lookups.append((glba, n, model.lookup(glba, n), env.send_op(TRK_LOOKUP, glba, n)))
                await env.wait(rng.randrange(6))
            assert await wait_format(env) == FMT_OK
            for glba, n, expect, (event, answer) in lookups:
                await event.wait()
                assert answer["dealloc"] == expect, \
                    f"round {round_index}: lookup {glba}+{n} during the format"
            for glba, n, (event, _) in marks:
                await event.wait()
                model.mark(glba, n)
            for job_tag, (event, result), processed in dsm_jobs:
                await event.wait()
                assert result["status"] == SUCCESS
                for _, start, clip, _ in processed:
                    model.deallocate(start, clip)
            for p, n in pieces:
                model.deallocate(4096 + p, n)
            formatted += sum(n for _, n in pieces)

            # The format's deallocate sits between DSM jobs, never inside one
            stream = [r for r in env.be_log[before:] if r["op"] == BE_DEALLOC]
            own = [(r["glba"], r["nblocks"]) for r in stream if r["ns"] == 2]
            assert own == [(4096 + p, n) for p, n in pieces], f"round {round_index}: format requests"
            for _, _, processed in dsm_jobs:
                starts = {start for _, start, _, _ in processed}
                places = [i for i, r in enumerate(stream) if r["ns"] == 0 and r["glba"] in starts]
                if places:
                    assert all(stream[i]["ns"] == 0 for i in range(places[0], places[-1] + 1)), \
                        f"round {round_index}: format request inside a DSM job"
            await env.idle()
            await check_lookups(env, model, range(0, 8192, 8), f"round {round_index}")
            log(dut, f"format round {round_index + 1}: LBA {slba}, {sum(n for _, n in pieces)} "
                     f"blocks, {len(lookups)} lookups, {len(marks)} marks and {len(dsm_jobs)} DSM "
                     f"jobs beside it, {await env.table_used()} entries pending")
        cycles = await firmware_flush(env)
        assert await env.table_used() == 0
        for block in range(8192):
            assert env.dram.block_written(0, block) == (block in model.written), \
                f"DRAM bitmap disagrees at block {block} after the flush"
            assert (block in env.ftl.has_data) == (block in model.written), \
                f"back end and model disagree at block {block}"
        log(dut, f"{formatted} blocks formatted, flush took {cycles} cycles, DRAM bitmap clean")


@pyuvm.test()
class FormatRaceTest(TrkTest):
    """Writes into the range race the format, and the stream order decides each block."""

    config = dict(seed=43 + SEED_OFFSET)

    async def body(self, dut, env):
        rng = random.Random(43 + SEED_OFFSET)
        model = AllocModel()
        namespaces = {}
        await program_namespace(env, namespaces, 5, 2048, 0)
        await write_blocks(env, model, 0, 2048)
        survived = covered = 0
        for round_index in range(12):
            slba = rng.randrange(0, 1024)
            nlb = rng.randrange(64, 1024)
            _, pieces = format_evaluate(5, slba, nlb, namespaces)
            before = len(env.be_log)
            format_task = cocotb.start_soon(start_format(env, 5, slba, nlb))
            marks = []
            for _ in range(10):
                glba = rng.randrange(slba, slba + nlb) // 8 * 8
                n = rng.randint(1, 8)
                marks.append((glba, n, env.send_op(TRK_MARK, glba, n)))
                await env.wait(rng.randrange(8))
            await format_task
            assert await wait_format(env) == FMT_OK
            for _, _, (event, _) in marks:
                await event.wait()
            await env.idle()

            # Count how each race ended from the stream
            stream = env.be_log[before:]
            dealloc_at = next(i for i, r in enumerate(stream) if r["op"] == BE_DEALLOC)
            for i, r in enumerate(stream):
                if r["op"] == BE_WRITE:
                    if i > dealloc_at:
                        survived += 1
                    else:
                        covered += 1
            assert [(r["glba"], r["nblocks"]) for r in stream if r["op"] == BE_DEALLOC] == \
                [(p, n) for p, n in pieces]
            model.written = set(env.ftl.has_data)
            await check_lookups(env, model, range(0, 2048, 8), f"race round {round_index}")
        log(dut, f"racing writes: {survived} after the deallocate, {covered} before it")
        await env.drain_table()
        await check_lookups(env, model, range(0, 2048, 8), "races after walker")
        await firmware_flush(env)
        for block in range(2048):
            assert env.dram.block_written(0, block) == (block in model.written), \
                f"DRAM bitmap disagrees at block {block}"
        log(dut, "every block follows the request stream, DRAM bitmap clean after the flush")


@pyuvm.test()
class FormatHardResetTest(TrkTest):
    """A hard reset in mid-format loses it, and the repeated format completes."""

    config = dict(seed=44)

    async def body(self, dut, env):
        model = AllocModel()
        namespaces = {}
        await program_namespace(env, namespaces, 2, 3000, 1000)
        await write_blocks(env, model, 1000, 4000)
        env.be_ready_hold = True
        await start_format(env, 2, 0, 0)
        await env.wait(30)
        assert (await env.cfg_read(FMT_STATUS)) & 1, "format not busy while the back end waits"
        await env.hard_reset()
        env.be_ready_hold = False
        assert await env.cfg_read(FMT_STATUS) == 0, "format status survived the hard reset"
        await env.cfg_write(0x200, 0)
        await env.cfg_write(TRK_CTRL, 1)
        while (await env.cfg_read(TRK_STATUS)) & 1:
            await env.wait(20)
        assert not env.dealloc_requests(), "a deallocate left before the reset"
        await check_lookups(env, model, range(1000, 4000, 8), "after the reset")

        # The hard reset clears the namespace table, so firmware programs it again
        await program_namespace(env, namespaces, 2, 3000, 1000)
        await run_format(env, model, namespaces, 2, 0, 0)
        await check_lookups(env, model, range(1000, 4000, 8), "after the repeated format")
        await firmware_flush(env)
        for block in range(1000, 4000):
            assert not env.dram.block_written(0, block), f"block {block} still written in DRAM"
        log(dut, "format repeated after a hard reset, bitmap clean")


async def read_namespace(env, nsid):
    """Read an entry back from the namespace table as (nsze, base, format word)."""
    entry = NS_TABLE + 32 * (nsid - 1)
    words = [await env.cfg_read(entry + 4 * k) for k in range(5)]
    return words[0] | words[1] << 32, words[2] | words[3] << 32, words[4]


@pyuvm.test()
class FormatNamespaceTableTest(TrkTest):
    """A format takes the namespace table entry at START, and the entry is locked while BUSY."""

    config = dict(seed=45)

    async def body(self, dut, env):
        model = AllocModel()
        namespaces = {}
        await program_namespace(env, namespaces, 6, 3000, 2048, lbads4k=1, meta8=1)
        await program_namespace(env, namespaces, 7, 1500, 8192)
        await write_blocks(env, model, 2048, 2048 + 3000)
        await write_blocks(env, model, 8192, 8192 + 1500)

        # Values at START reach the deallocate request
        await run_format(env, model, namespaces, 6, 100, 200)
        last = env.dealloc_requests()[-1]
        assert (last["lbads4k"], last["meta8"]) == (1, 1), "block format not taken from the table"
        await program_namespace(env, namespaces, 6, 2500, 4096)
        await write_blocks(env, model, 4096, 4096 + 2500)
        await run_format(env, model, namespaces, 6, 0, 0)
        last = env.dealloc_requests()[-1]
        assert (last["glba"], last["nblocks"], last["lbads4k"], last["meta8"]) == \
            (4096, 2500, 0, 0), "rewritten entry not taken at the next START"
        log(dut, "two formats took the table entry as it stood at START")

        # Every word of the busy namespace's entry is refused, the other entries are written
        env.be_ready_hold = True
        before = len(env.dealloc_requests())
        await start_format(env, 7, 0, 0)
        assert (await env.cfg_read(FMT_STATUS)) & (FMT_BUSY | FMT_NSWR) == FMT_BUSY, \
            "format not busy, or NSWR set, before any rewrite"
        kept = await read_namespace(env, 7)
        env.ns_refused.clear()
        tried = []
        for word, value in enumerate([40, 0, 1 << 20, 0, 3, 0x5A5A, 0xA5A5, 0xFFFF_FFFF]):
            addr = NS_TABLE + 32 * 6 + 4 * word
            await env.cfg_write(addr, value)
            tried.append(addr)
        other = NS_TABLE + 32 * 5
        await env.cfg_write(other, 2600)
        tried.append(other)
        expect = [addr for addr in tried if ns_write_refused(addr, 7)]
        assert env.ns_refused == expect, f"refused writes {env.ns_refused}, model {expect}"
        assert await read_namespace(env, 7) == kept, "locked entry changed"
        assert (await read_namespace(env, 6))[0] == 2600, "write to another entry refused"
        namespaces[6] = (2600, 4096, True)
        status = await env.cfg_read(FMT_STATUS)
        assert status & (FMT_BUSY | FMT_NSWR) == FMT_BUSY | FMT_NSWR, \
            f"FMT_STATUS {status:#x} after refused writes"
        env.be_ready_hold = False
        assert await wait_format(env) == FMT_OK
        deallocs = env.dealloc_requests()[before:]
        assert [(d["ns"], d["glba"], d["nblocks"]) for d in deallocs] == [(6, 8192, 1500)], \
            "format ran with a refused rewrite"
        model.deallocate(8192, 1500)
        assert (await env.cfg_read(FMT_STATUS)) & FMT_NSWR, "NSWR cleared before the next START"
        log(dut, f"{len(expect)} writes to the busy entry refused and flagged, the other written")

        # Once DONE the entry is written again, and START clears NSWR
        env.ns_refused.clear()
        await program_namespace(env, namespaces, 7, 1200, 8192)
        assert not env.ns_refused, "write after DONE refused"
        assert (await read_namespace(env, 7))[0] == 1200
        await run_format(env, model, namespaces, 7, 0, 0)
        assert not (await env.cfg_read(FMT_STATUS)) & FMT_NSWR, "START left NSWR set"
        await check_lookups(env, model, list(range(2048, 2048 + 3000, 8)) +
                            list(range(8192, 8192 + 1500, 8)), "after the formats")
        log(dut, "entry writable after DONE, NSWR cleared by START")


# Failed bitmap line writes
L0_BYTE_OFFSET = 0x0400_0000


def level0_address(glba):
    return L0_BYTE_OFFSET + (glba >> 8) * 32


async def evict_and_read(env, glba, first=1):
    """Read six other level-0 lines of the set of glba, then look glba up again."""
    line = glba >> 8
    reads_before = len(env.dram.read_log)
    for j in range(first, first + 6):
        env.send_op(TRK_LOOKUP, (line + 32 * j) * 256, 8)
    answer = await env.op(TRK_LOOKUP, glba & ~7, 8)
    assert level0_address(glba) in env.dram.read_log[reads_before:], \
        f"line of block {glba} was not read again after the evictions"
    return answer


def check_never_fill(model, glba, answer, what):
    """No block that the model holds as written may read deallocated."""
    unit = glba & ~7
    for i in range(8):
        if unit + i in model.written:
            assert not (answer["dealloc"] >> i) & 1, \
                f"{what}: written block {unit + i} reads deallocated (fill data)"


@pyuvm.test()
class DramWriteGiveUpTest(TrkTest):
    """A line write that fails on every attempt: fatal state, and the line is never read stale."""

    config = dict(seed=61, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        base = 1 << 23
        line_address = level0_address(base)
        await env.op(TRK_MARK, base + 255, 1)
        model.mark(base + 255, 1)
        await env.idle()
        events = env.events["dram_err"]
        records = len(env.err_records)

        # Fail every write of the line, then write a fresh block of it
        log(dut, "every write of the level-0 line fails")
        env.dram.write_error_lines.add(line_address)
        answer = await env.op(TRK_MARK, base + 40, 4)
        model.mark(base + 40, 4)
        assert answer["op"] == TRK_MARK and answer["err"] == 0, f"mark answer {answer}"

        # Evict the clean line and read it again
        answer = await evict_and_read(env, base + 40)
        check_never_fill(model, base + 40, answer, "after the eviction")
        assert answer["dealloc"] == 0 and answer["err"] == 0, \
            f"failed line should fill as written: {answer}"
        await env.idle()
        await env.wait(20)
        attempts = DRAM_WRITE_RETRIES + 1
        assert env.dram.write_errors == attempts, \
            f"{env.dram.write_errors} failed writes, expected {attempts}"
        assert env.events["dram_err"] - events == attempts + 1, f"events {env.events}"
        new = env.err_records[records:]
        assert [(r["status"]["sct"], r["status"]["sc"], r["lba"]) for r in new] == \
            [(2, 0x80, line_address), (2, 0x81, line_address)], f"records {new}"
        assert int(dut.o_fatal.value) == 1, "fatal state not entered"
        log(dut, f"{attempts} attempts, write fault then read error record, fatal state set")

        # Lookups on the line keep refusing the stale copy
        pending = [env.send_op(TRK_LOOKUP, base + 8 * k, 8) for k in range(32)]
        for event, answer in pending:
            await event.wait()
            assert answer["dealloc"] == 0, f"lookup on the failed line: {answer}"

        # A write that lands while the line is still cached ends the refusal
        other = base + 256
        env.dram.write_error_lines.add(level0_address(other))
        await env.op(TRK_MARK, other + 40, 1)
        model.mark(other + 40, 1)
        env.dram.write_error_lines.clear()
        await env.op(TRK_MARK, other + 100, 1)
        model.mark(other + 100, 1)
        await env.idle()
        await env.wait(20)
        records = len(env.err_records)
        for glba in (other + 40, other + 100):
            answer = await evict_and_read(env, glba, first=1 if glba == other + 40 else 7)
            assert answer["dealloc"] == model.lookup(glba & ~7, 8), \
                f"block {glba} after a landed rewrite: {answer}"
        await env.idle()
        await env.wait(20)
        assert len(env.err_records) == records, f"line still refused: {env.err_records[records:]}"
        assert env.dram.block_written(0, other + 40) and env.dram.block_written(0, other + 100)
        assert int(dut.o_fatal.value) == 1, "fatal state left without a hard reset"

        log(dut, "a landed rewrite ends the refusal")

        # Past four failed lines every line read fails
        for k in range(2, 6):
            glba = base + 256 * k
            env.dram.write_error_lines.add(level0_address(glba))
            await env.op(TRK_MARK, glba + 8, 1)
            model.mark(glba + 8, 1)
        env.dram.write_error_lines.clear()
        await env.idle()
        await env.wait(20)
        records = len(env.err_records)
        # The rewritten line holds no failed write, and its parent bit is set
        healthy = other
        answer = await evict_and_read(env, healthy, first=13)
        assert answer["dealloc"] == 0, f"read of a healthy line after the overflow: {answer}"
        await env.idle()
        await env.wait(20)
        failed_reads = {r["lba"] for r in env.err_records[records:] if r["status"]["sc"] == 0x81}
        assert level0_address(healthy) in failed_reads, f"records {env.err_records[records:]}"
        log(dut, "a fifth line given up fails every line read")

        # A hard reset leaves the fatal state
        await cold_restart(env)
        assert int(dut.o_fatal.value) == 0, "fatal state kept across a hard reset"
        records = len(env.err_records)
        answer = await env.op(TRK_LOOKUP, healthy, 8)
        assert answer["dealloc"] == model.lookup(healthy, 8), \
            f"healthy line after the hard reset: {answer}"

        # A hard reset in the middle of the retries loses the write and nothing else
        glba = base + 256 * 9
        env.dram.write_error_lines.add(level0_address(glba))
        failures = env.dram.write_errors
        env.send_op(TRK_MARK, glba, 1)
        for _ in range(2000):
            await env.wait(1)
            if env.dram.write_errors >= failures + 2:
                break
        assert env.dram.write_errors - failures in (2, 3), "no reset between the retries"
        assert int(dut.o_fatal.value) == 0
        await cold_restart(env)
        env.dram.write_error_lines.clear()
        assert int(dut.o_fatal.value) == 0, "fatal state after a reset during the retries"
        await env.op(TRK_MARK, glba + 1, 1)
        model.mark(glba + 1, 1)
        await env.idle()
        answer = await evict_and_read(env, glba + 1)
        check_never_fill(model, glba + 1, answer, "after a reset during the retries")
        assert (answer["dealloc"] >> 1) & 1 == 0
        await env.wait(20)
        assert len(env.err_records) == records, f"records {env.err_records[records:]}"
        log(dut, "a hard reset ends the fatal state and the retries")


@pyuvm.test()
class DramWriteRetryTest(TrkTest):
    """Line writes that fail a few times land by retry, in order, without the fatal state."""

    config = dict(seed=62, busy=0, dram_busy=40)

    async def body(self, dut, env):
        model = AllocModel()
        base = 1 << 24
        lines = [base, base + 256, base + 512]
        for glba in lines:
            await env.op(TRK_MARK, glba + 255, 1)
            model.mark(glba + 255, 1)
        await env.idle()
        events = env.events["dram_err"]
        records = len(env.err_records)

        # Two failures, then the write lands
        log(dut, "a line write fails twice")
        env.dram.write_fail_counts[level0_address(base)] = 2
        answer = await env.op(TRK_MARK, base + 8, 4)
        model.mark(base + 8, 4)
        assert answer["err"] == 0
        assert env.dram.write_errors == 2
        for block in range(base + 8, base + 12):
            assert env.dram.block_written(0, block), f"block {block} not in the DRAM copy"
        answer = await evict_and_read(env, base + 8)
        assert answer["dealloc"] == model.lookup(base + 8, 8), f"after the eviction: {answer}"

        # Failures with later writes of the same and other lines in flight
        log(dut, "failures with writes of the same line behind them, B responses after 40 cycles")
        env.dram.write_latency = 40
        for round_index in range(DRAM_WRITE_RETRIES):
            env.dram.write_fail_counts[level0_address(base)] = round_index + 1
            env.dram.write_fail_counts[level0_address(base + 512)] = 1
            pending = []
            for k in range(12):
                glba = lines[k % 3] + 16 + 8 * k + round_index
                pending.append(env.send_op(TRK_MARK, glba, 1))
                model.mark(glba, 1)
            for event, answer in pending:
                await event.wait()
                assert answer["err"] == 0
        await env.idle()
        for block in sorted(model.written):
            assert env.dram.block_written(0, block), f"block {block} not in the DRAM copy"
        await check_lookups(env, model, range(base, base + 768, 8), "after the retries")
        # Count the failures with a newer write of the same line sent behind them, which the
        # retry must not overtake
        results = env.dram.write_results
        behind = 0
        for i, (addr, error, data) in enumerate(results):
            if error:
                later = [d for a, _, d in results[i + 1:] if a == addr]
                behind += later[0] != data
        assert behind > 0, "no failure had a newer write of its line sent behind it"
        await env.wait(20)
        assert len(env.err_records) == records, f"records {env.err_records[records:]}"
        assert env.events["dram_err"] - events == env.dram.write_errors, f"events {env.events}"
        assert int(dut.o_fatal.value) == 0, "fatal state entered by retried writes"

        # The DRAM copy survives a hard reset
        await cold_restart(env)
        await check_lookups(env, model, range(base, base + 768, 8), "after a hard reset")
        log(dut, f"{env.dram.write_errors} failed writes retried, {behind} with a newer write "
            "of the line sent behind them, DRAM copy matches the model")


# Write retries, offers, reload errors and given-up lines
def level3_address(glba):
    return (glba >> 32) * 32


async def prime_lines(env, model, glbas):
    """Mark the last block of each line so that a later mark writes level 0 alone."""
    for glba in glbas:
        line_end = (glba | 0xFF)
        await env.op(TRK_MARK, line_end, 1)
        model.mark(line_end, 1)
    await env.idle()


async def give_up_line(env, model, glba):
    """Mark one block while every write of its level-0 line fails."""
    address = level0_address(glba)
    env.dram.write_error_lines.add(address)
    answer = await env.op(TRK_MARK, glba, 1)
    model.mark(glba, 1)
    env.dram.write_error_lines.discard(address)
    assert answer["err"] == 0, f"mark answer {answer}"
    return address


async def read_fail_lines(env):
    """FAIL_STATUS and the address of every held line, as firmware reads them."""
    status = await env.cfg_read(FAIL_STATUS)
    lines = []
    for i in range(DRAM_FAIL_LINES):
        low = await env.cfg_read(FAIL_LINE_BASE + 8 * i)
        high = await env.cfg_read(FAIL_LINE_BASE + 8 * i + 4)
        if (status >> i) & 1:
            lines.append(low | (high << 32))
    return status, lines


def repair_line(env, address):
    """Firmware repair of a given-up level-0 line: ones, and its bit set at every level above."""
    env.dram.mem.write(address, b"\xff" * LINE_BYTES)
    index = (address - L0_OFFSET) // LINE_BYTES
    for offset, parent, bit in ((0x0100_0000, index >> 8, index & 0xFF),
                                (0x0010_0000, index >> 16, (index >> 8) & 0xFF),
                                (0x0000_0000, index >> 24, (index >> 16) & 0xFF)):
        parent_address = offset + parent * LINE_BYTES
        value = int.from_bytes(env.dram.mem.read(parent_address, LINE_BYTES), "little")
        value |= 1 << bit
        env.dram.mem.write(parent_address, value.to_bytes(LINE_BYTES, "little"))


@pyuvm.test()
class DramOfferHoldTest(TrkTest):
    """An error response while a write is offered and stalled leaves the offer up until taken."""

    config = dict(seed=71, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        base = 1 << 25
        await prime_lines(env, model, [base + 256 * k for k in range(4)])
        env.dram.write_latency = 40
        met = 0
        for k in range(3):
            failing = base + 256 * k
            stalled = base + 256 * (k + 1)
            log(dut, f"round {k}: B error on line {failing >> 8} while line {stalled >> 8} "
                "is offered and stalled")
            env.dram.write_fail_counts[level0_address(failing)] = 1
            writes = env.dram.writes
            first = env.send_op(TRK_MARK, failing + 8 + k, 1)
            model.mark(failing + 8 + k, 1)
            for _ in range(200):
                await env.wait(1)
                if env.dram.writes > writes:
                    break
            env.dram.hold_writes(True)
            second = env.send_op(TRK_MARK, stalled + 16 + k, 1)
            model.mark(stalled + 16 + k, 1)

            # Hold AW and W past the error response
            for _ in range(80 + 10 * k):
                await env.wait(1)
                if (int(dut.dram_bvalid.value) and int(dut.dram_bresp.value) != 0 and
                        int(dut.dram_awvalid.value) and not int(dut.dram_awready.value)):
                    met += 1
            env.dram.hold_writes(False)
            for event, answer in (first, second):
                await event.wait()
                assert answer["err"] == 0, f"mark answer {answer}"
            await env.idle()
            assert not env.dram.hold_violations, f"offer withdrawn: {env.dram.hold_violations[:4]}"
        assert met > 0, "no error response arrived while a write was offered and stalled"
        for block in sorted(model.written):
            assert env.dram.block_written(0, block), f"block {block} not in the DRAM copy"
        await check_lookups(env, model, range(base, base + 1024, 8), "after the stalled offers")
        assert int(dut.o_fatal.value) == 0, "fatal state entered"
        log(dut, f"{met} error responses met a stalled offer, every offer held until taken")


@pyuvm.test()
class DramReloadErrorTest(TrkTest):
    """A failed level 3 read of RELOAD loads ones, and RELOAD is refused in the fatal state."""

    config = dict(seed=72, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        glba = 1 << 26
        await env.op(TRK_MARK, glba, 8)
        model.mark(glba, 8)
        await env.idle()
        await check_lookups(env, model, [glba], "before the reload")

        # One failed read of level 3 line 0 during RELOAD
        log(dut, "RELOAD with a failed read of level 3 line 0")
        records = len(env.err_records)
        env.dram.error_lines.add(level3_address(glba))
        await cold_restart(env)
        env.dram.error_lines.clear()
        assert int(dut.o_fatal.value) == 0
        await check_lookups(env, model, [glba], "after a failed level 3 reload read")
        await env.wait(20)
        new = [(r["status"]["sc"], r["lba"]) for r in env.err_records[records:]]
        assert (0x81, level3_address(glba)) in new, f"records {new}"

        # A later mark under the line, then a clean reload
        await env.op(TRK_MARK, glba + 300, 1)
        model.mark(glba + 300, 1)
        await env.idle()
        await cold_restart(env)
        await check_lookups(env, model, [glba, glba + 300], "after a clean reload")
        log(dut, "the failed line reloaded as ones, and the DRAM copy kept every mark")

        # RELOAD while fatal
        other = glba + (1 << 20)
        await prime_lines(env, model, [other])
        await give_up_line(env, model, other + 4)
        await env.idle()
        assert int(dut.o_fatal.value) == 1, "fatal state not entered"
        status = await env.cfg_read(TRK_STATUS)
        assert status & TRK_FATAL and not status & TRK_RELOAD_REFUSED, f"TRK_STATUS {status:#x}"
        reads = len(env.dram.read_log)
        await env.cfg_write(TRK_CTRL, 1)
        await env.wait(100)
        status = await env.cfg_read(TRK_STATUS)
        assert not status & TRK_RELOAD_BUSY, f"RELOAD ran in the fatal state: {status:#x}"
        assert status & TRK_RELOAD_REFUSED, f"refusal not shown: TRK_STATUS {status:#x}"
        level3_reads = [a for a in env.dram.read_log[reads:] if a < 0x0010_0000]
        assert not level3_reads, f"level 3 read in the fatal state: {level3_reads}"
        await check_lookups(env, model, [glba, glba + 300], "after the refused reload")
        answer = await env.op(TRK_LOOKUP, other, 8)
        check_never_fill(model, other + 4, answer, "given-up line after the refused reload")
        log(dut, "RELOAD refused in the fatal state, TRK_STATUS.RELOAD_REFUSED set")

        # A hard reset clears both
        await cold_restart(env)
        status = await env.cfg_read(TRK_STATUS)
        assert not status & (TRK_FATAL | TRK_RELOAD_REFUSED), f"TRK_STATUS {status:#x}"
        await check_lookups(env, model, [glba, glba + 300], "after the hard reset")


@pyuvm.test()
class DramFailRegistersTest(TrkTest):
    """Given-up lines and the overflow flag read back, and the documented repair restores them."""

    config = dict(seed=73, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        base = 1 << 28
        lines = [base + 256 * k for k in range(DRAM_FAIL_LINES + 5)]
        await prime_lines(env, model, lines)
        status, held = await read_fail_lines(env)
        assert status == 0 and not held, f"FAIL_STATUS {status:#x} before any failure"

        # One line given up, then a landed rewrite of it
        first = await give_up_line(env, model, lines[0] + 3)
        status, held = await read_fail_lines(env)
        assert held == [first] and not status & FAIL_OVERFLOW, f"{status:#x} {held}"
        assert (await env.cfg_read(TRK_STATUS)) & TRK_FATAL
        await env.op(TRK_MARK, lines[0] + 9, 1)
        model.mark(lines[0] + 9, 1)
        await env.idle()
        status, held = await read_fail_lines(env)
        assert status == 0 and not held, f"rewrite kept the line: {status:#x} {held}"
        log(dut, "a given-up line reads back, and a landed rewrite clears it")

        # Repair of held lines after a hard reset
        given = [await give_up_line(env, model, glba + 5) for glba in lines[1:DRAM_FAIL_LINES]]
        await env.idle()
        status, held = await read_fail_lines(env)
        assert sorted(held) == sorted(given) and not status & FAIL_OVERFLOW, f"{status:#x} {held}"
        await cold_restart(env)
        status, _ = await read_fail_lines(env)
        assert status == 0, f"FAIL_STATUS {status:#x} after the hard reset"
        stale = [glba + 5 for glba in lines[1:DRAM_FAIL_LINES]
                 if not env.dram.block_written(0, glba + 5)]
        assert stale, "no given-up line left stale in DRAM"
        for address in held:
            repair_line(env, address)
        await cold_restart(env)
        for glba in lines[1:DRAM_FAIL_LINES]:
            answer = await env.op(TRK_LOOKUP, glba, 8)
            check_never_fill(model, glba + 5, answer, "after the repair")
        log(dut, f"{len(held)} held lines repaired after the hard reset")

        # More lines given up than held, none of them repaired to ones
        for glba in [lines[0]] + lines[DRAM_FAIL_LINES:]:
            await give_up_line(env, model, glba + 11)
        await env.idle()
        status, held = await read_fail_lines(env)
        assert status & FAIL_OVERFLOW, f"overflow not flagged: {status:#x}"
        assert len(held) == DRAM_FAIL_LINES
        assert set(held) <= {level0_address(glba) for glba in lines}
        await cold_restart(env)
        status, _ = await read_fail_lines(env)
        assert status == 0, f"FAIL_STATUS {status:#x} after the hard reset"
        log(dut, "a fifth line sets FAIL_STATUS.OVERFLOW")


@pyuvm.test()
class DramRetryBoundTest(TrkTest):
    """Every write fails at most RETRIES + 1 times, also behind other failing writes."""

    config = dict(seed=74, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        base = 1 << 29
        lines = [base + 256 * k for k in range(16)]
        await prime_lines(env, model, lines)
        env.dram.write_latency = 40
        attempts = DRAM_WRITE_RETRIES + 1

        # Each write fails its first RETRIES sends, then lands
        log(dut, f"16 writes that fail {DRAM_WRITE_RETRIES} times each")
        start = len(env.dram.write_results)
        for glba in lines:
            env.dram.write_fail_counts[level0_address(glba)] = DRAM_WRITE_RETRIES
        pending = [env.send_op(TRK_MARK, glba + 20, 1) for glba in lines]
        for glba in lines:
            model.mark(glba + 20, 1)
        for event, answer in pending:
            await event.wait()
            assert answer["err"] == 0, f"mark answer {answer}"
        await env.idle()
        assert int(dut.o_fatal.value) == 0, "a write given up after RETRIES failures"
        for glba in lines:
            assert env.dram.block_written(0, glba + 20), f"block {glba + 20} not landed"

        # Every write fails
        log(dut, "16 writes that fail every send")
        env.dram.write_fail_counts.clear()
        start = len(env.dram.write_results)
        env.dram.write_error_lines.update(level0_address(glba) for glba in lines)
        sent = env.cycle
        pending = [env.send_op(TRK_MARK, glba + 30, 1) for glba in lines]
        for glba in lines:
            model.mark(glba + 30, 1)
        for event, answer in pending:
            await event.wait()
            assert answer["err"] == 0, f"mark answer {answer}"
        cycles = env.cycle - sent
        env.dram.write_error_lines.clear()
        await env.idle()
        failures = {}
        for address, error, _ in env.dram.write_results[start:]:
            failures[address] = failures.get(address, 0) + error
        worst = max(failures.values())
        assert all(count == attempts for count in failures.values()), \
            f"failed sends per write {sorted(failures.values())}, bound {attempts}"
        assert int(dut.o_fatal.value) == 1
        log(dut, f"every write given up after {worst} failed sends, last answer after {cycles} "
            "cycles with 40-cycle B responses")


# Cache pipeline model cases. Each counterexample of the cache model is met here by sweeping the
# gap between operations on one line, so that the later one reaches the decide stage in every
# stage of the earlier one whatever the pipeline's exact timing.

MODEL_GAPS = 80
MODEL_SET_LINES = 6


async def model_sequence(env, model, steps, what):
    """Send (kind, glba, nblocks, gap) steps in order and check each lookup against the model."""
    pending = []
    for kind, glba, n, gap in steps:
        await env.wait(gap)
        if kind == TRK_MARK:
            model.mark(glba, n)
            pending.append((kind, glba, None, env.send_op(kind, glba, n)))
        else:
            pending.append((kind, glba, model.lookup(glba, n), env.send_op(kind, glba, n)))
    for kind, glba, expect, (event, answer) in pending:
        await event.wait()
        if kind == TRK_LOOKUP:
            assert answer["dealloc"] == expect, \
                f"{what}: lookup at {glba} reads {answer['dealloc']:08b}, model {expect:08b}"


def model_lines(region, count):
    """Level-0 lines of a region, each under a level-1 line of its own."""
    return [((region << 24) + (k << 16)) // 256 for k in range(count)]


@pyuvm.test()
class ModelLineGapTest(TrkTest):
    """Operations on one cold line at every gap: a lookup behind a mark, two marks, a mark
    behind a lookup, and a fill landing while the operation behind is held on its other level."""

    config = dict(seed=40, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        cases = ["mark then lookup", "mark then mark", "lookup then mark", "fill under a hold"]
        lines = {name: model_lines(8 + i, MODEL_GAPS) for i, name in enumerate(cases)}
        neighbours = [line + 1 for line in lines["fill under a hold"]]
        await warm_bitmap(env, model, [l for group in lines.values() for l in group] + neighbours)
        env.dram.extra = 0
        for gap in range(MODEL_GAPS):
            base = {name: lines[name][gap] * 256 for name in cases}
            x = base["mark then lookup"]
            await model_sequence(env, model, [(TRK_MARK, x + 2, 2, 0), (TRK_LOOKUP, x, 8, gap)],
                                 f"mark then lookup, gap {gap}")
            x = base["mark then mark"]
            await model_sequence(env, model, [(TRK_MARK, x + 1, 1, 0), (TRK_MARK, x + 5, 1, gap),
                                              (TRK_LOOKUP, x, 8, 0)],
                                 f"mark then mark, gap {gap}")
            x = base["lookup then mark"]
            await model_sequence(env, model, [(TRK_LOOKUP, x, 8, 0), (TRK_MARK, x + 3, 3, gap),
                                              (TRK_LOOKUP, x, 8, 0)],
                                 f"lookup then mark, gap {gap}")
            # The neighbour shares the level-1 line and is cached first, so the mark on it
            # writes that line while the lookup behind holds its corrected hit on the cold line
            x = base["fill under a hold"]
            await model_sequence(env, model, [(TRK_LOOKUP, x + 256, 8, 0)], "neighbour")
            await model_sequence(env, model, [(TRK_LOOKUP, x, 8, 0), (TRK_MARK, x + 256 + 4, 1, gap),
                                              (TRK_LOOKUP, x, 8, 0)],
                                 f"fill under a hold, gap {gap}")
            if gap % 16 == 15:
                log(dut, f"gaps 0 to {gap} agree with the model")
        await env.idle()


@pyuvm.test()
class ModelWriteHeldTest(TrkTest):
    """A lookup behind a mark whose write stage waits for the DRAM write channel."""

    config = dict(seed=41, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        lines = model_lines(12, 16)
        await warm_bitmap(env, model, lines)
        for line in lines:
            await model_sequence(env, model, [(TRK_LOOKUP, line * 256, 8, 0)], "warm")
        for gap in range(12):
            x = lines[gap % 12] * 256 + 16 * (gap // 12)
            filler = lines[12 + gap % 4] * 256 + gap
            env.dram.aw.pause = True
            env.dram.w.pause = True
            pending = [env.send_op(TRK_MARK, filler + k * 16, 1) for k in range(3)]
            for k in range(3):
                model.mark(filler + k * 16, 1)
            model.mark(x + 1, 2)
            env.send_op(TRK_MARK, x + 1, 2)
            await env.wait(gap)
            expect = model.lookup(x, 8)
            event, answer = env.send_op(TRK_LOOKUP, x, 8)
            await env.wait(40)
            env.dram.aw.pause = False
            env.dram.w.pause = False
            await event.wait()
            assert answer["dealloc"] == expect, \
                f"held write, gap {gap}: lookup reads {answer['dealloc']:08b}, model {expect:08b}"
            for done, _ in pending:
                await done.wait()
        await env.idle()
        log(dut, "lookups behind a held write agree with the model at 12 gaps")


@pyuvm.test()
class ModelSetConflictTest(TrkTest):
    """Misses in a full level-0 set: victims busy with lookups, an evicted line needed right
    behind, one cold line twice, and dirty victims written back."""

    config = dict(seed=42, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        first = ((13 << 24) + (5 << 16)) // 256
        set_lines = [first + 32 * j for j in range(MODEL_SET_LINES)]
        await warm_bitmap(env, model, set_lines)
        env.dram.extra = 0
        for rounds in range(4):
            # Fill the set, then miss while lookups of every cached line are in flight
            await model_sequence(env, model, [(TRK_LOOKUP, l * 256, 8, 0) for l in set_lines[:4]],
                                 "fill the set")
            await model_sequence(env, model,
                                 [(TRK_LOOKUP, l * 256 + 8, 8, 0) for l in set_lines[:4]] +
                                 [(TRK_LOOKUP, set_lines[4 + rounds % 2] * 256, 8, 0)],
                                 f"miss behind busy ways, round {rounds}")

            # A miss, then at each gap every other line of the set, one of them just evicted
            for gap in range(4):
                victim_line = set_lines[(rounds + gap) % MODEL_SET_LINES]
                others = [l for l in set_lines if l != victim_line]
                steps = [(TRK_LOOKUP, victim_line * 256 + 16, 8, 0)]
                steps += [(TRK_MARK if k == rounds % 5 else TRK_LOOKUP, l * 256 + 24, 2,
                           gap if k == 0 else 0) for k, l in enumerate(others)]
                steps += [(TRK_LOOKUP, l * 256 + 24, 8, 0) for l in others]
                await model_sequence(env, model, steps, f"evicted line behind, gap {gap}")

            # One cold line twice, with a mark between
            line = set_lines[(rounds + 3) % MODEL_SET_LINES]
            await model_sequence(env, model, [(TRK_LOOKUP, l * 256, 8, 0) for l in set_lines
                                              if l != line], "evict")
            await model_sequence(env, model, [(TRK_LOOKUP, line * 256 + 32, 8, 0),
                                              (TRK_MARK, line * 256 + 33, 1, 0),
                                              (TRK_LOOKUP, line * 256 + 32, 8, 0)],
                                 f"one cold line twice, round {rounds}")

        # Dirty every line of the set through the walker, then miss on all of them again
        await env.idle()
        await run_dsm(env, model, 60, [Range(0, 64, l * 256 + 64) for l in set_lines], Limits())
        await env.drain_table()
        for rounds in range(2):
            await model_sequence(env, model, [(TRK_LOOKUP, l * 256 + 64, 8, 0) for l in set_lines] +
                                 [(TRK_LOOKUP, l * 256 + 120, 8, 0) for l in set_lines[::-1]],
                                 f"dirty victims, round {rounds}")
        await check_lookups(env, model, [b for l in set_lines for b in range(l * 256, l * 256 + 256, 8)],
                            "after dirty victims")
        log(dut, "set conflicts agree with the model")


# The stimulus is not known to reach the race that the model found: no set has shown the line
# written twice in the window, so the data checks below are all this case asserts, and
# WritebackReuseTest is the case that fails on a cache without the write-back hold
@pyuvm.test()
class ModelWritebackRaceTest(TrkTest):
    """A mark right behind a miss that started the write-back of the dirty line it marks and
    then took another way, with the write-back's DRAM write held back. The line is evicted and
    read again."""

    config = dict(seed=43, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        gaps = 3
        # Per set: the dirty line, three cached lines, four cold lines and two more. The dirty
        # line lies in another level-2 region, so that the mark of it does not park behind the
        # misses on their shared level-1 and level-2 lines.
        sets = [[((14 << 24) + (2 << 16)) // 256 + g + 32 * j for j in range(10)]
                for g in range(gaps)]
        for lines in sets:
            lines[0] += 1 << 16
        await warm_bitmap(env, model, [l for lines in sets for l in lines])
        env.dram.extra = 0
        for lines in sets:
            await model_sequence(env, model, [(TRK_LOOKUP, l * 256, 8, 0) for l in lines[1:4]],
                                 "cache three ways")
        # Walker clears make the fourth way of every set dirty
        await env.idle()
        await run_dsm(env, model, 61, [Range(0, 16, lines[0] * 256 + 64) for lines in sets],
                      Limits())
        await env.drain_table()
        met = 0
        for gap, lines in enumerate(sets):
            dirty, cached, cold = lines[0], lines[1:4], lines[4:8]
            # Sixteen writes without a B response fill the DRAM port's pending list, so the
            # write-back started below cannot issue its write. Four marks in unwritten regions
            # write four lines each and fit the four answer entries.
            env.dram.b.pause = True
            writes = env.dram.writes
            pending = []
            for k in range(4):
                glba = ((20 + 4 * gap + k) << 24) + 8
                model.mark(glba, 1)
                pending.append(env.send_op(TRK_MARK, glba, 1))
            await env.wait(60)
            assert env.dram.writes - writes == 16, \
                f"set {gap}: {env.dram.writes - writes} writes before the race, 16 expected"

            # Three slow misses take the clean ways, so the fourth finds only the dirty one and
            # starts its write-back. It takes the first way whose fill lands instead, and the
            # mark behind it then hits the dirty line.
            env.dram.latency = 300
            sent = [env.send_op(TRK_LOOKUP, l * 256, 8) for l in cold]
            await env.wait(gap)
            model.mark(dirty * 256 + 70, 2)
            sent.append(env.send_op(TRK_MARK, dirty * 256 + 70, 2))
            await env.wait(450)
            env.dram.b.pause = False
            env.dram.latency = 60
            for event, _ in sent + pending:
                await event.wait()
            address = L0_OFFSET + dirty * LINE_BYTES
            if env.dram.write_log[writes:].count(address) >= 2:
                met += 1

            # Evict the marked line and read it back from DRAM
            await model_sequence(env, model, [(TRK_LOOKUP, l * 256 + 8, 8, 0)
                                              for l in cached + cold + lines[8:]],
                                 f"evict, set {gap}")
            await check_lookups(env, model, range(dirty * 256 + 64, dirty * 256 + 80, 8),
                                f"marked line after its write-back, set {gap}")
        log(dut, f"a mark behind the write-back of its line reads back in {gaps} sets, "
                 f"line written twice in the window in {met}")


def test_trk():
    """Build with Verilator and run every test; any failure fails pytest."""
    import cocotb_tools.runner as cocotb_runner
    from cocotb_tools.runner import get_runner

    # The machine is shared, so the C++ build uses two jobs
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2

    root = Path(__file__).resolve().parents[3]
    here = Path(__file__).resolve().parent
    # A mutant run points these at a patched copy of the sources
    rtl_root = Path(os.environ.get("BNV_RTL_ROOT", root)).resolve()
    # TRK_PARAMS (NAME=VALUE pairs) builds the tracker at other sizes, in its own folder
    params = dict(item.split("=") for item in os.environ.get("TRK_PARAMS", "").split())
    name = "trk" + "".join(f"_{key.lower()}{value}" for key, value in sorted(params.items()))
    build = (Path(os.environ.get("BNV_BUILD_ROOT", root / "build")) / name).resolve()
    files = [rtl_root / "rtl/pkg/bnv_pkg.sv", rtl_root / "rtl/common/bnv_fifo.sv",
             rtl_root / "rtl/common/bnv_ram_sp_model.sv", rtl_root / "rtl/common/bnv_ram_sp.sv",
             rtl_root / "rtl/common/bnv_ram_1r1w.sv", rtl_root / "rtl/cmd/bnv_ns_table.sv"]
    files += [rtl_root / line.strip()
              for line in (rtl_root / "rtl/trk/trk.f").read_text().split()]
    files += [here / "tb_trk.vlt", here / "tb_trk.sv"]
    # Cancel the runner's --public-flat-rw, with which the model evaluated all its logic again
    # whenever the bench drove an input. tb_trk.vlt makes public what the bench reaches
    runner = get_runner("verilator")
    runner.build(sources=files, hdl_toplevel="tb_trk", build_dir=build, always=True,
                 parameters=params,
                 build_args=["--assert", "-Wno-fatal", "-Werror-USERERROR", "-Wno-WIDTHEXPAND", "-Wno-UNUSEDPARAM",
                             "-j", "2", "-O2", "--no-public-flat-rw"],
                 waves=False)
    results = runner.test(hdl_toplevel="tb_trk", test_module="test_trk", build_dir=build,
                          test_dir=build, results_xml=str(build / "results.xml"),
                          extra_env={"PYTHONPATH": f"{here}:{os.environ.get('PYTHONPATH', '')}"},
                          testcase=os.environ.get("TRK_TESTCASE") or None)
    from cocotb_tools.check_results import get_results
    total, failed = get_results(results)
    assert total > 0 and failed == 0, f"{failed} of {total} tracker tests failed"


# Lines of the stale-beat test: written level-0 lines, and other written lines that push them out
STALE_WRITTEN_LINES = 40
STALE_EVICT_LINES = 400


async def watch_dram_ids(env, state):
    """Record AR handshakes whose ID already has a read outstanding, until state["stop"] is set."""
    dut = env.dut
    outstanding = set()
    while not state["stop"]:
        await env.wait(1)
        if not int(dut.rst_n.value):
            outstanding.clear()
            continue
        if int(dut.dram_rvalid.value) and int(dut.dram_rready.value) and int(dut.dram_rlast.value):
            outstanding.discard(int(dut.dram_rid.value))
        if int(dut.dram_arvalid.value) and int(dut.dram_arready.value):
            arid = int(dut.dram_arid.value)
            if arid in outstanding:
                state["reused"].append((env.cycle, arid))
            outstanding.add(arid)


@pyuvm.test()
class DramStalePresentedIdTest(TrkTest):
    """A DRAM R beat on the ID that AR presents before its handshake is dropped, and the line is read."""

    config = dict(seed=41, busy=0)

    async def body(self, dut, env):
        rng = random.Random(41)
        model = AllocModel()
        lines = [(3 << 16) + 5 * i for i in range(STALE_WRITTEN_LINES)]
        glbas = [line * 256 + 8 * rng.randrange(32) for line in lines]
        log(dut, f"{len(lines)} level-0 lines written, then one block of each of {STALE_EVICT_LINES} other lines")
        pending = []
        for glba in glbas:
            pending.append(env.send_op(TRK_MARK, glba, 8))
            model.mark(glba, 8)
        for event, _ in pending:
            await event.wait()
        # A lookup under a clear level-1 bit reads no level-0 line, so the other lines are written too
        others = [(7 << 16) + i for i in range(STALE_EVICT_LINES)]
        for first in range(0, len(others), 64):
            pending = []
            for line in others[first:first + 64]:
                pending.append(env.send_op(TRK_MARK, line * 256 + 255, 1))
                model.mark(line * 256 + 255, 1)
            for event, _ in pending:
                await event.wait()
        await env.idle()

        # Hold ARREADY low, send one beat of zeros with the ID that AR presents, then accept the AR
        state = {"stop": False, "reused": []}
        watcher = cocotb.start_soon(watch_dram_ids(env, state))
        stale_before = env.events["stale_dram_rsp"]
        reads_before = env.dram.reads
        env.dram.ar.pause = True
        pending = [(glba, env.send_op(TRK_LOOKUP, glba, 8)) for glba in glbas]
        for _ in range(2000):
            await env.wait(1)
            if int(dut.dram_arvalid.value):
                break
        assert int(dut.dram_arvalid.value), "no DRAM read for the lookups of evicted lines"
        arid = int(dut.dram_arid.value)
        address = int(dut.dram_araddr.value)
        env.dram.inject_stale_read(arid)
        for _ in range(200):
            await env.wait(1)
            if int(dut.dram_rvalid.value) and int(dut.dram_rready.value) and int(dut.dram_rid.value) == arid:
                break
        assert int(dut.dram_arvalid.value) and int(dut.dram_arid.value) == arid, \
            "AR withdrawn or changed before its handshake"
        stale_cycle = env.cycle
        env.dram.ar.pause = False
        log(dut, f"stale beat of zeros on ID {arid} in cycle {stale_cycle}, while AR presents line {address:#x}")

        for glba, (event, answer) in pending:
            await event.wait()
        await env.idle()
        state["stop"] = True
        await watcher
        wrong = [glba for glba, (_, answer) in pending if answer["dealloc"] != model.lookup(glba, 8)]
        stale = env.events["stale_dram_rsp"] - stale_before
        log(dut, f"{len(pending)} lookups answered, {env.dram.reads - reads_before} DRAM reads, "
                 f"{stale} stale_dram_rsp pulses, {len(wrong)} wrong answers, IDs reused while "
                 f"outstanding {state['reused']}")
        assert not wrong, f"lookups at {wrong[:4]} disagree with the model"
        assert stale == 1, f"{stale} stale_dram_rsp pulses for one stale beat"
        assert not state["reused"], f"DRAM reads issued on an ID still outstanding: {state['reused']}"

        # A B response while the only line write waits on AW
        from cocotbext.axi.axi_channels import AxiBTransaction
        glba = (11 << 16) * 256 + 40
        env.dram.hold_writes(True)
        event, _ = env.send_op(TRK_MARK, glba, 4)
        model.mark(glba, 4)
        for _ in range(2000):
            await env.wait(1)
            if int(dut.dram_awvalid.value):
                break
        assert int(dut.dram_awvalid.value), "no line write for the mark"
        writes = env.dram.writes
        env.dram.b.send_nowait(AxiBTransaction(bid=0, bresp=0))
        await env.wait(20)
        env.dram.hold_writes(False)
        await event.wait()
        await env.idle()
        stale = env.events["stale_dram_rsp"] - stale_before
        log(dut, f"B response before the AW handshake: {stale - 1} stale_dram_rsp pulse, "
                 f"{env.dram.writes - writes} line writes after it")
        assert stale == 2, f"{stale - 1} stale_dram_rsp pulses for one early B response"
        assert env.dram.block_written(0, glba), "the marked line did not reach DRAM"
        assert (await env.op(TRK_LOOKUP, glba - 40, 8))["dealloc"] == model.lookup(glba - 40, 8)


async def watch_b_channel(env, state):
    """Record W beats, B handshakes by ID and stale_dram_rsp pulses, until state["stop"] is set."""
    dut = env.dut
    while not state["stop"]:
        await env.wait(1)
        cycle = env.cycle
        if not int(dut.rst_n.value):
            continue
        if (int(dut.o_evt.value) >> 4) & 1:
            state["stale"].append(cycle)
        if int(dut.dram_wvalid.value) and int(dut.dram_wready.value):
            state["w"].append(cycle)
        if int(dut.dram_bvalid.value) and int(dut.dram_bready.value):
            bid = int(dut.dram_bid.value)
            state["own" if bid == 0 else "foreign"].append(cycle)


def b_channel_state():
    return {"stop": False, "w": [], "own": [], "foreign": [], "stale": []}


def check_stale_pulses(state, what):
    """Each foreign B gives one stale_dram_rsp pulse in the next cycle or the one after."""
    pulses = list(state["stale"])
    late = []
    for cycle in state["foreign"]:
        match = next((p for p in pulses if cycle < p <= cycle + 2), None)
        if match is None:
            late.append(cycle)
        else:
            pulses.remove(match)
    assert not late, f"{what}: foreign B responses at {late[:4]} gave no stale_dram_rsp pulse at once"
    assert not pulses, f"{what}: stale_dram_rsp pulses at {pulses[:4]} without a foreign B"


async def wait_event(env, event, limit, what):
    for _ in range(limit):
        if event.is_set():
            return
        await env.wait(1)
    assert event.is_set(), what


@pyuvm.test()
class DramForeignBidTest(TrkTest):
    """A B response with an ID other than 0 is dropped at once, and the line write waits for its own."""

    config = dict(seed=47, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        glba = 4096
        # Set the parent bits of the line, then read the unit, so the mark writes one line
        await env.op(TRK_MARK, glba + 200, 1)
        model.mark(glba + 200, 1)
        answer = await env.op(TRK_LOOKUP, glba, 8)
        assert answer["dealloc"] == 0xFF, f"unit at {glba} reads {answer['dealloc']:08b}"
        await env.idle()

        # Mark the unit with DRAM answering writes 3,000 cycles after their data
        env.dram.write_latency = 3000
        state = b_channel_state()
        watcher = cocotb.start_soon(watch_b_channel(env, state))
        stale_before = env.events["stale_dram_rsp"]
        errors_before = env.events["dram_err"]
        writes = env.dram.writes
        event, answer = env.send_op(TRK_MARK, glba, 8)
        model.mark(glba, 8)
        for _ in range(500):
            await env.wait(1)
            if state["w"]:
                break
        assert state["w"], "no line write for the mark"
        w_cycle = state["w"][0]

        # Send a B with BID 5 two cycles after the W beat
        await env.wait(1)
        env.dram.inject_b(5, 0)
        await env.wait(40)
        log(dut, f"W beat in cycle {w_cycle}, B with BID 5 in cycles {state['foreign']}, "
                 f"stale pulses in {state['stale']}, mark answered {event.is_set()}")
        assert len(state["foreign"]) == 1, f"B with BID 5 taken in cycles {state['foreign']}"
        check_stale_pulses(state, "BID 5")
        assert not event.is_set(), "the mark answered before its own B response"
        assert env.dram.writes - writes == 1, f"{env.dram.writes - writes} line writes for the mark"

        # Wait for the write's own B, which alone may answer the mark
        await wait_event(env, event, 4000, "the mark did not answer after its own B response")
        own = state["own"]
        log(dut, f"own B in cycles {own}, mark answered in cycle {answer['cycle']}")
        assert len(own) == 1 and own[0] - w_cycle >= 3000, f"own B responses in cycles {own}"
        assert answer["err"] == 0
        await env.idle()
        state["stop"] = True
        await watcher
        check_stale_pulses(state, "after the own B")
        assert env.events["stale_dram_rsp"] - stale_before == 1, f"events {env.events}"
        assert env.events["dram_err"] == errors_before, f"events {env.events}"
        assert env.dram.writes - writes == 1, "the line write was sent again"
        for block in range(glba, glba + 8):
            assert env.dram.block_written(0, block), f"block {block} not in the DRAM copy"
        await check_lookups(env, model, [glba, glba + 200], "after the foreign B")


# Rate of foreign B responses while a write waits, and marks of the random variant
FOREIGN_B_PERIOD = 25
FOREIGN_B_MARKS = 160


async def inject_foreign_b(env, rng, state):
    """Send B responses with IDs 1 to 63 at random while DRAM holds a write's B."""
    while not state["stop"]:
        await env.wait(1)
        if env.dram.b_due and rng.randrange(FOREIGN_B_PERIOD) == 0:
            env.dram.inject_b(rng.randrange(1, 64), rng.choice((0, 0, 2, 3)))
            state["sent"] += 1


@pyuvm.test()
class DramForeignBidRandomTest(TrkTest):
    """Random marks and lookups with foreign-ID B responses while line writes wait for theirs."""

    config = dict(seed=48, dram_busy=20)

    async def body(self, dut, env):
        rng = random.Random(48 + SEED_OFFSET)
        model = AllocModel()
        lines = [(5 << 16) + 3 * i for i in range(6)]
        units = [line * 256 + 8 * k for line in lines for k in range(32)]
        rng.shuffle(units)
        env.dram.write_latency = 300
        errors_before = env.events["dram_err"]
        stale_before = env.events["stale_dram_rsp"]
        state = b_channel_state()
        state["sent"] = 0
        watcher = cocotb.start_soon(watch_b_channel(env, state))
        injector = cocotb.start_soon(inject_foreign_b(env, rng, state))

        # Mark fresh blocks only, so every mark writes its level-0 line
        log(dut, f"{FOREIGN_B_MARKS} marks of fresh blocks, B responses after 300 cycles")
        marks = []
        queue = units[:FOREIGN_B_MARKS]
        while queue:
            pending = []
            for _ in range(rng.randrange(1, 11)):
                if not queue:
                    break
                unit = queue.pop()
                first = rng.randrange(8)
                count = rng.randrange(1, 9 - first)
                event, answer = env.send_op(TRK_MARK, unit + first, count)
                model.mark(unit + first, count)
                marks.append((answer, len(state["w"])))
                pending.append(event)
                if rng.randrange(3) == 0:
                    pending.append(env.send_op(TRK_LOOKUP, rng.choice(units), 8)[0])
            for event in pending:
                await wait_event(env, event, 20000, "an operation did not answer")
        await env.idle()
        await env.wait(20)
        state["stop"] = True
        await watcher
        await injector

        log(dut, f"{len(state['w'])} line writes, {len(state['own'])} own B responses, "
                 f"{state['sent']} foreign B responses sent, {len(state['foreign'])} taken, "
                 f"{len(state['stale'])} stale pulses")
        assert state["sent"] > 20, f"only {state['sent']} foreign B responses sent"
        assert len(state["foreign"]) == state["sent"], "foreign B responses lost"
        check_stale_pulses(state, "random foreign B responses")
        assert env.events["stale_dram_rsp"] - stale_before == state["sent"], f"events {env.events}"
        assert env.events["dram_err"] == errors_before, f"foreign B errors counted: {env.events}"
        assert len(state["own"]) == len(state["w"]), \
            f"{len(state['w'])} line writes and {len(state['own'])} own B responses"

        # Check that no mark answers before the own B responses of the writes ahead of it
        early = [answer["uid"] for answer, before in marks
                 if sum(1 for c in state["own"] if c < answer["cycle"]) < before]
        assert not early, f"marks {early[:4]} answered before the B responses of earlier writes"
        for block in sorted(model.written):
            assert env.dram.block_written(0, block), f"block {block} not in the DRAM copy"
        await check_lookups(env, model, units, "after the foreign B responses")


@pyuvm.test()
class DeallocHeldWalkerTest(TrkTest):
    """The walker clears nothing while the back end holds a deallocate, and goes on once it is taken."""

    config = dict(seed=45)

    async def body(self, dut, env):
        model = AllocModel()
        region = 6 << 24
        start, length = region - 16, (1 << 24) + 32
        blocks = [region - 8, region + 4096, region + (1 << 24) + 8]
        for glba in blocks:
            await env.op(TRK_MARK, glba, 8)
            model.mark(glba, 8)
        await firmware_flush(env)
        assert all(env.dram.block_written(0, glba) for glba in blocks), "marks not in DRAM after the flush"

        # The range has a partial level-0 line at each end and one whole level-3 bit
        env.be_ready_hold = True
        writes = env.dram.writes
        event, result = env.send_dsm(62, 3, [Range(0, length, start)], nsze=1 << 36)
        await env.wait(400)
        answer = await env.op(TRK_LOOKUP, region + 4096, 8)
        assert answer["dealloc"] == 0xFF, "lookup of the held range does not read deallocated"
        await env.cfg_write(TRK_CTRL, 2)
        await env.wait(200)
        assert (await env.cfg_read(TRK_STATUS)) & 2, "firmware flush ended with a deallocate held"
        assert not env.dealloc_requests(), "a deallocate left while the back end held its ready low"
        log(dut, f"deallocate held 600 cycles: {env.dram.writes - writes} DRAM writes, "
                 f"{await env.table_used()} entries")
        assert env.dram.writes == writes, \
            f"{env.dram.writes - writes} bitmap writes before the back end took the deallocate"
        assert all(env.dram.block_written(0, glba) for glba in blocks), \
            "DRAM bitmap cleared before the back end took the deallocate"

        # Once the deallocate is taken the walker retires the range and the flush ends
        env.be_ready_hold = False
        await event.wait()
        assert result["status"] == SUCCESS, f"DSM status {result['status']}"
        assert [(d["glba"], d["nblocks"]) for d in env.dealloc_requests()] == [(start, length)]
        model.deallocate(start, length)
        cycles = await firmware_flush(env)
        log(dut, f"walker and flush done {cycles} cycles after the deallocate was taken")
        for glba in blocks:
            for block in range(glba, glba + 8):
                assert not env.dram.block_written(0, block), f"block {block} still written in DRAM"
        await check_lookups(env, model, blocks, "after the held deallocate")


@pyuvm.test()
class DeallocSlowPairTest(TrkTest):
    """Behind a full table, the walker steps accepted entries while the next job's deallocates wait."""

    config = dict(seed=46, busy=0)

    async def body(self, dut, env):
        model = AllocModel()
        env.enable = 0
        first = [Range(0, 0xFFFFF0, (i << 24) + 5) for i in range(256)]
        await run_dsm(env, model, 11, first, Limits(), nsze=1 << 36)
        assert await env.table_used() == 256, "first job did not fill the table"

        # Hold the back end while the second job enters behind the full table. The walker runs
        # only for the inserts that wait, so every one of them needs a retirement
        env.step_check = True
        env.be_ready_hold = True
        second = [Range(0, 0xFFFFF0, ((256 + i) << 24) + 3) for i in range(256)]
        status, processed = dsm_evaluate(second, Limits(), 1 << 36, 0, 1)
        before = len(env.dealloc_requests())
        event, result = env.send_dsm(12, 4, second, nsze=1 << 36)
        await env.wait(3000)
        held_steps = env.steps_while_held
        log(dut, f"back end held 3,000 cycles: {env.step_clears} walker clears, "
                 f"{held_steps} of them while a deallocate waited, {await env.table_used()} entries")
        assert len(env.dealloc_requests()) == before, "a deallocate left while the back end was held"
        assert held_steps > 0, "the walker stopped on every entry while one deallocate waited"

        # Take one deallocate every 40 cycles
        env.be_dealloc_gap = 40
        env.be_ready_hold = False
        start = env.cycle
        await event.wait()
        assert result["status"] == status, f"DSM status {result['status']}, model {status}"
        assert [(d["glba"], d["nblocks"]) for d in env.dealloc_requests()[before:]] == \
            [(slba, clip) for _, slba, clip, _ in processed], "deallocate requests of the second job"
        for _, slba, clip, _ in processed:
            model.deallocate(slba, clip)
        slow_steps = env.steps_while_held - held_steps
        log(dut, f"one deallocate taken every 40 cycles: second job done {result['cycle'] - start} "
                 f"cycles after the release, {slow_steps} walker clears while a deallocate waited")
        assert slow_steps > 0, "the walker stopped while the slow back end held a deallocate"

        env.be_dealloc_gap = 0
        env.enable = 1
        await env.drain_table()
        env.step_check = False
        log(dut, f"{env.step_clears} walker clears checked, {len(env.step_violations)} outside "
                 f"taken deallocates")
        assert not env.step_violations, \
            f"walker clears before the back end took their deallocate: {env.step_violations[:4]}"
        blocks = [(i << 24) + 4 for i in range(0, 512, 37)] + [(i << 24) + 0xFFFFF8 for i in range(0, 512, 41)]
        await check_lookups(env, model, blocks, "after the slow pair")


@pyuvm.test()
class DeallocHeldSplitTest(TrkTest):
    """A write splits an entry whose deallocate is held; no piece is stepped until it is taken."""

    config = dict(seed=47)

    async def body(self, dut, env):
        model = AllocModel()
        done_start, done_length = (9 << 24) + 7, 600
        held_start, held_length = (10 << 24) + 9, 3000
        mark_glba = held_start + 1500
        written = [held_start - 8, mark_glba, held_start + held_length]
        for glba in written:
            await env.op(TRK_MARK, glba, 4)
            model.mark(glba, 4)
        env.enable = 0
        await run_dsm(env, model, 13, [Range(0, done_length, done_start)], Limits())

        # Hold the back end, insert the second range and split it with a write
        env.step_check = True
        env.be_ready_hold = True
        event, result = env.send_dsm(14, 5, [Range(0, held_length, held_start)])
        for _ in range(100):
            await env.wait(10)
            if await env.table_used() == 2:
                break
        assert await env.table_used() == 2, "held range not inserted"
        answer = await env.op(TRK_MARK, mark_glba, 4)
        assert answer["op"] == TRK_MARK
        assert await env.table_used() == 3, "the write did not split the held range"

        # The accepted range retires, the two pieces of the held one stay
        env.enable = 1
        await env.wait(1500)
        used = await env.table_used()
        log(dut, f"back end held 1,500 cycles with the walker on: {env.step_clears} walker clears, "
                 f"{used} entries")
        assert not env.dealloc_requests()[1:], "the held deallocate left"
        assert not env.step_violations, \
            f"walker cleared blocks of the held range: {env.step_violations[:4]}"
        assert used == 2, f"{used} entries, the accepted range was not retired beside the held one"

        # Once taken, both pieces retire and the write stays
        env.be_ready_hold = False
        await event.wait()
        assert result["status"] == SUCCESS, f"DSM status {result['status']}"
        model.deallocate(held_start, held_length)
        model.mark(mark_glba, 4)
        await env.drain_table()
        env.step_check = False
        assert not env.step_violations, \
            f"walker clears before the back end took their deallocate: {env.step_violations[:4]}"
        log(dut, f"pieces retired after the accept, {env.step_clears} walker clears checked")
        blocks = list(range(done_start - 8, done_start + done_length + 8, 8))
        blocks += list(range(held_start - 8, held_start + held_length + 8, 8))
        await check_lookups(env, model, blocks, "after the held split")
