"""Valid/ready stream agent"""

import random
from collections import deque

import cocotb
from cocotb.triggers import Edge, Event, RisingEdge
from cocotb.utils import get_sim_time
from pyuvm import (ConfigDB, uvm_agent, uvm_analysis_port, uvm_component, uvm_driver,
                   uvm_monitor, uvm_sequence, uvm_sequence_item, uvm_sequencer, uvm_subscriber)


class StreamConfig:
    """Signals and behaviour of one stream agent.

    A source agent drives valid and the payload, a sink agent drives ready.
    withdraw_ok, when given, returns True in cycles in which the sender may
    drop valid before the transfer.
    """

    def __init__(self, valid, ready, data, source, seed, busy=0.0, withdraw_ok=None):
        self.valid, self.ready, self.data = valid, ready, data
        self.source, self.seed, self.busy = source, seed, busy
        self.withdraw_ok = withdraw_ok


class StreamItem(uvm_sequence_item):
    """One payload word. accepted is set in the cycle the stream takes it."""

    def __init__(self, name="stream_item", word=0, at_once=False):
        super().__init__(name)
        self.word = word
        self.at_once = at_once
        self.accepted = Event()


class Transfer:
    """A payload word seen on a stream, with the time of its clock edge in ns."""

    __slots__ = ("word", "time")

    def __init__(self, word, time):
        self.word, self.time = word, time


class Waker(uvm_subscriber):
    """Sets an event on every transfer, so that a checker can sleep while a stream is quiet."""

    def __init__(self, name, parent):
        super().__init__(name, parent)
        self.event = Event()

    def write(self, tt):
        self.event.set()


class SendSeq(uvm_sequence):
    """Sends the given items in order."""

    def __init__(self, name="send", items=()):
        super().__init__(name)
        self.items = list(items)

    async def body(self):
        for item in self.items:
            await self.start_item(item)
            await self.finish_item(item)


async def send(seqr, *words, at_once=False):
    """Queue payload words on a source agent's sequencer and return their items."""
    items = [StreamItem(word=word, at_once=at_once) for word in words]
    await SendSeq(items=items).start(seqr)
    return items


class StreamDriver(uvm_driver):
    """Presents queued items on valid and the payload, idling at random.

    The driver takes every item from the sequencer as soon as it is offered
    and queues it, so that a sequence can queue many items and wait for each
    one's accepted event. An item marked at_once is shown without waiting for
    a clock edge when nothing else is queued.
    """

    def build_phase(self):
        self.cfg = ConfigDB().get(self, "", "STREAM")
        dut = cocotb.top
        self.clk = dut.clk
        self.valid = getattr(dut, self.cfg.valid)
        self.ready = getattr(dut, self.cfg.ready)
        self.data = getattr(dut, self.cfg.data)
        self.rng = random.Random(self.cfg.seed)
        self.busy = self.cfg.busy
        self.queue = deque()
        self.current = None
        self.shown_at = None
        self.sent = 0
        self.queued = Event()

    def start_of_simulation_phase(self):
        self.valid.value = 0

    def idle(self):
        return self.current is None and not self.queue

    def flush(self):
        """Forget queued and presented items, as a partner reset would."""
        self.queue.clear()
        self.current = None
        self.valid.value = 0

    def show(self, item):
        self.current = item
        self.shown_at = get_sim_time()
        self.data.value = item.word
        self.valid.value = 1

    async def take_items(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            if item.at_once and self.idle():
                self.show(item)
            else:
                self.queue.append(item)
            self.queued.set()
            self.seq_item_port.item_done()

    async def run_phase(self):
        cocotb.start_soon(self.take_items())
        while True:
            # Sleep while there is nothing to show
            if self.idle():
                self.queued.clear()
                await self.queued.wait()
            await RisingEdge(self.clk)
            # Count only an item that the edge could see
            shown_before = self.shown_at is not None and self.shown_at < get_sim_time()
            if self.current is not None and shown_before and self.ready.value:
                self.current.accepted.set()
                self.current = None
                self.sent += 1
            if self.current is None and self.queue and self.rng.random() >= self.busy:
                self.show(self.queue.popleft())
            if self.current is None:
                self.valid.value = 0


class ReadyDriver(uvm_component):
    """Drives ready of an output stream, low at random."""

    def build_phase(self):
        self.cfg = ConfigDB().get(self, "", "STREAM")
        dut = cocotb.top
        self.clk, self.rst_n = dut.clk, dut.rst_n
        self.ready = getattr(dut, self.cfg.ready)
        self.rng = random.Random(self.cfg.seed)
        self.busy = self.cfg.busy

    def start_of_simulation_phase(self):
        self.ready.value = 0

    async def run_phase(self):
        while True:
            await RisingEdge(self.clk)
            if not self.rst_n.value:
                continue
            # Leave ready high for good when there is no backpressure
            if not self.busy:
                self.ready.value = 1
                return
            self.ready.value = 0 if self.rng.random() < self.busy else 1


class StreamMonitor(uvm_monitor):
    """Publishes every transfer and checks that a stalled sender holds its payload."""

    def build_phase(self):
        self.cfg = ConfigDB().get(self, "", "STREAM")
        dut = cocotb.top
        self.clk, self.rst_n = dut.clk, dut.rst_n
        self.valid = getattr(dut, self.cfg.valid)
        self.ready = getattr(dut, self.cfg.ready)
        self.data = getattr(dut, self.cfg.data)
        self.ap = uvm_analysis_port("ap", self)
        self.errors = []
        self.transfers = 0

    def error(self, message):
        self.logger.error(message)
        self.errors.append(message)

    async def run_phase(self):
        held = None
        while True:
            await RisingEdge(self.clk)
            valid = self.valid.value
            if not valid and held is None:
                # Sleep until valid changes, then sample at the next edge
                await Edge(self.valid)
                continue
            if not self.rst_n.value:
                held = None
                continue
            if valid:
                word = int(self.data.value)
                if held is not None and held != word:
                    self.error(f"payload changed while stalled on {self.cfg.data}")
                if self.ready.value:
                    held = None
                    self.transfers += 1
                    self.ap.write(Transfer(word, get_sim_time("ns")))
                else:
                    held = word
            elif held is not None:
                if self.cfg.withdraw_ok is None or not self.cfg.withdraw_ok():
                    self.error(f"{self.cfg.valid} withdrawn while stalled")
                held = None


class StreamAgent(uvm_agent):
    """Sequencer, driver and monitor of a source stream, ready driver and monitor of a sink."""

    def build_phase(self):
        super().build_phase()
        self.cfg = ConfigDB().get(self, "", "STREAM")
        self.monitor = StreamMonitor.create("monitor", self)
        if self.cfg.source:
            self.seqr = uvm_sequencer("seqr", self)
            self.driver = StreamDriver.create("driver", self)
        else:
            self.driver = ReadyDriver.create("driver", self)

    def connect_phase(self):
        if self.cfg.source:
            self.driver.seq_item_port.connect(self.seqr.seq_item_export)
