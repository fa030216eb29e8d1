"""Protection engine tests"""

import random

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, SimTimeoutError, Timer, with_timeout
from cocotb.utils import get_sim_time
from pyuvm import ConfigDB, uvm_test

from bnv_types import (BE_WBEAT, PI_CHECK, PI_CTX, PI_INSERT, PI_PASS, ST_APPTAG_ERROR,
                       ST_GUARD_ERROR, ST_REFTAG_ERROR, ST_SUCCESS)
from pi_env import SIDES, PiConfig, PiEnv
from pi_model import BEAT, crc16_bitwise, crc16_t10dif, expected_ref, pi_bytes
from stream_agent import send

# The test classes keep the names that the test plan uses.
# pylint: disable=invalid-name


class Unit:
    """One unit in media layout: block data, then 8 metadata bytes per block."""

    def __init__(self, rng, slot, mode, pi_type, lbads4k, nblocks, meta=True):
        self.block = 4096 if lbads4k else 512
        self.ctx = dict(slot=slot, mode=mode, pi_type=pi_type, lbads4k=int(lbads4k),
                        nblocks=nblocks, prchk=rng.randrange(8), reftag=rng.getrandbits(32),
                        apptag=rng.getrandbits(16), appmask=rng.getrandbits(16), skip=0)
        self.data = [bytearray(rng.getrandbits(8) for _ in range(self.block))
                     for _ in range(nblocks)]
        self.meta = [bytearray(rng.getrandbits(8) for _ in range(8)) for _ in range(nblocks)]
        self.has_meta = meta
        meta_beats = 1 if lbads4k else (nblocks + 3) // 4
        self.pad = bytearray(rng.getrandbits(8) for _ in range(meta_beats * BEAT - nblocks * 8))

    def good_pi(self, index):
        return pi_bytes(crc16_t10dif(self.data[index]), self.ctx["apptag"],
                        expected_ref(self.ctx, index))

    def media(self):
        raw = b"".join(self.data)
        if self.has_meta:
            raw += b"".join(self.meta) + self.pad
        return [int.from_bytes(raw[i:i + BEAT], "little") for i in range(0, len(raw), BEAT)]

    def beats(self, gen=0):
        words = self.media()
        return [BE_WBEAT.pack(slot=self.ctx["slot"], gen=gen, data=w, last=int(i == len(words) - 1))
                for i, w in enumerate(words)]


def random_unit(rng, slot, mode):
    lbads4k = rng.random() < 0.25
    nblocks = 1 if lbads4k else rng.randint(1, 8)
    return Unit(rng, slot, mode, rng.randint(1, 3), lbads4k, nblocks)


class PiTest(uvm_test):
    """Clock, reset, the unit runner and the final checks shared by every test."""

    seed = 0
    busy = 0.0

    def build_phase(self):
        self.cfg = PiConfig(self.seed, self.busy)
        ConfigDB().set(None, "*", "PI_CFG", self.cfg)
        self.env = PiEnv.create("env", self)

    async def run_phase(self):
        self.raise_objection()
        try:
            dut = cocotb.top
            self.dut = dut
            self.rng = random.Random(self.cfg.seed)
            cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
            await ClockCycles(dut.clk, 5)
            dut.rst_n.value = 1
            await ClockCycles(dut.clk, 2)
            await self.body()
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def check_phase(self):
        errors = self.env.errors()
        for side in SIDES:
            board = self.env.boards[side]
            if board.pending():
                errors.append(f"{side}: {board.pending()} units never answered")
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"

    async def queue_units(self, side, units):
        for unit in units:
            await send(self.env.seqr(side, "ctx"), PI_CTX.pack(**unit.ctx))
            await send(self.env.seqr(side, "in"), *unit.beats())

    async def run_units(self, side, units, limit=200000):
        """Stream units through one direction and return the scoreboard's records."""
        board = self.env.boards[side]
        base = len(board.units)
        await self.queue_units(side, units)
        deadline = get_sim_time("ns") + 2 * limit
        while len(board.units) - base < len(units):
            board.answered.clear()
            left = deadline - get_sim_time("ns")
            if left <= 0:
                raise AssertionError("protection engine stopped making progress")
            try:
                await with_timeout(board.answered.wait(), left, "ns")
            except SimTimeoutError:
                raise AssertionError("protection engine stopped making progress") from None
        errors = self.env.errors()
        assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"
        return board.units[base:]


@pyuvm.test()
class crc_reference(PiTest):
    """The Python CRC gives the CRC-16/T10-DIF check value."""

    async def body(self):
        value = crc16_t10dif(b"123456789")
        self.logger.info(f"CRC-16/T10-DIF of '123456789' is {value:04X}")
        assert value == 0xD0DB
        assert crc16_bitwise(b"123456789") == 0xD0DB

        # Compare the table-driven CRC with the bitwise one on random blocks
        rng = random.Random(self.cfg.seed)
        for length in (1, 2, 31, 512, 4096):
            data = bytes(rng.getrandbits(8) for _ in range(length))
            assert crc16_t10dif(data) == crc16_bitwise(data), f"CRCs differ on {length} bytes"


@pyuvm.test()
class insert_then_check(PiTest):
    """Insert PI on the write side, then check what was inserted on the read side."""

    seed = 11
    busy = 0.3

    async def body(self):
        rng = self.rng
        for round_index in range(6):
            units = [random_unit(rng, rng.randrange(128), PI_INSERT) for _ in range(8)]
            written = await self.run_units("wr", units)
            for unit, record in zip(units, written):
                assert record.result["slot"] == unit.ctx["slot"]
                assert record.result["status"] == ST_SUCCESS
                # Read back the beats as written, with the PI the engine inserted
                unit.ctx["mode"] = PI_CHECK
                unit.ctx["prchk"] = 7
                unit.ctx["appmask"] = 0xFFFF
                raw = b"".join(BE_WBEAT.unpack(word)["data"].to_bytes(BEAT, "little")
                               for word in record.beats_out)
                end = unit.ctx["nblocks"] * unit.block
                inserted = [raw[end + 8 * i:end + 8 * i + 8] for i in range(unit.ctx["nblocks"])]
                assert inserted == [unit.good_pi(i) for i in range(unit.ctx["nblocks"])], \
                    f"inserted PI differs (slot {unit.ctx['slot']})"
                unit.meta = [bytearray(pi) for pi in inserted]
            checked = await self.run_units("rd", units)
            for unit, record in zip(units, checked):
                assert record.beats_out == unit.beats(), "checked beats changed"
                assert record.result["status"] == ST_SUCCESS, \
                    f"clean unit failed with {record.result['status']:#x}"
            self.logger.info(f"round {round_index}: {len(units)} units inserted and checked")


@pyuvm.test()
class error_injection(PiTest):
    """Corrupt data, application tag or reference tag and check status and poison."""

    seed = 23
    busy = 0.2

    async def body(self):
        rng = self.rng
        counts = {ST_GUARD_ERROR: 0, ST_APPTAG_ERROR: 0, ST_REFTAG_ERROR: 0, ST_SUCCESS: 0}
        for round_index in range(16):
            units = []
            for _ in range(6):
                unit = random_unit(rng, rng.randrange(128), PI_CHECK)
                unit.ctx["pi_type"] = rng.choice([1, 2, 3])
                unit.meta = [bytearray(unit.good_pi(i)) for i in range(unit.ctx["nblocks"])]
                for _ in range(rng.randint(0, 2)):
                    index = rng.randrange(unit.ctx["nblocks"])
                    field = rng.choice(["data", "app", "ref", "escape", "skip"])
                    if field == "data":
                        unit.data[index][rng.randrange(unit.block)] ^= 1 << rng.randrange(8)
                    elif field == "app":
                        unit.meta[index][2 + rng.randrange(2)] ^= 1 << rng.randrange(8)
                    elif field == "ref":
                        unit.meta[index][4 + rng.randrange(4)] ^= 1 << rng.randrange(8)
                    elif field == "escape":
                        unit.meta[index][2:4] = b"\xff\xff"
                        if rng.random() < 0.5:
                            unit.meta[index][4:8] = b"\xff\xff\xff\xff"
                        unit.meta[index][0] ^= 0x55
                    else:
                        unit.ctx["skip"] |= 1 << index
                        unit.meta[index][0] ^= 0xAA
                units.append(unit)
            side = SIDES[round_index % 2]
            records = await self.run_units(side, units)
            for unit, record in zip(units, records):
                counts[record.expect_status] += 1
                got = [BE_WBEAT.unpack(b) for b in record.beats_out]
                expect = [BE_WBEAT.unpack(b) for b in unit.beats()]
                if side == "wr" and record.expect_status != ST_SUCCESS:
                    expect[-1]["poison"] = 1
                assert got == expect, "beats differ from input apart from poison"
            self.logger.info(f"round {round_index} on {'write' if side == 'wr' else 'read'} "
                             f"side: statuses so far {({f'{k:#x}': v for k, v in counts.items()})}")
        assert all(counts.values()), f"not every outcome was exercised: {counts}"


@pyuvm.test()
class pass_through(PiTest):
    """PI_PASS forwards beats unchanged, with or without metadata beats."""

    seed = 37
    busy = 0.5

    async def body(self):
        rng = self.rng
        units = []
        for _ in range(10):
            unit = random_unit(rng, rng.randrange(128), PI_PASS)
            unit.has_meta = rng.random() < 0.5
            units.append(unit)
        for side in SIDES:
            records = await self.run_units(side, units)
            for unit, record in zip(units, records):
                assert record.beats_out == unit.beats()
                assert record.result["slot"] == unit.ctx["slot"]
                assert record.result["status"] == ST_SUCCESS
        self.logger.info(f"{len(units)} pass-through units on each side")


@pyuvm.test()
class full_rate(PiTest):
    """With no stalls, one beat per cycle enters and leaves."""

    seed = 41

    async def body(self):
        units = [Unit(self.rng, i, PI_INSERT, 1, False, 8) for i in range(4)]
        total = sum(len(u.beats()) for u in units)
        begin = get_sim_time("ns")
        records = await self.run_units("wr", units)
        cycles = round((records[-1].result_time - begin) / 2)
        self.logger.info(f"{total} beats in {cycles} cycles")
        assert cycles <= total + 12, "write direction does not sustain one beat per cycle"


@pyuvm.test()
class reset_under_traffic(PiTest):
    """Reset in mid-unit, nothing taken during it, a context in the first cycle after."""

    seed = 53
    busy = 0.2

    async def body(self):
        dut, env, rng = self.dut, self.env, self.rng
        for side in SIDES:
            await self.queue_units(side, [random_unit(rng, rng.randrange(128), PI_INSERT)
                                          for _ in range(4)])
        await ClockCycles(dut.clk, 60)
        self.logger.info("reset asserted in mid-unit")
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        for side in SIDES:
            env.driver(side, "ctx").flush()
            env.driver(side, "in").flush()
        for cycle in range(6):
            await RisingEdge(dut.clk)
            for name in ("wr_ctx_ready", "wr_in_ready", "wr_out_valid", "wr_res_valid",
                         "rd_ctx_ready", "rd_in_ready", "rd_out_valid", "rd_res_valid"):
                assert int(getattr(dut, name).value) == 0, f"{name} high in reset cycle {cycle}"
        for board in env.boards.values():
            board.restart()
        unit = random_unit(rng, 5, PI_INSERT)
        dut.rst_n.value = 1
        (item,) = await send(env.seqr("wr", "ctx"), PI_CTX.pack(**unit.ctx), at_once=True)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        assert item.accepted.is_set(), "context not taken in the first cycle after reset"
        self.logger.info("context taken in the first cycle after reset")
        board = env.boards["wr"]
        base = len(board.units)
        await send(env.seqr("wr", "in"), *unit.beats())
        for _ in range(20000):
            await RisingEdge(dut.clk)
            if len(board.units) > base:
                break
        assert len(board.units) > base, "first unit after reset not answered"
        first = board.units[base]
        assert first.ctx == unit.ctx and first.result["status"] == ST_SUCCESS
        assert not env.errors(), f"first unit after reset is wrong: {env.errors()[0]}"
        units = [random_unit(rng, rng.randrange(128), PI_INSERT) for _ in range(6)]
        records = await self.run_units("wr", units)
        for unit, record in zip(units, records):
            raw = b"".join(BE_WBEAT.unpack(word)["data"].to_bytes(BEAT, "little")
                           for word in record.beats_out)
            end = unit.ctx["nblocks"] * unit.block
            assert all(raw[end + 8 * i:end + 8 * i + 8] == unit.good_pi(i)
                       for i in range(unit.ctx["nblocks"])), "inserted PI differs after reset"
        self.logger.info("traffic after reset checked")
