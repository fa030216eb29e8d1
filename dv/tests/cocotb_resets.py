"""Controller reset, shutdown, deep queue wrap and slot fencing"""

import itertools
import random
import warnings
from collections import deque

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge

from cocotb_errors import ErrorsTest, HostWatch, overlaps
from env import regmap as R
from env.axi_mem import ready_pattern
from env.host import msix_address
from env.streams import BE_FLUSH, BE_READ, BE_WRITE, BeRdataTransaction
from model import (ABORT_SQ_DELETED, DATA_XFER_ERROR, INTERNAL_ERROR, INVALID_OPCODE, OP_FLUSH, OP_WRITE_ZEROES,
                   SUCCESS, Sqe, rw_sqe, status_name)
from model.overlap_model import OverlapModel

warnings.filterwarnings("ignore", category=DeprecationWarning)

# FW_STATUS fields
FW_EN = 1 << 0
FW_RDY = 1 << 1


def fw_shst(value):
    return value >> 4 & 3


HANDSHAKES = [("bar_axi_arvalid", "bar_axi_arready"), ("fw_axil_arvalid", "fw_axil_arready"),
              ("bar_axi_awvalid", "bar_axi_awready"), ("bar_axi_wvalid", "bar_axi_wready"),
              ("be_rsp_valid", "be_rsp_ready"), ("be_rdata_valid", "be_rdata_ready"),
              ("host_axi_rvalid", "host_axi_rready"), ("dram_axi_rvalid", "dram_axi_rready"),
              ("host_axi_bvalid", "host_axi_bready"), ("dram_axi_bvalid", "dram_axi_bready")]

# The W beat may follow its AW by a cycle, and the firmware port serves one transaction at a time,
# so its read waits at most one cycle behind the status read that ended the reset
HANDSHAKE_LIMIT = {"bar_axi_wvalid": 2, "fw_axil_arvalid": 2}
STALE_EVENTS = {"stale_be_rsp", "stale_be_data", "stale_host_rsp", "stale_dram_rsp"}
CC_IO_SIZES = 6 << 16 | 4 << 20
CC_SHN_NORMAL = 1 << 14
WD_TIMEOUT_RESET = 0x0100_0000


class ResetsTest(ErrorsTest):
    """First-cycle accesses after a controller reset or shutdown, and the state a controller reset keeps."""

    late_first = []

    def quiet_sources(self):
        p = self.p
        return [(p.ftl.rsp, self.cfg.be_busy), (p.ftl.rdata, self.cfg.be_busy),
                (p.host_mem.r, self.cfg.host_busy), (p.host_mem.b, self.cfg.host_busy),
                (p.dram.r, self.cfg.dram_busy), (p.dram.b, self.cfg.dram_busy)]

    def present(self, state, doorbell):
        """Queue one transfer on every input port, driven on the next clock edge."""
        p = self.p
        for source, _ in self.quiet_sources():
            source.clear_pause_generator()
            source.pause = False
        state["outstanding"] = dict(host=p.host_mem.outstanding_reads, dram=p.dram.outstanding_reads,
                                    backend=len(p.ftl.outstanding))
        state["bar_read"] = cocotb.start_soon(self.host.bar.read(R.CSTS, 4))
        state["bar_write"] = cocotb.start_soon(self.host.bar.write(doorbell[0], doorbell[1].to_bytes(4, "little")))
        state["fw_read"] = cocotb.start_soon(self.fw.axil.read(R.FW_STATUS, 4))

        # A late response of a fenced slot goes first, then one that no slot expects
        for req in self.late_first:
            p.ftl.send_stale_response(req.slot, req.gen)
        fenced = {(req.slot, req.gen) for req in self.late_first}
        p.ftl.send_stale_response(5, 4 if (5, 3) in fenced else 3)
        p.ftl.rdata.send_nowait(BeRdataTransaction(data=0, slot=9, gen=2, last=1, nodata=0))
        p.host_mem.send_stale_read(77)
        p.host_mem.send_stale_write_response(0)
        p.dram.send_stale_read(13)
        p.dram.send_stale_write_response(5)
        state["recorder"] = cocotb.start_soon(self.record_handshakes(state))

    async def record_handshakes(self, state):
        seen = {}
        for cycle in range(1, 13):
            await FallingEdge(self.dut.clk)
            for valid, ready in HANDSHAKES:
                if valid not in seen and int(getattr(self.dut, valid).value) and int(getattr(self.dut, ready).value):
                    seen[valid] = cycle
        state["handshakes"] = seen

    async def first_cycle_after(self, condition, label, doorbell, timeout=60_000, release_after=None):
        """Poll FW_STATUS back to back, and in the cycle after the read that meets condition present a
        transfer on every input port. Returns the results, or None when the condition never held."""
        dut = self.dut
        self.fw.stop()
        state = dict(trigger=None)
        addresses = deque()

        # Pair firmware reads with their data at the port
        async def watch():
            while state["trigger"] is None:
                await FallingEdge(dut.clk)
                if int(dut.fw_axil_arvalid.value) and int(dut.fw_axil_arready.value):
                    addresses.append(int(dut.fw_axil_araddr.value))
                if int(dut.fw_axil_rvalid.value) and int(dut.fw_axil_rready.value):
                    addr = addresses.popleft() if addresses else None
                    value = int(dut.fw_axil_rdata.value)
                    if addr == R.FW_STATUS and condition(value):
                        state["trigger"] = self.now
                        state["status"] = value
                        self.present(state, doorbell)

        watcher = cocotb.start_soon(watch())
        start = self.now
        while state["trigger"] is None and self.now - start < timeout:
            await self.fw.read(R.FW_STATUS)

            # Free the fenced slots, and then send their late responses, when the end does not come
            if release_after is not None and self.late_first and self.now - start > release_after:
                if "slot_release" not in state:
                    self.check(False, f"{label}: not ended {release_after} cycles after the request with a "
                               "fenced slot waiting for its late response")
                    for req in self.late_first:
                        await self.fw.write(R.SLOT_RELEASE, req.slot)
                    state["slot_release"] = self.now
                elif self.now - state["slot_release"] > 10_000:
                    for req in self.late_first:
                        self.p.ftl.send_stale_response(req.slot, req.gen)
                    self.late_first = []
                    state["released"] = self.now
        if state["trigger"] is None:
            watcher.cancel()
            self.check(False, f"{label}: FW_STATUS never showed the end within {timeout} cycles")
            self.fw.start()
            return None
        self.info("%s: FW_STATUS %#x read at cycle %d, %d cycles after the request", label, state["status"],
                  state["trigger"], state["trigger"] - start)
        await state["recorder"]
        await self.cycles(300)
        for source, busy in self.quiet_sources():
            if busy:
                source.set_pause_generator(ready_pattern(random.Random(self.rng.random()), busy))

        handshakes = state["handshakes"]
        self.info("%s: first transfer cycle per port after the status read: %s", label, handshakes)
        late = {v: c for v, c in handshakes.items() if c > HANDSHAKE_LIMIT.get(v, 1)}
        missing = [v for v, _ in HANDSHAKES if v not in handshakes]
        self.check(not late and not missing, f"{label}: transfers not taken in the first cycle: late {late}, "
                   f"never taken {missing}")
        done = all(state[k].done() for k in ("bar_read", "fw_read", "bar_write"))
        self.check(done, f"{label}: BAR0 or firmware access of the first cycle not answered in 300 cycles")
        if done:
            state["csts"] = int.from_bytes(state["bar_read"].result().data, "little")
            state["fw_status"] = int.from_bytes(state["fw_read"].result().data, "little")
            self.info("%s: CSTS %#x and FW_STATUS %#x read in the first cycle", label, state["csts"],
                      state["fw_status"])
        self.fw.start()
        return state

    def report_unstick(self, state, requested, end):
        if "slot_release" in state:
            self.info("SLOT_RELEASE written %d cycles after the CC write, %s", state["slot_release"] - requested,
                      f"{end} {state['trigger'] - state['slot_release']} cycles after it" if "released" not in state
                      else "without effect")
        if "released" in state:
            self.info("late response sent %d cycles after the CC write, %s %d cycles after it",
                      state["released"] - requested, end, state["trigger"] - state["released"])

    async def check_stale_events(self, label, allowed=()):
        events = await self.fw.read_events()
        missing = STALE_EVENTS - events
        extra = events - STALE_EVENTS - set(allowed)
        self.check(not missing, f"{label}: stale transfers of the first cycle not reported: {sorted(missing)}")
        self.check(not extra, f"{label}: unexpected events {sorted(extra)}")

    # State before a controller reset that the specification keeps across it
    async def mark_kept_state(self):
        self.info("a CQE on a masked vector leaves its pending bit set")
        await self.host.set_vector_mask(2, True)
        await self.run_commands(2, [Sqe(OP_FLUSH, self.cid(2), nsid=1)])
        await self.cycles(200)
        pending = await self.host.read64(R.MSIX_PBA)
        self.check(pending >> 2 & 1, f"PBA {pending:#x} after a CQE on masked vector 2, expected bit 2 set")
        await self.host.write32(R.INTMS, 1 << 3)
        await self.fw.write(R.ARB, 2)
        await self.fw.write(R.COAL_DISABLE, 0x6)
        answer = await self.abort(1, 0x777, "Abort of a CID never used")
        self.check(answer is None or answer, "Abort of a CID never used: NOT_ABORTED 0")
        self.kept_abort = await self.fw.read(R.ABORT_STATUS)
        self.kept_mdts = await self.fw.read(R.MDTS)
        self.kept_ns = [await self.fw.read(R.NS_TABLE + 32 * (nsid - 1) + 0x10) for nsid in (1, 2, 4)]

    async def check_kept_state(self, label, queues):
        """Registers and queue state after the controller reset, before anything is programmed again."""
        host, fw = self.host, self.fw
        wrong = []
        read = []

        def expect(name, seen, want):
            read.append(name)
            if seen != want:
                wrong.append(f"{name} {seen:#x} (expected {want:#x})")

        # BAR0 registers
        csts = await host.read32(R.CSTS)
        expect("CSTS", csts & 0xF, 0)
        expect("CC", await host.read32(R.CC), CC_IO_SIZES)
        expect("AQA", await host.read32(R.AQA), 31 | 31 << 16)
        expect("ASQ", await host.read64(R.ASQ), 0x0010_0000)
        expect("ACQ", await host.read64(R.ACQ), 0x0020_0000)
        expect("INTMS", await host.read32(R.INTMS), 1 << 3)
        for vector in (0, 1, 2):
            expect(f"MSI-X {vector} address", await host.read64(R.MSIX_TABLE + 16 * vector), msix_address(vector))
            expect(f"MSI-X {vector} data and mask", await host.read64(R.MSIX_TABLE + 16 * vector + 8),
                   0xC0DE_0000 | vector | int(vector == 2) << 32)
        expect("PBA", await host.read64(R.MSIX_PBA) & 0x7, 1 << 2)

        # Register file firmware registers and mailbox
        expect("IRQ_ENABLE", await fw.read(R.IRQ_ENABLE), R.IRQ_ADMIN_SQE | R.IRQ_ENABLE_CHANGED)
        expect("MBOX_SQ_COUNT", await fw.read(R.MBOX_SQ_COUNT) & 7, 0)
        expect("MBOX_CQ_SPACE", await fw.read(R.MBOX_CQ_SPACE) & 7, 4)

        # Command table, arbiter, completion engine and scheduler
        expect("ABORT_STATUS", await fw.read(R.ABORT_STATUS), self.kept_abort)
        expect("MDTS", await fw.read(R.MDTS), self.kept_mdts)
        for nsid, word in zip((1, 2, 4), self.kept_ns):
            expect(f"namespace {nsid} format", await fw.read(R.NS_TABLE + 32 * (nsid - 1) + 0x10), word)
        expect("ARB", await fw.read(R.ARB) & 0x7, 2)
        expect("COAL_DISABLE", await fw.read(R.COAL_DISABLE), 0x7)
        for qid, (sq_base, depth) in queues.items():
            entry = R.SQ_TABLE + 16 * qid
            expect(f"SQ {qid} base", await fw.read(entry) | await fw.read(entry + 4) << 32, sq_base)
            expect(f"SQ {qid} size and CQ", await fw.read(entry + 8) & 0xFFFFFF, (depth - 1) | qid << 16)
            expect(f"SQ {qid} enable, busy and head", await fw.read(entry + 12), 0)
            entry = R.CQ_TABLE + 16 * qid
            expect(f"CQ {qid} size, vector and IEN", await fw.read(entry + 8) & 0x1FFFFFF,
                   (depth - 1) | qid << 16 | 1 << 24)
            expect(f"CQ {qid} enable and tail", await fw.read(entry + 12), 0)
        expect("SLOTS_IN_USE", await fw.read(R.SLOTS_IN_USE), 0)
        expect("FENCED_COUNT", await fw.read(R.FENCED_COUNT), 0)
        self.info("%s: %d kept or cleared fields read", label, len(read))
        self.check(not wrong, f"{label}: after the controller reset: {'; '.join(wrong)}")

    def forget_dropped(self, ns):
        """Commands dropped by the reset: a write may or may not have reached the media."""
        dropped = self.sb.drop_outstanding()
        for exp in dropped:
            if exp.sqe.opcode in (0x01, 0x08):
                for k in range(exp.sqe.nlb + 1):
                    self.model.unknown.add(ns.base + exp.sqe.slba + k)
        return dropped

    def sq_bases(self, queues, depth):
        return {qid: (self.host.sqs[qid].base, depth) for qid in queues}

    def stray_doorbell(self, qid):
        """A flush SQE placed at the tail of an SQ, and its doorbell write."""
        sq = self.host.sqs[qid]
        addr = self.host.submit(qid, Sqe(OP_FLUSH, 0xBEEF, nsid=1).pack())
        sq.unrung = []
        return (R.sq_doorbell(qid), sq.tail), (addr, addr + 64)

    async def writes_then_reads(self, queues, first_lba, reads_from):
        """Writes whose data has reached the back end, then reads behind them, all in flight."""
        ns = self.namespaces[1]
        writes = []
        for index in range(16):
            qid = queues[index % len(queues)]
            sqe, lists = self.write_cmd(qid, 1, first_lba + 8 * index, 8)
            writes.append(self.issue(qid, sqe, lists))
        for qid in queues:
            await self.ring(qid)
        start = self.now
        while self.now - start < 20_000:
            placed = [r for r in self.p.ftl.stream if r.op == BE_WRITE and r.beats and r.accepted >= start
                      and first_lba <= r.glba - ns.base < first_lba + 128]
            if len(placed) >= len(writes):
                break
            await self.cycles(32)
        self.info("%d writes have their data at the back end, %d answered", len(placed),
                  sum(e.completed is not None for e in writes))
        reads = []
        for index in range(24):
            qid = queues[(index + 1) % len(queues)]
            sqe, lists = self.read_cmd(qid, 1, reads_from[index % len(reads_from)], 8)
            reads.append(self.issue(qid, sqe, lists))
        for qid in queues:
            await self.ring(qid)
        return writes, reads


# First-cycle accesses after CC.EN is cleared in mid-traffic
@pyuvm.test()
class DisableFirstCycleTest(ResetsTest):
    config = dict(watchdog=250_000, host_busy=10, be_busy=10, dram_busy=10, be_jitter=200)
    fence_flush = False

    async def body(self):
        queues = (1, 2, 3)
        await self.bring_up(queues=queues, depth=64)
        ns1 = self.namespaces[1]
        watch = HostWatch(self.p.host_mem)

        self.info("blocks written before the reset, a deallocate over part of them")
        for lba in range(0, 64, 16):
            await self.rw(1, "w", 1, lba, 16)
        await self.run_commands(1, [self.dsm_cmd(1, 1, [(0, 16, 32)])])

        self.info("registers, an Abort answer and an error log record to survive the reset")
        await self.fw.read_error_log()
        await self.mark_kept_state()
        bad = self.issue(1, Sqe(0x7F, self.cid(1), nsid=1))
        await self.ring(1)
        await self.wait_done(20_000, [bad])

        if self.fence_flush:
            await self.fence_a_flush()
        await self.fw.read_events()

        self.info("writes with their data placed and reads behind them on three SQs")
        writes, reads = await self.writes_then_reads(queues, 4096, list(range(0, 64, 8)))
        await self.cycles(600)
        doorbell, stray = self.stray_doorbell(1)
        self.info("clearing CC.EN with %d back-end requests and %d host reads outstanding",
                  len(self.p.ftl.outstanding), self.p.host_mem.outstanding_reads)
        self.check(any(e.completed is None for e in writes + reads), "nothing in flight when CC.EN was cleared")
        cleared = self.now
        await self.host.disable()

        fenced = bool(self.late_first)
        state = await self.first_cycle_after(lambda v: not v & FW_RDY, "controller reset", doorbell,
                                             release_after=20_000 if fenced else None)
        if state is not None:
            last_rsp = max([r.answered for r in self.p.ftl.answered] + [cleared])
            self.info("RDY read clear %d cycles after the CC write, %d after the last back-end response",
                      state["trigger"] - cleared, state["trigger"] - last_rsp)
            self.report_unstick(state, cleared, "RDY read clear")
            self.check(not any(state["outstanding"].values()),
                       f"responses outstanding when RDY read clear: {state['outstanding']}")
            fenced = await self.fw.read(R.FENCED_COUNT)
            self.check(fenced == 0, f"FENCED_COUNT {fenced} after the late flush response, expected 0")
            if "csts" in state:
                self.check(state["csts"] & 0xF == 0, f"CSTS {state['csts']:#x} in the first cycle, expected RDY, "
                           "CFS and SHST clear")
                self.check(state["fw_status"] & 0x7F == 0, f"FW_STATUS {state['fw_status']:#x} in the first cycle, "
                           "expected EN, RDY, stop and SHST clear")
        await self.check_stale_events("controller reset")
        self.check(not watch.read_touching([stray], cleared), "the SQE rung in the first cycle was fetched")

        dropped = self.forget_dropped(ns1)
        self.info("%d commands completed before the reset, %d dropped",
                  len(writes) + len(reads) - len(dropped), len(dropped))
        await self.check_kept_state("controller reset", self.sq_bases(queues, 64))
        await self.expect_records([(1, bad.cid, *INVALID_OPCODE)], "controller reset", exact=False)

        self.info("CC.EN set again, queues created again, traffic to completion")
        self.host.forget_queues()
        await self.enable_again(queues)
        await self.check_traffic(queues, list(range(0, 64, 8)) + [4096 + 8 * i for i in range(16)])
        self.check(not watch.read_touching([stray], cleared), "the SQE rung in the first cycle was fetched")
        self.sb.final_check()

    async def fence_a_flush(self):
        """A flush timed out by the watchdog: its slot stays fenced and its response is held back."""
        self.info("a flush timed out by the watchdog, its slot fenced and its response held back")
        await self.fw.write(R.WD_TIMEOUT, 3000)
        self.p.ftl.inject("timeout", lambda req: req.op == BE_FLUSH)
        flush = self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1))
        flush.status = INTERNAL_ERROR
        await self.ring(1)
        await self.wait_done(20_000, [flush])
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 1, f"FENCED_COUNT {fenced} after the flush timed out, expected 1")
        await self.fw.write(R.WD_TIMEOUT, WD_TIMEOUT_RESET)
        self.late_first = list(self.p.ftl.late_rsp)
        self.p.ftl.late_rsp.clear()

    async def enable_again(self, queues):
        """Enable and create the queues again; unmasking vector 2 sends its kept pending message."""
        since = self.now
        await self.bring_up(queues=queues, depth=64, program_tables=False)
        sent = self.msix_after(2, since)
        self.check(len(sent) == 1, f"{len(sent)} messages on vector 2 after its pending bit was kept and the "
                   "vector unmasked, expected 1")
        pending = await self.host.read64(R.MSIX_PBA)
        self.check(pending & 0x7 == 0, f"PBA {pending:#x} after the unmask, expected bits 2:0 clear")

    async def check_traffic(self, queues, lbas):
        exps = []
        for index, lba in enumerate(lbas):
            qid = queues[index % len(queues)]
            sqe, lists = self.read_cmd(qid, 1, lba, 8)
            exps.append(self.issue(qid, sqe, lists))
        for index in range(12):
            qid = queues[index % len(queues)]
            sqe, lists = self.write_cmd(qid, 1, 8192 + 8 * index, 8)
            exps.append(self.issue(qid, sqe, lists))
        for qid in queues:
            await self.ring(qid)
        await self.wait_done(60_000, exps)
        for lba in range(8192, 8192 + 96, 32):
            await self.rw(queues[0], "r", 1, lba, 32)


# The same with a slot fenced by the watchdog, its late response given in the first cycle
@pyuvm.test()
class DisableFencedTest(DisableFirstCycleTest):
    fence_flush = True


# First-cycle accesses after a shutdown completes
@pyuvm.test()
class ShutdownFirstCycleTest(DisableFirstCycleTest):
    config = dict(watchdog=250_000, host_busy=10, be_busy=10, dram_busy=10, be_jitter=200)

    async def body(self):
        queues = (1, 2)
        await self.bring_up(queues=queues, depth=64)
        watch = HostWatch(self.p.host_mem)
        for lba in range(0, 64, 16):
            await self.rw(1, "w", 1, lba, 16)
        await self.mark_kept_state()
        if self.fence_flush:
            await self.fence_a_flush()
        await self.fw.read_events()

        self.info("writes and reads in flight, then CC.SHN 01b")
        writes, reads = await self.writes_then_reads(queues, 4096, list(range(0, 64, 8)))
        await self.cycles(600)
        doorbell, stray = self.stray_doorbell(1)
        requested = self.now
        await self.host.write32(R.CC, 1 | CC_SHN_NORMAL | CC_IO_SIZES)

        state = await self.first_cycle_after(lambda v: fw_shst(v) == 2, "shutdown", doorbell,
                                             release_after=20_000 if self.late_first else None)
        if state is not None:
            self.info("SHST read 10b %d cycles after the CC write", state["trigger"] - requested)
            self.report_unstick(state, requested, "SHST read 10b")
            self.check(not any(state["outstanding"].values()),
                       f"responses outstanding when SHST read 10b: {state['outstanding']}")
            early = [e for e in writes + reads if e.completed is None or e.completed > state["trigger"]]
            self.check(not early, f"{len(early)} commands in flight at the shutdown completed after SHST 10b")
            last_write = max((r.accepted for r in self.p.ftl.stream if r.op == BE_WRITE), default=0)
            self.check(any(r.op == 2 and r.accepted > last_write for r in self.p.ftl.stream),
                       "no back-end flush after the last write of the shutdown")
            if "csts" in state:
                self.check(state["csts"] & 0xF == 0x9, f"CSTS {state['csts']:#x} in the first cycle, expected RDY "
                           "set and SHST 10b")
                want = FW_EN | FW_RDY | 2 << 4
                self.check(state["fw_status"] & 0x7F == want, f"FW_STATUS {state['fw_status']:#x} in the first "
                           f"cycle, expected {want:#x}")
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 0, f"FENCED_COUNT {fenced} after the first cycle of the shutdown, expected 0")
        await self.check_stale_events("shutdown")
        await self.cycles(2000)
        self.check(not watch.read_touching([stray], requested), "an SQE rung after the shutdown was fetched")
        csts = await self.host.read32(R.CSTS)
        self.check(csts & 0xD == 0x9, f"CSTS {csts:#x} 2,000 cycles after the shutdown, expected RDY and SHST 10b")

        self.info("CC.EN cleared after the shutdown")
        await self.host.disable()
        waited = await self.host.wait_ready(False, 20_000)
        self.check(waited is not None, "RDY not cleared after CC.EN cleared on a shut-down controller")
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 2 & 3 == 0, f"SHST {csts >> 2 & 3} after the controller reset, expected 00b")
        self.check(not self.sb.outstanding(), "commands left without CQE by the shutdown")
        await self.check_kept_state("shutdown and controller reset", self.sq_bases(queues, 64))

        self.info("CC.EN set again, queues created again, traffic to completion")
        self.host.forget_queues()
        await self.enable_again(queues)
        await self.check_traffic(queues, list(range(0, 64, 8)) + [4096 + 8 * i for i in range(16)])
        self.check(not watch.read_touching([stray], requested), "the SQE rung after the shutdown was fetched")
        self.check(not self.sb.unexpected, "a CQE for the SQE rung after the shutdown")
        self.sb.final_check()


# The same with a slot fenced by the watchdog, its late response given in the first cycle
@pyuvm.test()
class ShutdownFencedTest(ShutdownFirstCycleTest):
    fence_flush = True


# A 65,536-entry SQ and CQ wrapping under read and write load
@pyuvm.test()
class SqWrapLoadTest(ResetsTest):
    config = dict(watchdog=1_500_000, host_busy=10, be_busy=10, be_jitter=400)

    DEPTH = 65536
    LOAD = 320
    BEFORE_END = 160

    async def body(self):
        await self.bring_up(queues=(), depth=4)
        await self.fw.write(R.COAL, 0xFF)
        cqe = await self.host.create_io_queue_pair(1, self.DEPTH, self.DEPTH)
        self.check(cqe is not None and cqe.status == SUCCESS, "65,536-entry queue pair not created")
        if cqe is None or cqe.status != SUCCESS:
            return
        sq, cq = self.host.sqs[1], self.host.cqs[1]

        # Run the queue to its end with commands that need no slot
        prefix = self.DEPTH - self.BEFORE_END
        self.info("moving head and tail to %d with %d invalid-opcode commands", prefix, prefix)
        issued = 0
        previous = []
        while issued < prefix:
            count = min(4096, prefix - issued)
            exps = [self.issue(1, Sqe(0x7E, self.cid(1), nsid=1)) for _ in range(count)]
            await self.ring(1)
            if not await self.wait_done(100_000, previous):
                return
            issued += count
            previous = exps
            if issued % 16384 < 4096:
                self.info("%d of %d SQEs issued", issued, prefix)
        if not await self.wait_done(100_000, previous):
            return
        await self.cycles(200)
        head = await self.sq_head(1)
        self.check(head == prefix and sq.tail == prefix and cq.head == prefix,
                   f"SQ head {head}, tail {sq.tail}, CQ head {cq.head} before the load, expected {prefix}")
        before = len(cq.entries)

        self.info("%d reads and writes across the wrap, on 64 shared blocks and on blocks of their own", self.LOAD)
        watch = HostWatch(self.p.host_mem)
        overlap = OverlapModel(self.model)
        ns = self.namespaces[1]
        overlap.track(ns, 0, 1 << 20)
        load = []
        rings = []
        for batch in range(4):
            for _ in range(self.LOAD // 4):
                index = sq.tail
                shared = self.rng.random() < 0.5
                nblocks = self.rng.choice((8, 12, 16))
                slba = self.rng.randrange(0, 64 - nblocks + 1) if shared else 65536 + 64 * len(load)
                if self.rng.random() < 0.5:
                    sqe, _ = self.write_cmd(1, 1, slba, nblocks, offset=self.rng.randrange(0, 4096, 4))
                else:
                    sqe, _ = self.read_cmd(1, 1, slba, nblocks, offset=self.rng.randrange(0, 4096, 4))
                exp = overlap.submit(1, sqe, self.host, self.now)
                exp.sqe_addr = self.host.submit(1, sqe.pack())
                exp.list_pages = []
                exp.sq_index = index
                self.sb.expect(exp)
                self.pending_ring.setdefault(1, []).append(exp)
                load.append(exp)
            rings.append((sq.tail, await self.ring(1)))
            await self.cycles(self.rng.randrange(100, 400))
        await self.wait_done(150_000, load)

        self.info("reading the shared blocks back")
        back = []
        for lba in range(0, 64, 16):
            sqe, _ = self.read_cmd(1, 1, lba, 16)
            exp = overlap.submit(1, sqe, self.host, self.now)
            exp.sqe_addr = self.host.submit(1, sqe.pack())
            exp.list_pages = []
            exp.sq_index = (sq.tail - 1) % self.DEPTH
            self.sb.expect(exp)
            self.pending_ring.setdefault(1, []).append(exp)
            back.append(exp)
        await self.ring(1)
        await self.wait_done(30_000, back)
        self.check_wrap(load + back, cq.entries[before:], sq.tail, rings)

        # SQE fetches stay inside the ring and never cross its end
        ring_end = sq.base + 64 * self.DEPTH
        fetches = [r for r in watch.reads if sq.base <= r[0] < ring_end + 4096]
        beyond = [r for r in fetches if r[0] + r[1] > ring_end]
        last_entry = [r for r in fetches if r[0] <= ring_end - 64 < r[0] + r[1]]
        self.info("%d SQE fetches during the load, %d of them ending at the last entry", len(fetches), len(last_entry))
        self.check(not beyond and last_entry, f"SQE fetches past the end of the ring: {beyond[:4]}")
        self.info("%d commands judged, %d block reads with more than one allowed state", overlap.judged,
                  overlap.choices)
        self.sb.final_check()

    def check_wrap(self, exps, entries, tail, rings):
        depth = self.DEPTH
        done = [e for e in exps if e.completed is not None]
        self.check(len(entries) == len(exps), f"{len(entries)} CQEs on CQ 1 for {len(exps)} commands")

        # SQHD lies past the command's own entry and not past the tail
        wrong = []
        for exp in done:
            past = (exp.cqe.sqhd - (exp.sq_index + 1)) % depth
            if past > (tail - (exp.sq_index + 1)) % depth:
                wrong.append((exp.sq_index, exp.cqe.sqhd))
        self.check(not wrong, f"SQHD before its own entry or past the tail (index, SQHD): {wrong[:6]}")

        # SQHD never moves back, and the phase inverts exactly at the end of the CQ
        backwards = [(a.sqhd, b.sqhd) for a, b in zip(entries, entries[1:]) if (b.sqhd - a.sqhd) % depth > depth // 2]
        self.check(not backwards, f"SQHD moved back between CQEs: {backwards[:6]}")
        first_slot = depth - self.BEFORE_END
        phases = [(first_slot + k < depth, c.phase) for k, c in enumerate(entries)]
        bad_phase = [k for k, (first_pass, phase) in enumerate(phases) if phase != (1 if first_pass else 0)]
        self.check(not bad_phase, f"phase tags wrong at CQEs {bad_phase[:6]} after the start of the load")
        self.check(entries and entries[-1].sqhd == tail, f"last SQHD {entries[-1].sqhd if entries else None}, "
                   f"expected the tail {tail}")

        # The wraps happen while commands are outstanding
        def live_at(cycle):
            return sum(1 for e in exps if e.doorbell is not None and e.doorbell <= cycle
                       and (e.completed is None or e.completed > cycle))

        wrapped_cq = entries[self.BEFORE_END] if len(entries) > self.BEFORE_END else None
        wrapped_head = next((c for c in entries if c.sqhd < self.BEFORE_END), None)
        tail_ring = next((r for r in rings if r[0] < self.BEFORE_END), None)
        figures = dict(cq=live_at(wrapped_cq.cycle) if wrapped_cq else 0,
                       head=live_at(wrapped_head.cycle) if wrapped_head else 0,
                       tail=live_at(tail_ring[1] - 1) if tail_ring else 0)
        self.info("commands outstanding when the CQ wrapped %d, when SQHD wrapped %d, when the tail wrapped %d",
                  figures["cq"], figures["head"], figures["tail"])
        self.check(min(figures.values()) >= 16, f"a wrap with fewer than 16 commands outstanding: {figures}")


# Abort and SQ deletion while host data reads are outstanding, and a back-end timeout fence
@pyuvm.test()
class SlotFenceTest(ResetsTest):
    config = dict(watchdog=400_000, host_busy=10, be_busy=10, be_jitter=300)

    DELAY = 4000

    def build_phase(self):
        super().build_phase()
        self.delayed = []
        self.returns = []

    def delay_reads(self, addr, length):
        return self.DELAY if overlaps(addr, length, self.delayed) else 0

    async def background(self, sqid, stop, issued):
        """Reads of written blocks and writes of fresh ones, about 24 in flight."""
        count = 0
        while not stop:
            live = [e for e in issued if e.completed is None]
            for _ in range(24 - len(live)):
                if count % 2:
                    sqe, lists = self.read_cmd(sqid, 1, 8 * self.rng.randrange(64), 8)
                else:
                    sqe, lists = self.write_cmd(sqid, 1, (1 << 20) + 8 * count, 8)
                issued.append(self.issue(sqid, sqe, lists))
                count += 1
            if self.pending_ring.get(sqid):
                await self.ring(sqid)
            await self.cycles(150)

    def victim_write(self, sqid, slba):
        sqe, lists = self.write_cmd(sqid, 1, slba, 32)
        exp = self.issue(sqid, sqe, lists)
        self.delayed += [(a, a + n) for a, n in exp.buffers]
        return exp

    async def wait_data_read(self, exp, timeout=20_000):
        ranges = [(a, a + n) for a, n in exp.buffers]
        start = self.now
        while self.now - start < timeout:
            seen = self.watch.read_touching(ranges, exp.doorbell or 0)
            if seen:
                return seen[0][2]
            await self.cycles(4)
        self.check(False, f"no host data read of SQ {exp.sqid} CID {exp.cid} within {timeout} cycles")
        return None

    def check_release_after_data(self, exp, label, units=4):
        """Each slot of the command stays bound from before its unit's first host data read until that data
        has returned, and is granted again after its release."""
        ns = self.namespaces[1]
        start = exp.sqe.prp1
        landed = {}
        first_read = {}
        for addr, length, cycle in self.returns:
            for unit in range(4):
                if overlaps(addr, length, [(start + 4096 * unit, start + 4096 * (unit + 1))]):
                    landed[unit] = max(landed.get(unit, 0), cycle)
        for addr, length, cycle in self.watch.reads:
            for unit in range(4):
                if overlaps(addr, length, [(start + 4096 * unit, start + 4096 * (unit + 1))]):
                    first_read[unit] = min(first_read.get(unit, cycle), cycle)
        requests = [r for r in self.p.ftl.stream if r.op == BE_WRITE
                    and exp.sqe.slba <= r.glba - ns.base < exp.sqe.slba + exp.sqe.nlb + 1]
        wrong = []
        reused = 0
        trace = self.trace()
        for req in requests:
            unit = (req.glba - ns.base - exp.sqe.slba) // 8
            read, back = first_read.get(unit), landed.get(unit)
            grant = max((c for c, rel, _, s in trace if not rel and s == req.slot and read is not None
                         and c <= read), default=None)
            release = next((c for c, rel, _, s in trace if rel and s == req.slot and grant is not None
                            and c > grant), None)
            if None in (read, back, grant, release) or release <= back or release < req.accepted:
                wrong.append(dict(unit=unit, slot=req.slot, grant=grant, first_read=read, data_back=back,
                                  release=release))
            if release is not None and any(not rel and s == req.slot and c > release for c, rel, _, s in trace):
                reused += 1
        self.info("%s: %d units on slots %s, each slot held from before its first host data read until the "
                  "data was back, %d slots granted again", label, len(requests), [r.slot for r in requests], reused)
        if units is not None:
            self.check(len(requests) == units, f"{label}: {len(requests)} back-end write requests, expected {units}")
        self.check(not wrong, f"{label}: slot not held across its host data reads: {wrong}")
        self.check(reused == len(requests), f"{label}: only {reused} of {len(requests)} slots granted again")

    async def timeout_with_data_held(self):
        """Back-end timeout of a read whose data has reached its slot while the host holds the W channel."""
        self.info("back-end timeout of a read whose host write is held on the W channel")
        ns1 = self.namespaces[1]
        await self.rw(1, "w", 1, 608, 8)
        await self.fw.read_events()
        await self.fw.write(R.WD_TIMEOUT, 3000)
        self.p.ftl.inject("timeout", lambda req: req.op == BE_READ and req.glba == ns1.base + 608)
        w_channel = self.p.host_mem.w
        w_channel.set_pause_generator(itertools.repeat(True))
        sqe, lists = self.read_cmd(1, 1, 608, 8)
        held = self.issue(1, sqe, lists)
        held.status = INTERNAL_ERROR
        held.checks = []
        await self.ring(1)
        start = self.now
        while not self.p.ftl.late_rsp and self.now - start < 5000:
            await self.cycles(8)
        self.p.ftl.send_late_data()
        fenced = 0
        while fenced == 0 and self.now - start < 12_000:
            await self.cycles(64)
            fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 1, f"FENCED_COUNT {fenced} with the read timed out, expected 1")
        self.check(held.completed is None, "the timed-out read completed while its host write was held")
        buffer = [(a, a + n) for a, n in held.buffers]
        w_channel.set_pause_generator(ready_pattern(random.Random(self.rng.random()), self.cfg.host_busy))
        await self.wait_done(10_000, [held])
        written = self.watch.write_touching(buffer, start)
        self.info("%d host writes of the timed-out read's data, the last at %s, CQE at %s", len(written),
                  max((c for _, _, c in written), default=None), held.completed)
        self.p.ftl.release_late()
        await self.cycles(1500)
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 0, f"FENCED_COUNT {fenced} after the late response, expected 0")
        events = await self.fw.read_events()
        self.check("be_timeout" in events and not events & {"stale_be_data", "stale_be_rsp"},
                   f"events {sorted(events)}, expected be_timeout and no stale back-end data or response")
        await self.fw.write(R.WD_TIMEOUT, WD_TIMEOUT_RESET)
        await self.rw(1, "r", 1, 608, 8)

    async def abort_partly_bound(self):
        """Abort of a write with one unit bound and three waiting for slots held by the back end."""
        self.info("Abort of a write whose first unit holds the last free slot, 127 slots held by Write Zeroes")

        # Write Zeroes holds a slot until its back-end response without moving host data
        self.p.ftl.hold(True)
        held = [self.issue(2, rw_sqe(OP_WRITE_ZEROES, self.cid(2), 1, (1 << 21) + 8 * index, 8))
                for index in range(127)]
        await self.ring(2)
        start = self.now
        while await self.fw.read(R.SLOTS_IN_USE) < 127 and self.now - start < 20_000:
            await self.cycles(64)
        sqe, lists = self.write_cmd(1, 1, 50000, 32)
        partly = self.issue(1, sqe, lists)
        await self.ring(1)
        seen = await self.wait_data_read(partly)
        slots = await self.fw.read(R.SLOTS_IN_USE)
        self.check(slots == 128, f"{slots} slots in use with one unit of the write bound, expected 128")
        if seen is not None:
            answer = await self.abort(1, partly.cid, "write with one of four units bound")
            self.check(answer is None or answer, "Abort of a write with one unit bound answered NOT_ABORTED 0")
        await self.cycles(500)
        self.check(partly.completed is None, "the write completed while three of its units had no slot")
        self.p.ftl.hold(False)
        await self.wait_done(40_000, held + [partly])
        units = [r for r in self.p.ftl.stream if r.op == BE_WRITE
                 and 50000 <= r.glba - self.namespaces[1].base < 50032]
        self.check(len(units) == 4, f"{len(units)} back-end writes for the four units of the aborted write")
        await self.rw(1, "r", 1, 50000, 32)

    def trace(self):
        return self.env.latency.trace

    def slot_granted_after(self, slot, since):
        """Cycle of the first grant of a slot after its first release past a cycle, or None."""
        release = next((c for c, rel, _, s in self.trace() if rel and s == slot and c > since), None)
        if release is None:
            return None
        return next((c for c, rel, _, s in self.trace() if not rel and s == slot and c > release), None)

    def grants_after(self, since):
        return sum(1 for c, rel, _, _ in self.trace() if not rel and c > since)

    def check_trace(self):
        """A slot is never granted again before its release."""
        held = {}
        wrong = []
        for cycle, release, tag, slot in self.trace():
            if release:
                if held.pop(slot, None) is None:
                    wrong.append((cycle, "release of a free slot", slot))
            elif slot in held:
                wrong.append((cycle, f"grant to tag {tag} while tag {held[slot]} holds it", slot))
            else:
                held[slot] = tag
        self.check(not wrong, f"slot trace: {wrong[:4]}")
        self.info("%d slot grants and releases traced", len(self.trace()))

    async def start_traffic(self):
        """Bring-up, written blocks for the background reads, and the background traffic on SQ 2."""
        self.p.host_mem.read_delay = self.delay_reads
        self.p.host_mem.read_done_hooks.append(lambda a, n, arid, cycle: self.returns.append((a, n, cycle)))
        self.env.latency.start_trace(self.dut, self.dut.clk)
        await self.bring_up(queues=(1, 2, 3), depth=256)
        self.watch = HostWatch(self.p.host_mem)
        prewrites = []
        for lba in range(0, 512, 64):
            sqe, lists = self.write_cmd(2, 1, lba, 64)
            prewrites.append(self.issue(2, sqe, lists))
        await self.ring(2)
        await self.wait_done(30_000, prewrites)
        await self.fw.read_error_log()
        await self.fw.read_events()
        self.stop = []
        self.issued = []
        self.traffic = cocotb.start_soon(self.background(2, self.stop, self.issued))
        await self.cycles(3000)

    async def stop_traffic(self):
        self.stop.append(True)
        await self.traffic
        await self.wait_done(60_000, self.issued)
        self.info("%d background commands completed", len(self.issued))

    async def finish(self):
        slots = await self.fw.read(R.SLOTS_IN_USE)
        self.check(slots == 0, f"{slots} slots in use at the end")
        self.check_trace()
        self.sb.final_check()

    async def body(self):
        await self.start_traffic()
        ns1 = self.namespaces[1]

        self.info("Abort of a write whose host data reads are outstanding")
        window = self.now
        victim = self.victim_write(1, 20000)
        await self.ring(1)
        seen = await self.wait_data_read(victim)
        if seen is not None:
            answer = await self.abort(1, victim.cid, "write with host data reads outstanding")
            self.info("Abort answered NOT_ABORTED %s, %d cycles after the first data read",
                      None if answer is None else int(answer), self.now - seen)
            self.check(answer is None or answer, "Abort of a started write answered NOT_ABORTED 0")
        await self.wait_done(30_000, [victim])

        self.info("SQ deletion with a write's host data reads outstanding")
        deleted = self.victim_write(3, 30000)
        behind = []
        for index in range(6):
            sqe, lists = self.read_cmd(3, 1, 8 * index, 8)
            exp = self.issue(3, sqe, lists)
            exp.alt_status.add(ABORT_SQ_DELETED)
            behind.append(exp)
        await self.ring(3)
        seen = await self.wait_data_read(deleted)
        delete = await self.host.admin(0x00, 3, timeout=40_000)
        self.check(delete is not None and delete.status == SUCCESS, "Delete I/O SQ not completed")
        await self.wait_done(30_000, [deleted] + behind)
        if delete is not None and deleted.completed is not None:
            self.check(deleted.completed < delete.cycle, "the started write of the deleted SQ completed after "
                       "the Delete I/O SQ CQE")
        self.info("deleted SQ: %s", ", ".join(status_name(e.cqe.status) for e in [deleted] + behind
                                              if e.completed is not None))

        self.info("host read error on the first unit of a write whose last two units' data is held back")
        sqe, lists = self.write_cmd(1, 1, 40000, 32)
        failing = self.issue(1, sqe, lists)
        failing.status = DATA_XFER_ERROR
        failing.checks = []
        for k in range(32):
            self.model.unknown.add(ns1.base + 40000 + k)
        base = sqe.prp1
        self.delayed.append((base + 8192, base + 16384))
        self.p.host_mem.read_error = lambda addr, length: overlaps(addr, length, [(base, base + 4096)])
        await self.ring(1)
        await self.wait_done(30_000, [failing])
        self.p.host_mem.read_error = lambda addr, length: False
        landed = max((c for a, n, c in self.returns if overlaps(a, n, [(base, base + 16384)])), default=None)
        if failing.completed is not None:
            self.info("failed write: last host data back at %s, CQE at %d", landed, failing.completed)
            self.check(landed is not None and failing.completed > landed,
                       f"failed write: CQE at {failing.completed} before its held host data returned at {landed}")
        await self.stop_traffic()

        self.info("reading back the victims and the background writes")
        for slba in (20000, 30000):
            await self.rw(1, "r", 1, slba, 32)
        writes = [e for e in self.issued if e.sqe.opcode == 0x01 and e.doorbell is not None
                  and window <= e.doorbell <= (deleted.completed or self.now)]
        self.info("reading back the %d background writes rung while the two victims held their slots", len(writes))
        for first in range(0, len(writes), 64):
            exps = []
            for exp in writes[first:first + 64]:
                sqe, lists = self.read_cmd(1, 1, exp.sqe.slba, 8)
                exps.append(self.issue(1, sqe, lists))
            await self.ring(1)
            await self.wait_done(30_000, exps)
        for exp, label, units in ((victim, "aborted write", 4), (deleted, "write of the deleted SQ", 4),
                                  (failing, "failed write", None)):
            if exp.completed is not None:
                self.check_release_after_data(exp, label, units)
        await self.finish()


# Back-end timeouts that fence a slot, and an Abort of a partly bound write
@pyuvm.test()
class FenceTimeoutTest(SlotFenceTest):
    config = dict(watchdog=300_000, host_busy=10, be_busy=10, be_jitter=300)

    async def body(self):
        await self.start_traffic()
        ns1 = self.namespaces[1]

        self.info("back-end timeout of a read with the host write channel held back")
        await self.fw.write(R.WD_TIMEOUT, 8000)
        await self.fw.read_events()
        self.p.host_mem.w.set_pause_generator(ready_pattern(random.Random(self.rng.random()), 60))
        self.p.ftl.inject("timeout", lambda req: req.op == BE_READ and req.glba == ns1.base + 600)
        await self.rw(1, "w", 1, 600, 8)
        sqe, lists = self.read_cmd(1, 1, 600, 8)
        timed_out = self.issue(1, sqe, lists)
        timed_out.status = INTERNAL_ERROR
        timed_out.checks = []
        await self.ring(1)
        await self.wait_done(20_000, [timed_out])
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 1, f"FENCED_COUNT {fenced} after the timeout, expected 1")
        fenced_slot = next((r.slot for r in self.p.ftl.late_rsp), None)
        await self.cycles(500)
        self.p.ftl.release_late()
        await self.cycles(1500)
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 0, f"FENCED_COUNT {fenced} after the late response, expected 0")
        events = await self.fw.read_events()
        self.check("be_timeout" in events and not events & {"stale_be_data", "stale_be_rsp"},
                   f"events {sorted(events)}, expected be_timeout and no stale back-end data or response")
        buffer = [(a, a + n) for a, n in timed_out.buffers]
        self.check(not self.watch.write_touching(buffer, timed_out.doorbell),
                   "host data written for the read that timed out before its data started")
        self.p.host_mem.w.set_pause_generator(ready_pattern(random.Random(self.rng.random()), self.cfg.host_busy))
        await self.fw.write(R.WD_TIMEOUT, WD_TIMEOUT_RESET)
        # Keep the background traffic going until the freed slot comes round again. The free list
        # hands it out after the other free slots, so allow two turns of the 128 slots
        await self.cycles(2000)
        for _ in range(200):
            if fenced_slot is None or self.slot_granted_after(fenced_slot, timed_out.completed) is not None:
                break
            if self.grants_after(timed_out.completed) > 2 * 128:
                break
            await self.cycles(200)
        await self.stop_traffic()
        if fenced_slot is not None:
            release = next((c for c, rel, _, s in self.trace() if rel and s == fenced_slot
                            and c > timed_out.completed), None)
            again = release is not None and any(not rel and s == fenced_slot and c > release
                                                for c, rel, _, s in self.trace())
            self.check(again, f"fenced slot {fenced_slot} not granted again after the late response "
                       f"(freed at {release})")
        await self.rw(1, "r", 1, 600, 8)

        await self.timeout_with_data_held()
        await self.abort_partly_bound()
        await self.finish()
