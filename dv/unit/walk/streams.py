"""Valid/ready stream drivers with random stalls."""

from collections import deque

from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time


class Source:
    """Drives items on a valid/ready stream, idling at random."""

    def __init__(self, clk, valid, ready, data, rng, busy=0.0):
        self.clk, self.valid, self.ready, self.data = clk, valid, ready, data
        self.rng, self.busy = rng, busy
        self.queue = deque()
        self.current = None
        self.shown_at = None
        self.sent = 0

    def send(self, item, event=None):
        """Queue an item; the optional event fires when it is transferred."""
        self.queue.append((item, event))

    def flush(self):
        """Forget queued and presented items, as a partner reset would."""
        self.queue.clear()
        self.current = None
        self.valid.value = 0

    def preload(self, item, event=None):
        """Present an item at once, without waiting for a clock edge."""
        self.current = (item, event)
        self.shown_at = get_sim_time()
        self.data.value = item
        self.valid.value = 1

    def idle(self):
        return self.current is None and not self.queue

    async def run(self):
        self.valid.value = 0
        while True:
            await RisingEdge(self.clk)
            # An item shown in this same time step was not yet seen by the edge
            shown_before = self.shown_at is not None and self.shown_at < get_sim_time()
            if self.current is not None and shown_before and self.ready.value:
                if self.current[1] is not None:
                    self.current[1].set()
                self.current = None
                self.sent += 1
            if self.current is None and self.queue and self.rng.random() >= self.busy:
                self.current = self.queue.popleft()
                self.shown_at = get_sim_time()
            if self.current is not None:
                self.data.value = self.current[0]
                self.valid.value = 1
            else:
                self.valid.value = 0


class Sink:
    """Accepts items from a valid/ready stream with random backpressure."""

    def __init__(self, clk, valid, ready, data, rng, busy=0.0, rst_n=None):
        self.clk, self.valid, self.ready, self.data = clk, valid, ready, data
        self.rng, self.busy, self.rst_n = rng, busy, rst_n
        self.items = deque()

    async def run(self):
        self.ready.value = 0
        held = None
        while True:
            await RisingEdge(self.clk)
            if self.rst_n is not None and not self.rst_n.value:
                held = None
                continue
            if self.valid.value:
                value = int(self.data.value)
                if held is not None and held != value:
                    raise AssertionError(f"payload changed while stalled on {self.data._name}")
                if self.ready.value:
                    self.items.append(value)
                    held = None
                else:
                    held = value
            elif held is not None:
                raise AssertionError(f"valid withdrawn while stalled on {self.valid._name}")
            self.ready.value = 0 if self.rng.random() < self.busy else 1
