"""Protection engine test: bnv_pi_wr insert, then bnv_pi_rd check, on random units."""

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))

from bnv_types import (BE_WBEAT, PI_CHECK, PI_CTX, PI_INSERT, PI_PASS, PI_RES,  # noqa: E402
                       ST_APPTAG_ERROR, ST_GUARD_ERROR, ST_REFTAG_ERROR, ST_SUCCESS)
from streams import Sink, Source  # noqa: E402

BEAT = 32
T10_POLY = 0x8BB7


def crc16_t10dif(data):
    crc = 0
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ T10_POLY) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def pi_bytes(guard, app, ref):
    return guard.to_bytes(2, "big") + app.to_bytes(2, "big") + ref.to_bytes(4, "big")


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

    def expect_ref(self, index):
        if self.ctx["pi_type"] == 3:
            return self.ctx["reftag"]
        return (self.ctx["reftag"] + index) & 0xFFFFFFFF

    def good_pi(self, index):
        return pi_bytes(crc16_t10dif(self.data[index]), self.ctx["apptag"], self.expect_ref(index))

    def media(self, meta=None):
        raw = b"".join(self.data)
        if self.has_meta:
            raw += b"".join(meta if meta is not None else self.meta) + self.pad
        return [int.from_bytes(raw[i:i + BEAT], "little") for i in range(0, len(raw), BEAT)]

    def beats(self, gen=0, meta=None):
        words = self.media(meta)
        return [BE_WBEAT.pack(slot=self.ctx["slot"], gen=gen, data=w, last=int(i == len(words) - 1))
                for i, w in enumerate(words)]

    def check_status(self):
        """First failing block, guard before application tag before reference tag."""
        ctx = self.ctx
        if ctx["mode"] != PI_CHECK or ctx["pi_type"] == 0:
            return ST_SUCCESS
        for index, meta in enumerate(self.meta):
            guard = int.from_bytes(meta[0:2], "big")
            app = int.from_bytes(meta[2:4], "big")
            ref = int.from_bytes(meta[4:8], "big")
            if (ctx["skip"] >> index) & 1:
                continue
            if app == 0xFFFF and (ctx["pi_type"] != 3 or ref == 0xFFFFFFFF):
                continue
            if ctx["prchk"] & 4 and guard != crc16_t10dif(self.data[index]):
                return ST_GUARD_ERROR
            if ctx["prchk"] & 2 and (app ^ ctx["apptag"]) & ctx["appmask"]:
                return ST_APPTAG_ERROR
            if ctx["prchk"] & 1 and ctx["pi_type"] != 3 and ref != self.expect_ref(index):
                return ST_REFTAG_ERROR
        return ST_SUCCESS


class Side:
    """Context, beat and result streams of one direction."""

    def __init__(self, dut, prefix, rng, busy):
        sig = lambda name: getattr(dut, f"{prefix}_{name}")  # noqa: E731
        self.ctx = Source(dut.clk, sig("ctx_valid"), sig("ctx_ready"), sig("ctx"), rng, busy)
        self.beats = Source(dut.clk, sig("in_valid"), sig("in_ready"), sig("in"), rng, busy)
        self.out = Sink(dut.clk, sig("out_valid"), sig("out_ready"), sig("out"), rng, busy, dut.rst_n)
        self.res = Sink(dut.clk, sig("res_valid"), sig("res_ready"), sig("res"), rng, busy, dut.rst_n)
        for stream in (self.ctx, self.beats, self.out, self.res):
            cocotb.start_soon(stream.run())

    async def run_units(self, clk, units, beat_lists, limit=200000):
        out_base = len(self.out.items)
        res_base = len(self.res.items)
        for unit, beats in zip(units, beat_lists):
            self.ctx.send(PI_CTX.pack(**unit.ctx))
            for beat in beats:
                self.beats.send(beat)
        total = sum(len(b) for b in beat_lists)
        for _ in range(limit):
            await RisingEdge(clk)
            if len(self.out.items) - out_base >= total and len(self.res.items) - res_base >= len(units):
                break
        else:
            raise AssertionError("protection engine stopped making progress")
        outs = list(self.out.items)[out_base:]
        results = list(self.res.items)[res_base:]
        per_unit = []
        for beats in beat_lists:
            per_unit.append(outs[:len(beats)])
            outs = outs[len(beats):]
        return per_unit, [PI_RES.unpack(r) for r in results]


async def start(dut, seed, busy):
    # A seed offset from the environment gives other fixed streams for soak runs
    rng = random.Random(seed + 1000 * int(os.environ.get("BNV_SEED_OFFSET", "0")))
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    wr = Side(dut, "wr", rng, busy)
    rd = Side(dut, "rd", rng, busy)
    await ClockCycles(dut.clk, 5)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)
    return rng, wr, rd


def random_unit(rng, slot, mode):
    lbads4k = rng.random() < 0.25
    nblocks = 1 if lbads4k else rng.randint(1, 8)
    return Unit(rng, slot, mode, rng.randint(1, 3), lbads4k, nblocks)


def unpack_beat(word):
    return BE_WBEAT.unpack(word)


@cocotb.test()
async def crc_reference(dut):
    """The Python CRC gives the CRC-16/T10-DIF check value."""
    value = crc16_t10dif(b"123456789")
    dut._log.info("CRC-16/T10-DIF of '123456789' is %04X", value)
    assert value == 0xD0DB


@cocotb.test()
async def insert_then_check(dut):
    """Insert PI on the write side, then check it on the read side."""
    rng, wr, rd = await start(dut, 11, 0.3)
    for round_index in range(6):
        units = [random_unit(rng, rng.randrange(128), PI_INSERT) for _ in range(8)]
        outs, results = await wr.run_units(dut.clk, units, [u.beats() for u in units])
        for unit, out, res in zip(units, outs, results):
            good = [unit.good_pi(i) for i in range(unit.ctx["nblocks"])]
            expect = unit.beats(meta=good)
            assert out == expect, f"inserted beats differ (slot {unit.ctx['slot']})"
            assert res["slot"] == unit.ctx["slot"] and res["status"] == ST_SUCCESS
            unit.meta = [bytearray(g) for g in good]
            unit.ctx["mode"] = PI_CHECK
            unit.ctx["prchk"] = 7
            unit.ctx["appmask"] = 0xFFFF
        outs, results = await rd.run_units(dut.clk, units, [u.beats() for u in units])
        for unit, out, res in zip(units, outs, results):
            assert out == unit.beats(), "checked beats changed"
            assert res["status"] == ST_SUCCESS, f"clean unit failed with {res['status']:#x}"
        dut._log.info("round %d: %d units inserted and checked", round_index, len(units))


@cocotb.test()
async def error_injection(dut):
    """Corrupt data, application tag or reference tag and check status and poison."""
    rng, wr, rd = await start(dut, 23, 0.2)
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
        side = wr if round_index % 2 == 0 else rd
        outs, results = await side.run_units(dut.clk, units, [u.beats() for u in units])
        for unit, out, res in zip(units, outs, results):
            expect_status = unit.check_status()
            counts[expect_status] += 1
            assert res["status"] == expect_status, (
                f"status {res['status']:#x}, expected {expect_status:#x}, ctx {unit.ctx}")
            expect = [unpack_beat(b) for b in unit.beats()]
            got = [unpack_beat(b) for b in out]
            if side is wr and expect_status != ST_SUCCESS:
                expect[-1]["poison"] = 1
            assert got == expect, "beats differ from input apart from poison"
        dut._log.info("round %d on %s side: statuses so far %s", round_index,
                      "write" if side is wr else "read", {f"{k:#x}": v for k, v in counts.items()})
    assert all(counts.values()), f"not every outcome was exercised: {counts}"


@cocotb.test()
async def pass_through(dut):
    """PI_PASS forwards beats unchanged, with or without metadata beats."""
    rng, wr, rd = await start(dut, 37, 0.5)
    units = []
    for _ in range(10):
        unit = random_unit(rng, rng.randrange(128), PI_PASS)
        unit.has_meta = rng.random() < 0.5
        units.append(unit)
    for side in (wr, rd):
        outs, results = await side.run_units(dut.clk, units, [u.beats() for u in units])
        for unit, out, res in zip(units, outs, results):
            assert out == unit.beats()
            assert res["slot"] == unit.ctx["slot"] and res["status"] == ST_SUCCESS
    dut._log.info("%d pass-through units on each side", len(units))


@cocotb.test()
async def full_rate(dut):
    """With no stalls, one beat per cycle enters and leaves."""
    rng, wr, rd = await start(dut, 41, 0.0)
    units = [Unit(rng, i, PI_INSERT, 1, False, 8) for i in range(4)]
    beats = [u.beats() for u in units]
    total = sum(len(b) for b in beats)
    begin = cocotb.utils.get_sim_time("ns")
    await wr.run_units(dut.clk, units, beats)
    cycles = (cocotb.utils.get_sim_time("ns") - begin) / 2
    dut._log.info("%d beats in %d cycles", total, cycles)
    assert cycles <= total + 12, "write direction does not sustain one beat per cycle"


@cocotb.test()
async def reset_under_traffic(dut):
    """Reset in mid-unit, nothing taken during it, a context in the first cycle after."""
    rng, wr, rd = await start(dut, 53, 0.2)
    for side in (wr, rd):
        for _ in range(4):
            unit = random_unit(rng, rng.randrange(128), PI_INSERT)
            side.ctx.send(PI_CTX.pack(**unit.ctx))
            for beat in unit.beats():
                side.beats.send(beat)
    await ClockCycles(dut.clk, 60)
    dut._log.info("reset asserted in mid-unit")
    dut.rst_n.value = 0
    await RisingEdge(dut.clk)
    for side in (wr, rd):
        side.ctx.flush()
        side.beats.flush()
    for cycle in range(6):
        await RisingEdge(dut.clk)
        for name in ("wr_ctx_ready", "wr_in_ready", "wr_out_valid", "wr_res_valid",
                     "rd_ctx_ready", "rd_in_ready", "rd_out_valid", "rd_res_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset cycle {cycle}"
    for side in (wr, rd):
        side.out.items.clear()
        side.res.items.clear()
    unit = random_unit(rng, 5, PI_INSERT)
    sent = Event()
    dut.rst_n.value = 1
    wr.ctx.preload(PI_CTX.pack(**unit.ctx), sent)
    await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    assert sent.is_set(), "context not taken in the first cycle after reset"
    dut._log.info("context taken in the first cycle after reset")
    for beat in unit.beats():
        wr.beats.send(beat)
    for _ in range(20000):
        await RisingEdge(dut.clk)
        if wr.res.items and len(wr.out.items) >= len(unit.beats()):
            break
    good = [unit.good_pi(i) for i in range(unit.ctx["nblocks"])]
    assert list(wr.out.items) == unit.beats(meta=good), "first unit after reset is wrong"
    assert PI_RES.unpack(wr.res.items[0])["status"] == ST_SUCCESS
    units = [random_unit(rng, rng.randrange(128), PI_INSERT) for _ in range(6)]
    wr.out.items.clear()
    wr.res.items.clear()
    outs, results = await wr.run_units(dut.clk, units, [u.beats() for u in units])
    for unit, out in zip(units, outs):
        good = [unit.good_pi(i) for i in range(unit.ctx["nblocks"])]
        assert out == unit.beats(meta=good)
    dut._log.info("traffic after reset checked")


def test_pi():
    from cocotb_tools.runner import get_runner

    root = Path(__file__).resolve().parents[3]
    build = (Path(os.environ.get("BNV_BUILD_ROOT", root / "build")) / "walk"
             / os.environ.get("BNV_BUILD_NAME", "pi"))
    rtl = Path(os.environ.get("BNV_RTL_ROOT", root))
    sources = [rtl / "rtl/pkg/bnv_pkg.sv", rtl / "rtl/common/bnv_fifo.sv"]
    sources += [rtl / line.strip() for line in (rtl / "rtl/pi/pi.f").read_text().splitlines()
                if line.strip()]
    sources.append(Path(__file__).resolve().parent / "tb_pi.sv")
    runner = get_runner("verilator")
    runner.build(sources=sources, hdl_toplevel="tb_pi", build_dir=build,
                 build_args=["--assert", "-Wno-fatal", "-j", "2"], always=True)
    results = runner.test(hdl_toplevel="tb_pi", test_module="test_pi", build_dir=build,
                          test_dir=build, seed=int(os.environ.get("BNV_SEED", "1")),
                          extra_env={"PYTHONPATH": str(Path(__file__).resolve().parent)})
    from cocotb_tools.check_results import get_results
    tests, failed = get_results(results)
    print(f"test_pi: {tests} tests, {failed} failed")
    assert tests >= 5 and failed == 0
