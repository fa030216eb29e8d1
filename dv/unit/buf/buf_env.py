"""Data buffer testbench environment"""

import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge
from pyuvm import ConfigDB, uvm_component, uvm_env

DATA_WORDS = 128
META_WORDS = 2
READ_LATENCY = 2
WRITE_PORTS = ("hwr", "bwr")
READ_PORTS = ("hrd", "brd", "crd", "drd")


class SlotMemory:
    """Reference contents of every slot word, written when a write is accepted."""

    def __init__(self):
        self.words = {}
        self.bwr_cycle = {}
        self.filled = set()

    def write(self, port, slot, word, data, last, cycle):
        self.words[(slot, word)] = data
        if port == "bwr":
            if word < DATA_WORDS:
                self.bwr_cycle[(slot, word)] = cycle
            if last:
                self.filled.add(slot)

    def read(self, slot, word):
        return self.words.get((slot, word))

    def free(self, slot):
        self.filled.discard(slot)
        for word in range(DATA_WORDS):
            self.bwr_cycle.pop((slot, word), None)

    def written_back(self, slot, word):
        """True when the back-end side has written the word (the cut-through rule)."""
        if slot in self.filled:
            return True
        if word >= DATA_WORDS:
            return False
        return (slot, word) in self.bwr_cycle


class PortStats:
    def __init__(self):
        self.valid_cycles = 0
        self.accepted = 0
        self.first = None
        self.last = None

    def rate(self):
        return self.accepted / self.valid_cycles if self.valid_cycles else 0.0

    def window_rate(self):
        if self.first is None:
            return 0.0
        return self.accepted / (self.last - self.first + 1)


class Port:
    """One valid/ready request port of the buffer, driven once per cycle."""

    def __init__(self, env, name):
        self.env, self.name, self.dut = env, name, env.dut
        self.write = name in WRITE_PORTS
        self.valid = getattr(self.dut, f"i_{name}_valid")
        self.ready = getattr(self.dut, f"o_{name}_ready")
        self.slot = getattr(self.dut, f"i_{name}_slot")
        self.word = getattr(self.dut, f"i_{name}_word")
        if self.write:
            self.data = getattr(self.dut, f"i_{name}_data")
            self.last = getattr(self.dut, f"i_{name}_last")
        else:
            self.rvalid = getattr(self.dut, f"o_{name}_rvalid")
            self.rdata = getattr(self.dut, f"o_{name}_rdata")
        self.busy = 0.0
        self.queue = deque()
        self.current = None
        self.pending = deque()
        self.stats = PortStats()
        self.valid.value = 0

    def reset(self):
        self.queue.clear()
        self.pending.clear()
        self.current = None
        self.valid.value = 0

    def idle(self):
        return self.current is None and not self.queue and not self.pending

    def sample(self, cycle):
        env = self.env
        if self.current is not None:
            self.stats.valid_cycles += 1
            if int(self.ready.value):
                self.accept(cycle)
        if not self.write and int(self.rvalid.value):
            env.check(bool(self.pending), f"{self.name}: read data with no read outstanding")
            if self.pending:
                accepted, request, expected = self.pending.popleft()
                got = int(self.rdata.value)
                env.check(cycle - accepted == READ_LATENCY,
                          f"{self.name}: slot {request['slot']} word {request['word']} returned "
                          f"{cycle - accepted} cycles after acceptance")
                env.check(expected is None or got == expected,
                          f"{self.name}: slot {request['slot']} word {request['word']} read "
                          f"{got:#x}, model {expected or 0:#x}")
                env.reads_checked += int(expected is not None)
                if request.get("done"):
                    request["done"](request)

    def accept(self, cycle):
        request, env = self.current, self.env
        self.current = None
        self.stats.accepted += 1
        if self.stats.first is None:
            self.stats.first = cycle
        self.stats.last = cycle
        slot, word = request["slot"], request["word"]
        if self.write:
            env.mem.write(self.name, slot, word, request["data"], request["last"], cycle)
            if request.get("done"):
                request["done"](request)
        else:
            if self.name == "hrd":
                env.check(env.stopped or env.mem.written_back(slot, word),
                          f"hrd: slot {slot} word {word} accepted before the back end wrote it")
            # A read released by a stop may find a word never written, whose data is free
            expected = env.mem.read(slot, word)
            env.check(expected is not None or env.stopped,
                      f"{self.name}: slot {slot} word {word} read unwritten")
            self.pending.append((cycle, request, expected))

    def drive(self):
        if self.current is None and self.queue and self.env.rng.random() >= self.busy:
            self.current = self.queue.popleft()
        if self.current is not None:
            self.slot.value = self.current["slot"]
            self.word.value = self.current["word"]
            if self.write:
                self.data.value = self.current["data"]
                self.last.value = int(self.current["last"])
        self.valid.value = int(self.current is not None)


class SlotPort:
    """Takes offered slots into a pool and returns freed ones, one a cycle."""

    def __init__(self, env):
        self.env, self.dut = env, env.dut
        self.pool = []
        self.held = set()
        self.frees = deque()
        self.target = 0
        self.ready_now = 0
        self.taken = []
        self.dut.i_alloc_ready.value = 0
        self.dut.i_free_valid.value = 0

    def reset(self):
        self.pool.clear()
        self.held.clear()
        self.frees.clear()
        self.ready_now = 0

    def sample(self, cycle):
        if self.ready_now and int(self.dut.o_alloc_valid.value):
            slot = int(self.dut.o_alloc_slot.value)
            gen = int(self.dut.o_alloc_gen.value)
            self.env.check(slot not in self.held, f"slot {slot} allocated twice")
            self.held.add(slot)
            self.pool.append(slot)
            self.taken.append((cycle, slot, gen))

    def take(self):
        """A random slot from the pool, or None."""
        if not self.pool:
            return None
        return self.pool.pop(self.env.rng.randrange(len(self.pool)))

    def free(self, slot):
        self.frees.append(slot)

    def drive(self):
        self.ready_now = int(len(self.pool) < self.target)
        self.dut.i_alloc_ready.value = self.ready_now
        if self.frees:
            slot = self.frees.popleft()
            self.held.discard(slot)
            self.env.mem.free(slot)
            self.dut.i_free_valid.value = 1
            self.dut.i_free_slot.value = slot
        else:
            self.dut.i_free_valid.value = 0


class Traffic:
    """Unit flows through the slots.

    Back-end read units write a slot on bwr while hrd reads the same slot
    behind it (cut-through). Host write units place a slot on hwr, then read
    it back on brd, and some also on crd and drd. Every slot comes from the
    pool at random and is freed once its last read has returned.
    """

    def __init__(self, env, read_units, write_units, meta_share=0.5, side_share=0.0,
                 segments=False):
        self.env = env
        self.read_left, self.write_left = read_units, write_units
        self.meta_share, self.side_share, self.segments = meta_share, side_share, segments
        self.open_units = 0

    def done(self):
        return self.read_left == 0 and self.write_left == 0 and self.open_units == 0

    def words(self):
        meta = self.env.rng.random() < self.meta_share
        return list(range(DATA_WORDS)) + (list(range(DATA_WORDS, DATA_WORDS + META_WORDS)) if meta
                                          else [])

    def data(self):
        return self.env.rng.getrandbits(256)

    def unit_done(self, slot, reads):
        state = {"left": reads}

        def one(_request):
            state["left"] -= 1
            if state["left"] == 0:
                self.open_units -= 1
                self.env.slots.free(slot)
        return one

    def start_read_unit(self, slot):
        env, words = self.env, self.words()
        reads = words
        if self.segments and env.rng.random() < 0.5:
            first = env.rng.randrange(len(words))
            reads = words[first:first + env.rng.randrange(1, len(words) - first + 1)]
        done = self.unit_done(slot, len(reads) + 1)
        for word in words:
            env.ports["bwr"].queue.append({"slot": slot, "word": word, "data": self.data(),
                                           "last": word == words[-1],
                                           "done": done if word == words[-1] else None})
        for word in reads:
            env.ports["hrd"].queue.append({"slot": slot, "word": word, "done": done})
        self.open_units += 1

    def start_write_unit(self, slot):
        env, words = self.env, self.words()
        side = [name for name in ("crd", "drd") if env.rng.random() < self.side_share]
        side_words = {name: sorted(env.rng.sample(words, env.rng.randrange(1, 9))) for name in side}
        done = self.unit_done(slot, len(words) + sum(len(w) for w in side_words.values()))
        placed = {"left": len(words)}
        order = list(words)
        if self.segments:
            env.rng.shuffle(order)

        def one_placed(_request):
            placed["left"] -= 1
            if placed["left"] == 0:
                for word in words:
                    env.ports["brd"].queue.append({"slot": slot, "word": word, "done": done})
                for name, chosen in side_words.items():
                    for word in chosen:
                        env.ports[name].queue.append({"slot": slot, "word": word, "done": done})

        for word in order:
            env.ports["hwr"].queue.append({"slot": slot, "word": word, "data": self.data(),
                                           "last": False, "done": one_placed})
        self.open_units += 1

    def step(self):
        env = self.env
        # Keep each writer a unit ahead so that no stream runs dry
        if self.read_left and len(env.ports["bwr"].queue) < DATA_WORDS:
            slot = env.slots.take()
            if slot is not None:
                self.read_left -= 1
                self.start_read_unit(slot)
        if self.write_left and len(env.ports["hwr"].queue) < DATA_WORDS:
            slot = env.slots.take()
            if slot is not None:
                self.write_left -= 1
                self.start_write_unit(slot)


class BufEnv(uvm_env):
    """Port agents, the slot model and the cycle loop of the buffer bench."""

    def build_phase(self):
        self.dut = cocotb.top
        self.rng = random.Random(ConfigDB().get(self, "", "SEED"))
        self.mem = SlotMemory()
        self.ports = {name: Port(self, name) for name in WRITE_PORTS + READ_PORTS}
        self.slots = SlotPort(self)
        self.traffic = None
        self.cycle = 0
        self.in_reset = True
        self.stopped = False
        self.errors = []
        self.reads_checked = 0
        self.dut.i_stop.value = 0
        self.dut.rst_n.value = 0

    def check(self, condition, message):
        if not condition:
            if len(self.errors) < 20:
                self.logger.error(message)
            self.errors.append(message)

    def reset_agents(self):
        for port in self.ports.values():
            port.reset()
        self.slots.reset()

    async def run_phase(self):
        # Sample when signals have settled, drive after the edge
        while True:
            await FallingEdge(self.dut.clk)
            self.in_reset = not int(self.dut.rst_n.value)
            if not self.in_reset:
                for port in self.ports.values():
                    port.sample(self.cycle)
                self.slots.sample(self.cycle)
            else:
                self.check_quiet_in_reset()
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.traffic is not None:
                self.traffic.step()
            for port in self.ports.values():
                port.drive()
            self.slots.drive()

    def check_quiet_in_reset(self):
        for name, port in self.ports.items():
            self.check(not int(port.ready.value), f"{name}: ready while reset is asserted")
            if not port.write:
                self.check(not int(port.rvalid.value), f"{name}: read data while reset is asserted")
        self.check(not int(self.dut.o_alloc_valid.value), "slot offered while reset is asserted")

    async def wait(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"time-out after {limit} cycles waiting for {what}")

    async def reset(self, cycles=5, during=None):
        """Hold reset for some cycles. Requests queued by during() are driven while
        reset is still asserted, so they are offered in the first cycle after it."""
        self.dut.rst_n.value = 0
        await self.wait(1)
        self.reset_agents()
        self.mem.filled.clear()
        self.mem.bwr_cycle.clear()
        if during:
            during()
        await self.wait(cycles - 1)
        self.dut.rst_n.value = 1
