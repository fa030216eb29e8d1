"""Data buffer tests"""

import os

import cocotb
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge
from pyuvm import ConfigDB, uvm_test

from buf_env import DATA_WORDS, READ_PORTS, WRITE_PORTS, BufEnv, Traffic

# Sizes of the build, the full sizes unless test_buf.py builds a reduced one
NUM_SLOTS = int(os.environ.get("BNV_BUF_SLOTS", "128"))
NUM_BANKS = int(os.environ.get("BNV_BUF_BANKS", "64"))
BANK_BITS = NUM_BANKS.bit_length() - 1
TRAFFIC_SLOTS = min(48, NUM_SLOTS)
RATE_MIN = 0.95
MAIN_STREAMS = ("hwr", "bwr", "hrd", "brd")


def seed():
    return int(os.environ.get("BNV_SEED", "1"))


class BufTest(uvm_test):
    """Clock, reset and the final checks shared by every test."""

    def build_phase(self):
        ConfigDB().set(None, "*", "SEED", seed() * 7919 + len(type(self).__name__))
        self.env = BufEnv("env", self)

    async def run_phase(self):
        self.raise_objection()
        dut = cocotb.top
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        await self.env.reset()
        await self.body()
        self.finish()
        self.drop_objection()

    async def body(self):
        raise NotImplementedError

    def finish(self):
        env = self.env
        self.logger.info(f"{env.reads_checked} read words checked against the slot model")
        assert not env.errors, f"{len(env.errors)} errors, first: {env.errors[0]}"

    async def run_traffic(self, traffic, limit):
        env = self.env
        env.slots.target = TRAFFIC_SLOTS
        env.traffic = traffic
        await env.wait_until(lambda: traffic.done() and all(p.idle() for p in env.ports.values()),
                             limit, "traffic to drain")
        await env.wait(4)
        env.traffic = None
        env.slots.target = 0

    def report_rates(self, names):
        for name in names:
            stats = self.env.ports[name].stats
            self.logger.info(f"rate {name}: {stats.accepted} beats in {stats.valid_cycles} "
                             f"requesting cycles, {stats.rate():.4f} beats per cycle; "
                             f"{stats.window_rate():.4f} over its first to last beat")


@pyuvm.test()
class RateTest(BufTest):
    """The four main streams at once with no backpressure, cut-through on every read unit."""

    async def body(self):
        traffic = Traffic(self.env, read_units=80, write_units=80)
        self.logger.info("running 80 back-end read units and 80 host write units")
        await self.run_traffic(traffic, 60_000)
        self.report_rates(MAIN_STREAMS)
        for name in MAIN_STREAMS:
            rate = self.env.ports[name].stats.rate()
            assert rate >= RATE_MIN, f"{name} sustained {rate:.4f} beats per cycle"


@pyuvm.test()
class MixedTest(BufTest):
    """All six ports with random backpressure, partial host reads and shuffled placement."""

    async def body(self):
        env = self.env
        for name in WRITE_PORTS + READ_PORTS:
            env.ports[name].busy = 0.3
        traffic = Traffic(env, read_units=60, write_units=60, side_share=0.6, segments=True)
        self.logger.info("running 60 read and 60 write units with 30 % source stalls")
        await self.run_traffic(traffic, 100_000)
        self.report_rates(WRITE_PORTS + READ_PORTS)


@pyuvm.test()
class CollisionTest(BufTest):
    """Every stream on the same slot pair with the same word order, no backpressure."""

    async def body(self):
        env = self.env
        env.slots.target = 2
        await env.wait_until(lambda: len(env.slots.pool) == 2, 20, "two slots")
        first, second = env.slots.pool
        ports = env.ports
        self.logger.info(f"filling slots {first} and {second} on both write ports at once")
        for word in range(DATA_WORDS):
            ports["hwr"].queue.append({"slot": first, "word": word,
                                       "data": env.rng.getrandbits(256), "last": False})
            ports["bwr"].queue.append({"slot": second, "word": word,
                                       "data": env.rng.getrandbits(256),
                                       "last": word == DATA_WORDS - 1})
        await env.wait_until(lambda: ports["hwr"].idle() and ports["bwr"].idle(), 1000, "fill")
        self.logger.info("reading both slots on all four read ports at once")
        marks = {name: ports[name].stats.accepted for name in READ_PORTS}
        valid = {name: ports[name].stats.valid_cycles for name in READ_PORTS}
        for word in range(DATA_WORDS):
            ports["hrd"].queue.append({"slot": second, "word": word})
            ports["brd"].queue.append({"slot": first, "word": word})
            ports["crd"].queue.append({"slot": second, "word": word})
            ports["drd"].queue.append({"slot": first, "word": word})
        await env.wait_until(lambda: all(ports[n].idle() for n in READ_PORTS), 2000, "reads")
        for name in READ_PORTS:
            beats = ports[name].stats.accepted - marks[name]
            cycles = ports[name].stats.valid_cycles - valid[name]
            self.logger.info(f"same-order reads {name}: {beats} beats in {cycles} cycles")
            # Two ports on one slot and word order collide once, then run apart
            assert cycles <= beats + 3, f"{name} took {cycles} cycles for {beats} beats"
        env.slots.free(first)
        env.slots.free(second)
        await env.wait(4)


def data_bank(slot, word):
    """Data bank of a slot word by the interface's map: (w + r(s)) mod banks, r(s) = low bits of s reversed."""
    reverse = int(f"{slot % NUM_BANKS:0{BANK_BITS}b}"[::-1], 2)
    return (word + reverse) % NUM_BANKS


@pyuvm.test()
class BankMapTest(BufTest):
    """Two read ports in one cycle meet exactly when the bank map puts their words in one bank."""

    async def body(self):
        env = self.env
        ports = env.ports
        env.slots.target = 8
        await env.wait_until(lambda: len(env.slots.pool) == 8, 40, "eight slots")
        slots = sorted(env.slots.pool)
        assert slots == list(range(8)), f"slots {slots} offered after reset, expected 0 to 7"

        # Pick pairs that meet, or not, under the map, with slots of distinct staggers
        pairs = [(2, 0, 0, 16), (2, 16, 0, 0), (1, 5, 3, 85), (4, 3, 6, 115)]
        while len(pairs) < 48:
            slot_b, word_b, slot_c = env.rng.choice(slots), env.rng.randrange(DATA_WORDS), \
                env.rng.choice(slots)
            word_c = env.rng.randrange(DATA_WORDS)
            if len(pairs) % 2 == 0:
                # Put every other pair on one bank, in any row of the slot
                word_c = (data_bank(slot_b, word_b) - data_bank(slot_c, 0)) % NUM_BANKS + \
                    NUM_BANKS * env.rng.randrange(DATA_WORDS // NUM_BANKS)
            pairs.append((slot_b, word_b, slot_c, word_c))
        meets = sum(data_bank(a, wa) == data_bank(b, wb) for a, wa, b, wb in pairs)
        self.logger.info(f"{len(pairs)} read pairs on brd and crd, {meets} of them on one bank")

        # Write every word the reads use
        words = sorted({(a, wa) for a, wa, _, _ in pairs} | {(b, wb) for _, _, b, wb in pairs})
        for slot, word in words:
            ports["bwr"].queue.append({"slot": slot, "word": word,
                                       "data": env.rng.getrandbits(256), "last": False})
        await env.wait_until(lambda: ports["bwr"].idle(), 4 * len(words), "writes")
        await env.wait(2)

        # Offer each pair in one cycle; the lower port wins a shared bank and the other waits one
        for slot_b, word_b, slot_c, word_c in pairs:
            ports["brd"].queue.append({"slot": slot_b, "word": word_b})
            ports["crd"].queue.append({"slot": slot_c, "word": word_c})
            await env.wait_until(lambda: ports["brd"].idle() and ports["crd"].idle(), 10,
                                 "read pair")
            meet = data_bank(slot_b, word_b) == data_bank(slot_c, word_c)
            lag = ports["crd"].stats.last - ports["brd"].stats.last
            env.check(lag == int(meet),
                      f"brd slot {slot_b} word {word_b} (bank {data_bank(slot_b, word_b)}) and "
                      f"crd slot {slot_c} word {word_c} (bank {data_bank(slot_c, word_c)}): crd "
                      f"accepted {lag} cycles after brd, expected {int(meet)}")
            await env.wait(1)
        for slot in slots:
            env.slots.pool.remove(slot)
            env.slots.free(slot)
        env.slots.target = 0
        await env.wait_until(lambda: not env.slots.frees, 40, "frees")
        await env.wait(4)


@pyuvm.test()
class AllocTest(BufTest):
    """Every slot handed out once, lowest first, one a cycle, generation stepped on free."""

    async def body(self):
        env, dut = self.env, cocotb.top
        await env.wait(2)
        assert int(dut.o_idle.value) == 1, "o_idle clear after reset"
        env.slots.target = NUM_SLOTS
        await env.wait_until(lambda: len(env.slots.pool) == NUM_SLOTS, 400, "every slot")
        taken = env.slots.taken[-NUM_SLOTS:]
        slots = [slot for _, slot, _ in taken]
        self.logger.info(f"took {NUM_SLOTS} slots in {taken[-1][0] - taken[0][0] + 1} cycles")
        assert slots == list(range(NUM_SLOTS)), "slots not offered lowest first"
        assert taken[-1][0] - taken[0][0] + 1 == NUM_SLOTS, "not one allocation a cycle"
        assert all(gen == 0 for _, _, gen in taken), "generation not zero after reset"
        await env.wait(3)
        assert int(dut.o_alloc_valid.value) == 0, "slot offered with none free"
        assert int(dut.o_idle.value) == 0, "o_idle set with every slot held"
        env.slots.target = 0
        order = list(range(NUM_SLOTS))
        env.rng.shuffle(order)
        for slot in order:
            env.slots.pool.remove(slot)
            env.slots.free(slot)
        await env.wait_until(lambda: not env.slots.frees, 400, "frees")
        await env.wait(3)
        assert int(dut.o_idle.value) == 1, "o_idle clear with every slot free"
        env.slots.target = NUM_SLOTS
        await env.wait_until(lambda: len(env.slots.pool) == NUM_SLOTS, 400, "every slot again")
        # The first slot freed is offered at once, so only the set is known here
        again = env.slots.taken[-NUM_SLOTS:]
        assert sorted(slot for _, slot, _ in again) == list(range(NUM_SLOTS)), "second pass"
        assert all(gen == 1 for _, _, gen in again), "generation not stepped by the free"


@pyuvm.test()
class ResetTest(BufTest):
    """Reset in mid-traffic, quiet ports during reset and an access in the first cycle after."""

    async def body(self):
        env, dut = self.env, cocotb.top
        traffic = Traffic(env, read_units=40, write_units=40, side_share=0.5)
        env.slots.target = TRAFFIC_SLOTS
        env.traffic = traffic
        await env.wait(700)
        self.logger.info(f"reset with {traffic.open_units} units open")
        env.traffic = None
        env.slots.target = 0
        # Offer a read of a word written before reset in the first cycle after it
        known = [key for key in env.mem.words if key[1] < DATA_WORDS]
        slot, word = known[0]

        def offer():
            env.ports["brd"].queue.append({"slot": slot, "word": word})
            env.ports["hrd"].queue.append({"slot": slot, "word": word})

        # Agents check every cycle of reset that no port is ready and no data returns
        await env.reset(cycles=4, during=offer)
        await FallingEdge(dut.clk)
        assert int(dut.rst_n.value) == 1
        assert int(dut.i_brd_valid.value) == 1, "brd request not offered"
        assert int(dut.o_brd_ready.value) == 1, "brd refused in the first cycle after reset"
        assert int(dut.o_hrd_ready.value) == 0, "hrd accepted a word the back end has not written"
        assert int(dut.o_alloc_valid.value) == 0, "slot offered in the first cycle after reset"
        await FallingEdge(dut.clk)
        assert int(dut.o_alloc_valid.value) == 1, "no slot offered in the second cycle"
        assert int(dut.o_alloc_slot.value) == 0, "slot 0 not offered first after reset"
        assert int(dut.o_idle.value) == 1, "slots held after reset"
        await env.wait_until(lambda: env.ports["brd"].idle(), 20, "first read")

        # Allocate the read's slot, since only a held slot may be read
        env.slots.target = slot + 1
        await env.wait_until(lambda: slot in env.slots.held, 4 * NUM_SLOTS, "the read's slot")
        env.slots.target = 0

        # Release the held host read with a stop, as the DMA engine would see it
        env.stopped = True
        dut.i_stop.value = 1
        await env.wait_until(lambda: env.ports["hrd"].idle(), 20, "held read")
        dut.i_stop.value = 0
        env.stopped = False

        # Return the slots taken for the read
        while env.slots.pool:
            env.slots.free(env.slots.take())
        await env.wait_until(lambda: not env.slots.frees, 4 * NUM_SLOTS, "frees")

        # Traffic runs as usual afterwards
        await self.run_traffic(Traffic(env, read_units=20, write_units=20), 20_000)


@pyuvm.test()
class StopTest(BufTest):
    """A host read of a word the back end never wrote is held, then released by a stop."""

    async def body(self):
        env, dut = self.env, cocotb.top
        env.slots.target = 1
        await env.wait_until(lambda: len(env.slots.pool) == 1, 20, "a slot")
        slot = env.slots.take()
        env.slots.target = 0
        env.ports["bwr"].queue.append({"slot": slot, "word": 0, "data": 0x1234, "last": False})
        await env.wait_until(lambda: env.ports["bwr"].idle(), 20, "write")
        env.ports["hrd"].queue.append({"slot": slot, "word": 0})
        env.ports["hrd"].queue.append({"slot": slot, "word": 1})
        await env.wait(30)
        assert env.ports["hrd"].stats.accepted == 1, "word 1 read before the back end wrote it"
        env.stopped = True
        dut.i_stop.value = 1
        await env.wait(2)
        assert env.ports["hrd"].stats.accepted == 2, "stop did not release the held read"
        dut.i_stop.value = 0
        env.stopped = False
        await env.wait(4)
        env.slots.free(slot)
        await env.wait(2)
