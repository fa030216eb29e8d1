"""FTL back-end model"""

import heapq
import random
from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge

from .axi_mem import ready_pattern
from .streams import (BE_DEALLOC, BE_READ,
                      BE_ST_MEDIA, BE_ST_OK, BE_WRITE, BeRdataSource,
                      BeRdataTransaction, BeReqBus, BeReqSink, BeRspSource,
                      BeRspTransaction, BeWdataBus, BeWdataSink, BeRdataBus,
                      BeRspBus, HintBus, HintSink)

BEAT_BYTES = 32
NODATA_PATTERN = 0xA5


class BlockVersion:
    """One write or deallocate of one block, in stream order."""

    __slots__ = ("seq", "data", "meta", "state")

    def __init__(self, seq):
        self.seq = seq
        self.data = None
        self.meta = None
        self.state = "pending"


class BackendRequest:
    __slots__ = ("op", "slot", "gen", "ns", "glba", "nblocks", "lbads4k", "meta8",
                 "fua", "deac", "accepted", "answered", "due", "versions", "seq", "fault",
                 "beats")

    def __init__(self, txn, cycle):
        self.op = int(txn.op)
        self.slot = int(txn.slot)
        self.gen = int(txn.gen)
        self.ns = int(txn.ns)
        self.glba = int(txn.glba)
        self.nblocks = int(txn.nblocks)
        self.lbads4k = bool(int(txn.lbads4k))
        self.meta8 = bool(int(txn.meta8))
        self.fua = bool(int(txn.fua))
        self.deac = bool(int(txn.deac))
        self.accepted = cycle
        self.answered = None
        self.due = None
        self.versions = []
        self.seq = 0
        self.fault = None
        self.beats = []

    @property
    def block_bytes(self):
        return 4096 if self.lbads4k else 512

    def data_beats(self):
        return self.nblocks * self.block_bytes // BEAT_BYTES

    def meta_beats(self):
        if not self.meta8:
            return 0
        return (self.nblocks * 8 + BEAT_BYTES - 1) // BEAT_BYTES


class FtlModel:
    """Stores data per global block and applies requests per block in stream order.

    By default one request is answered at a time, a due one at random, with a
    few idle cycles between answers. With stream set, due reads are served in
    order of their due cycle and their beats follow each other at one beat a
    cycle, each read's response after its last beat.
    """

    def __init__(self, dut, clock, reset, cycles, seed, latency=2000, jitter=0,
                 busy_percent=0, stream=False):
        self.dut = dut
        self.clock = clock
        self.reset = reset
        self.cycles = cycles
        self.latency = latency
        self.jitter = jitter
        self.rng = random.Random(seed)
        self.req = BeReqSink(BeReqBus.from_prefix(dut, "be_req"), clock, reset, False)
        self.wdata = BeWdataSink(BeWdataBus.from_prefix(dut, "be_wdata"), clock, reset, False)
        self.rdata = BeRdataSource(BeRdataBus.from_prefix(dut, "be_rdata"), clock, reset, False)
        self.rsp = BeRspSource(BeRspBus.from_prefix(dut, "be_rsp"), clock, reset, False)
        self.hint = HintSink(HintBus.from_prefix(dut, "hint"), clock, reset, False)
        if busy_percent:
            for channel in (self.req, self.wdata, self.rdata, self.rsp, self.hint):
                channel.set_pause_generator(
                    ready_pattern(random.Random(self.rng.random()), busy_percent))
        self.history = {}
        self.deallocs = []
        self.seq = 0
        self.stream = []
        self.outstanding = []
        self.wbeats = {}
        self.early_data = {}
        self.hints = []
        self.fault_queue = deque()
        self.late_rsp = []
        self.errors = []
        self.request_count = 0
        self.answered = []
        self.wake = Event()
        self.holding = False

        # Streaming answers: requests by due cycle, due reads in turn, reads whose beats are queued, and the
        # requests behind the responses queued on the response channel (None for a stale one)
        self.stream_mode = stream
        self.due_heap = []
        self.due_reads = deque()
        self.due_others = []
        self.streaming = deque()
        self.responding = deque()
        self.stream_cycles = 0
        self.stream_offered = 0
        self.stream_beats = 0

    def start(self):
        cocotb.start_soon(self._accept_requests())
        cocotb.start_soon(self._accept_wdata())
        cocotb.start_soon(self._accept_hints())
        cocotb.start_soon(self._stream() if self.stream_mode else self._answer())

    def stream_rate(self):
        """Beats offered and beats taken per cycle in which a due read had beats left to send."""
        if not self.stream_cycles:
            return None, None
        return self.stream_offered / self.stream_cycles, self.stream_beats / self.stream_cycles

    # Fault injection
    def inject(self, fault, match=lambda req: True):
        """Fail the next request that matches: fault is 'media' or 'timeout'."""
        self.fault_queue.append((fault, match))

    def send_stale_response(self, slot, gen, status=BE_ST_OK):
        if self.stream_mode:
            self.responding.append(None)
        self.rsp.send_nowait(BeRspTransaction(slot=slot, gen=gen, status=status))

    def release_late(self):
        """Answer requests held back by a timeout fault."""
        for req in self.late_rsp:
            req.fault = None
            req.due = self.cycles.now
            self._enqueue(req)
        self.late_rsp = []
        self.wake.set()

    def _enqueue(self, req):
        self.outstanding.append(req)
        if self.stream_mode:
            heapq.heappush(self.due_heap, (req.due, req.seq, req))

    def send_late_data(self):
        """Send the read data of requests held back by a timeout fault; their responses stay held."""
        assert not self.stream_mode, "late read data would break the pairing of streamed beats and responses"
        for req in self.late_rsp:
            if req.op == BE_READ:
                self._send_read(req, [self._read_block(req, b) for b in range(req.nblocks)])

    def held(self, op=None):
        """Requests waiting for an answer, of one operation or all; writes only once their data is in."""
        return [r for r in self.outstanding if (op is None or r.op == op) and (r.op != BE_WRITE or r.beats)]

    async def answer_burst(self, reqs, order=None, status=None):
        """Answer held requests back to back, bypassing the answer loop.

        The read data of every read in reqs goes first, one unit after the other, and the responses
        follow in order (reqs when not given) once the last data beat is taken, one a cycle. status
        gives the response code of a request, by default its injected fault.
        """
        assert not self.stream_mode, "a burst would break the pairing of streamed beats and responses"
        order = list(reqs) if order is None else list(order)
        for req in reqs:
            self.outstanding.remove(req)
        reads = [req for req in reqs if req.op == BE_READ]
        for req in reads:
            blocks = [self._read_block(req, b) for b in range(req.nblocks)]
            if "wait" in blocks:
                self.errors.append(f"burst read of slot {req.slot} meets a write still in flight")
            self._send_read(req, [None if b == "wait" else b for b in blocks])
        if reads:
            await self.rdata.wait()
        for req in order:
            code = status(req) if status is not None else (BE_ST_MEDIA if req.fault == "media" else BE_ST_OK)
            self.rsp.send_nowait(BeRspTransaction(slot=req.slot, gen=req.gen, status=code))
        await self.rsp.wait()
        for req in order:
            req.answered = self.cycles.now
            self.answered.append(req)

    def hold(self, on=True):
        """Hold back every answer while on; requests are still accepted."""
        self.holding = on
        self.wake.set()

    def partner_reset(self):
        """Drop everything in flight, keep stored block contents."""
        for req in self.outstanding + self.late_rsp:
            for version in req.versions:
                if version.state == "pending":
                    version.state = "poisoned"
        self.outstanding = []
        self.late_rsp = []
        self.wbeats = {}
        self.early_data = {}
        self.due_heap = []
        self.due_reads.clear()
        self.due_others = []
        self.streaming.clear()
        self.responding.clear()
        for channel in (self.req, self.wdata, self.rdata, self.rsp, self.hint):
            channel.clear()

    # Stored contents
    def _deallocated_after(self, glba, lo, hi):
        return any(lo < seq < hi and start <= glba < end for seq, start, end in self.deallocs)

    def _contents(self, glba, before):
        """Contents left by requests ahead of sequence number before: None, 'wait' or (data, meta)."""
        for version in reversed(self.history.get(glba, [])):
            if version.seq >= before or version.state == "poisoned":
                continue
            if self._deallocated_after(glba, version.seq, before):
                return None
            if version.state == "pending":
                return "wait"
            return version.data, version.meta
        return None

    def block_state(self, glba):
        """Latest settled contents of a block: None when deallocated or unwritten."""
        content = self._contents(glba, self.seq + 1)
        return None if content == "wait" else content

    def preload(self, glba, data, meta=bytes(8)):
        self.seq += 1
        version = BlockVersion(self.seq)
        version.data = bytes(data)
        version.meta = bytes(meta)
        version.state = "done"
        self.history.setdefault(glba, []).append(version)

    # Request stream
    async def _accept_requests(self):
        while True:
            txn = await self.req.recv()
            req = BackendRequest(txn, self.cycles.now)
            self.seq += 1
            req.seq = self.seq
            self.request_count += 1
            self.stream.append(req)
            for index, (fault, match) in enumerate(self.fault_queue):
                if req.op != BE_DEALLOC and match(req):
                    req.fault = fault
                    del self.fault_queue[index]
                    break
            if req.op == BE_WRITE:
                for block in range(req.nblocks):
                    version = BlockVersion(req.seq)
                    self.history.setdefault(req.glba + block, []).append(version)
                    req.versions.append(version)
                early = self.early_data.pop((req.slot, req.gen), None)
                if early is not None:
                    self._pair(req, early)
            elif req.op == BE_DEALLOC:
                self.deallocs.append((req.seq, req.glba, req.glba + req.nblocks))
                continue
            req.due = req.accepted + self.latency + (self.rng.randrange(self.jitter + 1) if self.jitter else 0)
            if req.fault == "timeout":
                self.late_rsp.append(req)
            else:
                self._enqueue(req)
                self.wake.set()

    async def _accept_wdata(self):
        while True:
            beat = await self.wdata.recv()
            key = (int(beat.slot), int(beat.gen))
            beats = self.wbeats.setdefault(key, [])
            beats.append((int(beat.data).to_bytes(BEAT_BYTES, "little"), bool(int(beat.poison))))
            if int(beat.last):
                del self.wbeats[key]
                self._apply_write(key, beats)

    def _apply_write(self, key, beats):
        for req in self.outstanding + self.late_rsp:
            if req.op == BE_WRITE and (req.slot, req.gen) == key and not req.beats:
                break
        else:
            self.early_data[key] = beats
            return
        self._pair(req, beats)

    def _pair(self, req, beats):
        key = (req.slot, req.gen)
        req.beats = beats
        expected = req.data_beats() + req.meta_beats()
        if len(beats) != expected:
            self.errors.append(
                f"write slot {key[0]}: {len(beats)} beats, {expected} expected for {req.nblocks} blocks")
        poisoned = any(p for _, p in beats)
        raw = b"".join(d for d, _ in beats)
        data_len = req.nblocks * req.block_bytes
        meta = raw[data_len:]
        for block, version in enumerate(req.versions):
            if poisoned:
                version.state = "poisoned"
                continue
            version.data = raw[block * req.block_bytes:(block + 1) * req.block_bytes]
            version.meta = meta[block * 8:block * 8 + 8] if req.meta8 else bytes(8)
            version.state = "done"

    async def _accept_hints(self):
        while True:
            txn = await self.hint.recv()
            self.hints.append(dict(ns=int(txn.ns), slba=int(txn.slba), nlb=int(txn.nlb),
                                   cattr=int(txn.cattr), ad=int(txn.ad), idr=int(txn.idr),
                                   idw=int(txn.idw), cycle=self.cycles.now))

    # Answers
    def _read_block(self, req, block):
        return self._contents(req.glba + block, req.seq)

    async def _answer(self):
        edge = RisingEdge(self.clock)
        while True:
            if not self.outstanding:
                self.wake.clear()
                await self.wake.wait()
            await edge
            if self.reset.value == 0 or not self.outstanding or self.holding:
                continue
            now = self.cycles.now
            due = [r for r in self.outstanding if r.due <= now]
            if not due:
                continue
            req = self.rng.choice(due)
            if req.op == BE_WRITE and not req.beats:
                continue
            status = BE_ST_MEDIA if req.fault == "media" else BE_ST_OK
            if req.op == BE_READ:
                blocks = [self._read_block(req, b) for b in range(req.nblocks)]
                if "wait" in blocks:
                    continue
                self.outstanding.remove(req)
                self._send_read(req, blocks)
                await self.rdata.wait()
            else:
                self.outstanding.remove(req)
            self.rsp.send_nowait(BeRspTransaction(slot=req.slot, gen=req.gen, status=status))
            await self.rsp.wait()
            req.answered = self.cycles.now
            self.answered.append(req)

    async def _stream(self):
        edge = RisingEdge(self.clock)
        rdata_valid, rdata_ready, rdata_last = self.dut.be_rdata_valid, self.dut.be_rdata_ready, self.dut.be_rdata_last
        rsp_valid, rsp_ready = self.dut.be_rsp_valid, self.dut.be_rsp_ready
        while True:
            if not (self.outstanding or self.streaming or self.responding):
                self.wake.clear()
                await self.wake.wait()
            await edge
            if self.reset.value == 0:
                continue
            now = self.cycles.now

            # Take the handshakes of the cycle: a read's response follows its last beat
            offered = int(rdata_valid.value)
            taken = offered and int(rdata_ready.value)
            if self.streaming or self.due_reads:
                self.stream_cycles += 1
                self.stream_offered += offered
                self.stream_beats += taken
            if taken and int(rdata_last.value) and self.streaming:
                req = self.streaming.popleft()
                self._queue_response(req)
            if int(rsp_valid.value) and int(rsp_ready.value) and self.responding:
                req = self.responding.popleft()
                if req is not None:
                    req.answered = now
                    self.answered.append(req)
            if self.holding:
                continue

            # Move due requests out of the heap, skipping those answered or dropped meanwhile
            while self.due_heap and self.due_heap[0][0] <= now:
                _, _, req = heapq.heappop(self.due_heap)
                if req in self.outstanding:
                    (self.due_reads if req.op == BE_READ else self.due_others).append(req)

            # Answer due writes once their data is in, and flushes
            for req in list(self.due_others):
                if req not in self.outstanding:
                    self.due_others.remove(req)
                elif req.op != BE_WRITE or req.beats:
                    self.due_others.remove(req)
                    self.outstanding.remove(req)
                    self._queue_response(req)

            # Queue the next due read behind the last beats of the one in flight, so that no cycle is lost
            if self.rdata.count() > 1:
                continue
            for index, req in enumerate(self.due_reads):
                if req not in self.outstanding:
                    continue
                blocks = [self._read_block(req, b) for b in range(req.nblocks)]
                if "wait" in blocks:
                    continue
                del self.due_reads[index]
                self.outstanding.remove(req)
                self._send_read(req, blocks)
                self.streaming.append(req)
                break
            while self.due_reads and self.due_reads[0] not in self.outstanding:
                self.due_reads.popleft()

    def _queue_response(self, req):
        status = BE_ST_MEDIA if req.fault == "media" else BE_ST_OK
        self.responding.append(req)
        self.rsp.send_nowait(BeRspTransaction(slot=req.slot, gen=req.gen, status=status))

    def _send_read(self, req, blocks):
        nodata = 0
        data = bytearray()
        meta = bytearray()
        for block, content in enumerate(blocks):
            if content is None:
                nodata |= 1 << block
                data += bytes([NODATA_PATTERN]) * req.block_bytes
                meta += bytes([NODATA_PATTERN]) * 8
            else:
                data += content[0]
                meta += content[1]
        payload = bytes(data)
        if req.meta8:
            meta_bytes = bytes(meta) + bytes(-len(meta) % BEAT_BYTES)
            payload += meta_bytes
        beats = len(payload) // BEAT_BYTES
        for beat in range(beats):
            chunk = payload[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
            self.rdata.send_nowait(BeRdataTransaction(
                data=int.from_bytes(chunk, "little"), slot=req.slot, gen=req.gen,
                last=beat == beats - 1, nodata=nodata))
