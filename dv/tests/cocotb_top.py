"""Top-level cocotb tests"""

import logging
import random
import struct
import warnings

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from env import regmap as R
from env.env import BaseTest
from env.firmware import Namespace
from env.host import SubmissionQueue
from env.latency import percentile
from env.streams import BE_READ, BE_WRITE
from model import (ABORT_SQ_DELETED, CID_CONFLICT, DATA_XFER_ERROR, INTERNAL_ERROR, UNRECOVERED_READ, WRITE_FAULT,
                   DEALLOCATED, DSM_CONFLICT, DSM_READ_ONLY, DSM_SIZE_LIMIT, GUARD_ERROR,
                   INVALID_FIELD, INVALID_NAMESPACE, LBA_OUT_OF_RANGE, OP_COMPARE, OP_FLUSH, OP_READ, OP_VERIFY,
                   OP_WRITE, OP_WRITE_ZEROES, SUCCESS, Sqe, dsm_sqe, make_pi, rw_sqe, status_name)

BITMAP_BASE = 0x1000_0000

warnings.filterwarnings("ignore", category=DeprecationWarning)


def default_namespaces():
    return [
        Namespace(1, nsze=1 << 26, base=0, drb=1),
        Namespace(2, nsze=1 << 20, base=1 << 27, lbads4k=True, drb=2),
        Namespace(3, nsze=1 << 20, base=1 << 28, meta8=True, pi_type=1, drb=1),
        Namespace(4, nsze=1 << 20, base=(1 << 28) + (1 << 22), drb=2, dulbe=True),
        Namespace(5, nsze=1 << 20, base=(1 << 28) + (2 << 22), drb=0),
        Namespace(6, nsze=1 << 20, base=(1 << 28) + (3 << 22), active=False),
        Namespace(7, nsze=1 << 20, base=(1 << 28) + (4 << 22), meta8=True, ext_lba=True, drb=2),
        Namespace(9, nsze=1 << 16, base=(1 << 28) + (5 << 22), lbads4k=True, meta8=True, ext_lba=True, drb=1),
    ]


class NvmeTest(BaseTest):
    """Bring-up and command helpers shared by the tests."""

    def build_phase(self):
        super().build_phase()
        self.namespaces = {ns.nsid: ns for ns in default_namespaces()}
        self.rng = random.Random(self.cfg.seed * 7919 + len(type(self).__name__))
        self.next_cid = {}
        self.pending_ring = {}

    @property
    def host(self):
        return self.p.host

    @property
    def fw(self):
        return self.p.firmware

    @property
    def model(self):
        return self.env.model

    @property
    def sb(self):
        return self.env.scoreboard

    async def bring_up(self, queues=(1,), depth=64, cq_depth=None, mdts=5, reload=False,
                       program_tables=True, vectors=None, parallel=1):
        for name in ("bar_axi", "fw_axil"):
            logging.getLogger(f"cocotb.{self.dut._name}.{name}").setLevel(logging.WARNING)
        # Drop the namespaces that the build has no entry for, so that their NSIDs are invalid
        self.namespaces = {nsid: ns for nsid, ns in self.namespaces.items() if nsid <= self.cfg.namespaces}
        if program_tables:
            await self.fw.configure(list(self.namespaces.values()), BITMAP_BASE, mdts=mdts)
            for ns in self.namespaces.values():
                self.model.add_namespace(ns)
            self.model.mdts = mdts
        self.fw.reload_before_ready = reload
        if self.fw._task is None:
            self.fw.start()
        bad = [qid for qid in queues if not 0 < qid < self.cfg.queues]
        assert not bad, f"queues {bad} outside the build's I/O queues 1 to {self.cfg.queues - 1}"
        await self.host.program_msix(min(self.cfg.vectors, vectors or (max(queues, default=0) + 2)))
        waited = await self.host.enable()
        assert waited is not None, "CSTS.RDY never set after CC.EN (firmware sets it through FW_CTRL)"
        self.info("controller ready %d cycles after CC.EN", waited)
        # Create up to parallel queue pairs at once, each CQ before its SQ
        async def create(qid):
            cqe = await self.host.create_io_queue_pair(qid, depth, cq_depth)
            assert cqe is not None, f"no admin completion for the creation of queue pair {qid}"
            assert cqe.status == SUCCESS, f"queue {qid} creation failed with {status_name(cqe.status)}"

        queues = list(queues)
        for first in range(0, len(queues), parallel):
            tasks = [cocotb.start_soon(create(qid)) for qid in queues[first:first + parallel]]
            for task in tasks:
                await task
        self.info("%d I/O queue pairs created", len(queues))

    def has_namespace(self, nsid, step):
        """Whether the build has the namespace, logging the step left out when it has not."""
        if nsid <= self.cfg.namespaces:
            return True
        self.info("left out at %d namespaces: %s (NSID %d)", self.cfg.namespaces, step, nsid)
        return False

    def cid(self, sqid):
        value = self.next_cid.get(sqid, 0)
        self.next_cid[sqid] = (value + 1) & 0xFFFF
        return value

    def issue(self, sqid, sqe, list_pages=()):
        exp = self.model.submit(sqid, sqe, self.host, self.now)
        exp.sqe_addr = self.host.submit(sqid, sqe.pack())
        exp.list_pages = list(list_pages)
        self.sb.expect(exp)
        self.pending_ring.setdefault(sqid, []).append(exp)
        return exp

    async def ring(self, sqid):
        exps = self.pending_ring.pop(sqid, [])
        cycle = await self.host.ring(sqid)
        for exp in exps:
            exp.doorbell = cycle
        return cycle

    async def wait_done(self, timeout=100_000, exps=None):
        start = self.now
        while self.now - start < timeout:
            waiting = exps if exps is not None else self.sb.outstanding()
            if all(e.completed is not None for e in waiting):
                return True
            await self.cycles(32)
        left = [e for e in (exps if exps is not None else self.sb.outstanding()) if e.completed is None]
        self.check(False, f"{len(left)} command(s) without CQE after {timeout} cycles, first {left[:3]}")
        return False

    async def run_commands(self, sqid, sqes, timeout=100_000):
        exps = [self.issue(sqid, sqe) for sqe in sqes]
        await self.ring(sqid)
        await self.wait_done(timeout, exps)
        return exps

    # Data helpers
    def pattern(self, length):
        return bytes(self.rng.getrandbits(8) for _ in range(length))

    def write_cmd(self, sqid, nsid, slba, nblocks, offset=0, chain_at=None, data=None, **kwargs):
        ns = self.namespaces[nsid]
        stride = ns.block_bytes + (8 if ns.meta8 and ns.ext_lba else 0)
        length = nblocks * stride
        buf, _, prp2, lists = self.host.build_prp(length, offset, chain_at)
        self.host.fill(buf, data if data is not None else self.pattern(length))
        mptr = 0
        if ns.meta8 and not ns.ext_lba:
            mptr = self.host.alloc(8 * nblocks)
            self.host.fill(mptr, kwargs.pop("meta", None) or self.pattern(8 * nblocks))
        sqe = rw_sqe(OP_WRITE, self.cid(sqid), nsid, slba, nblocks, buf, prp2, mptr, **kwargs)
        return sqe, lists

    def read_cmd(self, sqid, nsid, slba, nblocks, offset=0, chain_at=None, opcode=OP_READ, **kwargs):
        ns = self.namespaces[nsid]
        stride = ns.block_bytes + (8 if ns.meta8 and ns.ext_lba else 0)
        length = nblocks * stride
        buf, _, prp2, lists = self.host.build_prp(length, offset, chain_at)
        self.host.fill(buf, b"\x5a" * length)
        mptr = 0
        if ns.meta8 and not ns.ext_lba:
            mptr = self.host.alloc(8 * nblocks)
            self.host.fill(mptr, b"\x5a" * 8 * nblocks)
        sqe = rw_sqe(opcode, self.cid(sqid), nsid, slba, nblocks, buf, prp2, mptr, **kwargs)
        return sqe, lists

    def dsm_cmd(self, sqid, nsid, ranges, ad=True, idr=False, idw=False):
        raw = b"".join(struct.pack("<IIQ", cattr, length, slba) for cattr, length, slba in ranges)
        buf, _, prp2, _ = self.host.build_prp(len(raw), 0)
        self.host.fill(buf, raw)
        return dsm_sqe(self.cid(sqid), nsid, len(ranges), buf, prp2, ad, idr, idw)

    async def rw(self, sqid, kind, *args, **kwargs):
        sqe, lists = (self.write_cmd if kind == "w" else self.read_cmd)(sqid, *args, **kwargs)
        exp = self.issue(sqid, sqe, lists)
        await self.ring(sqid)
        await self.wait_done(60_000, [exp])
        return exp

    def preformat(self, nsid, lbas, data_for):
        """Place written blocks as firmware leaves them at format time: FTL data and DRAM bitmap."""
        ns = self.namespaces[nsid]
        dram = self.p.dram.mem
        offsets = {0: 0x0400_0000, 1: 0x0100_0000, 2: 0x0010_0000, 3: 0}
        for lba in lbas:
            glba = ns.base + lba
            data = data_for(lba)
            self.p.ftl.preload(glba, data)
            self.model.write_block(ns, lba, data, bytes(8))
            for level in range(4):
                index = glba >> (8 * level)
                addr = BITMAP_BASE + offsets[level] + 32 * (index >> 8) + (index & 0xFF) // 8
                dram.write(addr, bytes([dram.read(addr, 1)[0] | 1 << (index & 7)]))

    def msix_after(self, vector, cycle):
        return [m for m in self.host.msix if m[0] == vector and m[2] >= cycle]


# Enable
@pyuvm.test()
class EnableTest(NvmeTest):
    async def body(self):
        fw_id = await self.fw.read(R.FW_ID)
        self.check(fw_id == R.FW_ID_VALUE, f"FW_ID {fw_id:#x}, expected {R.FW_ID_VALUE:#x}")
        cap = await self.host.read64(R.CAP)
        self.info("CAP %#018x", cap)
        self.check(cap & 0xFFFF == 0xFFFF, "CAP.MQES is not 65,535")
        self.check(cap >> 16 & 1 == 1, "CAP.CQR is clear")
        self.check(cap >> 37 & 1 == 1, "CAP.CSS NVM bit is clear")
        self.check((cap >> 48) & 0xF == 0 and (cap >> 52) & 0xF == 0, "CAP.MPSMIN/MPSMAX not 0")
        self.check(bool(cap >> 17 & 1) == self.cfg.wrr_en, "CAP.AMS weighted round robin bit wrong")
        vs = await self.host.read32(R.VS)
        self.check(vs == 0x00020000, f"VS {vs:#x}")
        csts = await self.host.read32(R.CSTS)
        self.check(csts & 1 == 0, "CSTS.RDY set before CC.EN")

        self.info("enabling the controller")
        await self.bring_up(queues=(1,), depth=16)
        await self.cycles(200)
        admin = self.host.cqs[0].entries
        self.check(len(admin) == 2, f"{len(admin)} admin CQEs, expected 2")
        for cqe in admin:
            self.check(cqe.sqid == 0 and cqe.status == SUCCESS, f"admin CQE {cqe.cid}: SQ {cqe.sqid} "
                       f"status {status_name(cqe.status)}")
            after = self.msix_after(0, cqe.cycle)
            self.check(bool(after), f"no MSI-X message on vector 0 after admin CQE {cqe.cid}")
            if after:
                self.check(after[0][1] == 0xC0DE0000, f"vector 0 message data {after[0][1]:#x}")
        ops = [a["opcode"] for a in self.fw.admin_log]
        self.check(ops == [0x05, 0x01], f"firmware saw admin opcodes {ops}, expected Create CQ then SQ")

        self.info("flush through the new I/O queue pair")
        exp = self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1))
        await self.ring(1)
        await self.wait_done(20_000, [exp])
        await self.cycles(200)
        if exp.completed is not None:
            self.check(bool(self.msix_after(1, exp.completed)), "no MSI-X message on vector 1 after the flush CQE")
        flushes = [r for r in self.p.ftl.stream if r.op == 2]
        self.check(len(flushes) == 1, f"{len(flushes)} back-end flush requests, expected 1")

        self.info("flush of every namespace (NSID FFFFFFFFh)")
        await self.run_commands(1, [Sqe(OP_FLUSH, self.cid(1), nsid=0xFFFFFFFF)])
        self.sb.final_check()


# Error completions
@pyuvm.test()
class ErrorCompletionTest(NvmeTest):
    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        await self.fw.read_error_log()
        ns1 = self.namespaces[1]
        cases = []
        cases.append(("invalid opcode", Sqe(0x7F, self.cid(1), nsid=1)))
        cases.append(("NSID 0", rw_sqe(OP_READ, self.cid(1), 0, 0, 1, self.host.alloc(512))))
        cases.append(("NSID 33", rw_sqe(OP_READ, self.cid(1), 33, 0, 1, self.host.alloc(512))))
        cases.append(("inactive namespace", rw_sqe(OP_READ, self.cid(1), 6, 0, 1, self.host.alloc(512))))
        cases.append(("LBA out of range", rw_sqe(OP_READ, self.cid(1), 1, ns1.nsze - 1, 2, self.host.alloc(1024))))
        cases.append(("write out of range", rw_sqe(OP_WRITE, self.cid(1), 1, ns1.nsze, 1, self.host.alloc(512))))
        sqe, _ = self.read_cmd(1, 1, 0, 257)
        cases.append(("MDTS exceeded", sqe))
        cases.append(("FUSE set", Sqe(OP_FLUSH, self.cid(1), nsid=1, fuse=1)))
        cases.append(("PRP1 not dword aligned", rw_sqe(OP_READ, self.cid(1), 1, 0, 1, self.host.alloc(512) + 2)))
        cases.append(("PSDT 11b", Sqe(OP_READ, self.cid(1), nsid=1, psdt=3)))
        exps = []
        for name, sqe in cases:
            exp = self.issue(1, sqe)
            self.info("%-24s expects %s", name, status_name(exp.status))
            exps.append(exp)
        await self.ring(1)
        await self.wait_done(30_000, exps)

        self.info("CID conflict: a read in flight and a second command with its CID")
        sqe, _ = self.read_cmd(1, 1, 100, 8)
        first = self.issue(1, sqe)
        clash = self.issue(1, Sqe(OP_FLUSH, sqe.cid, nsid=1))
        self.check(clash.status == CID_CONFLICT, "model does not predict a CID conflict")
        await self.ring(1)
        await self.wait_done(30_000, [first, clash])
        if first.completed and clash.completed:
            self.check(clash.completed < first.completed, "the conflicting command completed after the original")

        self.info("media errors and a back-end timeout")
        await self.fw.write(R.WD_TIMEOUT, 4000)
        ns1 = self.namespaces[1]
        self.p.ftl.inject("media", lambda req: req.op == BE_READ)
        await self.rw(1, "w", 1, 700, 8)
        sqe, _ = self.read_cmd(1, 1, 700, 8)
        bad_read = self.issue(1, sqe)
        bad_read.status = UNRECOVERED_READ
        await self.ring(1)
        self.p.ftl.inject("media", lambda req: req.op == BE_WRITE)
        sqe, _ = self.write_cmd(1, 1, 708, 8)
        bad_write = self.issue(1, sqe)
        bad_write.status = WRITE_FAULT
        for k in range(8):
            self.model.unknown.add(ns1.base + 708 + k)
        await self.ring(1)
        await self.wait_done(30_000, [bad_read, bad_write])
        await self.fw.read_events()
        self.p.ftl.inject("timeout", lambda req: req.op == BE_READ)
        sqe, _ = self.read_cmd(1, 1, 700, 8)
        timed_out = self.issue(1, sqe)
        timed_out.status = INTERNAL_ERROR
        await self.ring(1)
        await self.wait_done(30_000, [timed_out])
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 1, f"FENCED_COUNT {fenced} after a back-end timeout, expected 1")
        self.p.ftl.release_late()
        await self.cycles(500)
        fenced = await self.fw.read(R.FENCED_COUNT)
        self.check(fenced == 0, f"FENCED_COUNT {fenced} after the late response, expected 0")
        events = await self.fw.read_events()
        self.check("be_timeout" in events, f"back-end timeout not reported (events {sorted(events)})")
        await self.rw(1, "r", 1, 700, 8)
        exps += [bad_read, bad_write, timed_out]

        errored = [e for e in exps + [clash] if e.status != SUCCESS]
        records = await self.fw.read_error_log()
        self.info("%d error log records read, %d error completions", len(records), len(errored))
        want = sorted((e.sqid, e.cid, e.status[0], e.status[1]) for e in errored)
        seen = sorted((r["sqid"], r["cid"], r["sct"], r["sc"]) for r in records)
        if len(want) > 16:
            want = want[-16:]
        self.check(seen == want, f"error log records {seen} differ from error completions {want}")
        self.sb.final_check()


# Doorbells
@pyuvm.test()
class DoorbellTest(NvmeTest):
    config = dict(watchdog=200_000)

    async def body(self):
        self.info("doorbell while the controller is disabled")
        await self.host.ring_raw(1, 1)
        await self.bring_up(queues=(1, 2), depth=4)
        events = await self.fw.read_events()
        self.check("inv_sq_db" not in events, "a doorbell with RDY clear raised an invalid-doorbell event")

        self.info("small queue: depth 4, three rounds")
        for round_ in range(4):
            exps = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(3)]
            await self.ring(1)
            await self.wait_done(20_000, exps)
        heads = [cqe.sqhd for cqe in self.host.cqs[1].entries]
        self.check(all(h < 4 for h in heads), f"SQ head values beyond the queue: {heads}")

        self.info("invalid doorbells")
        await self.host.ring_raw(200, 1)
        await self.host.ring_raw(50, 1)
        await self.host.ring_raw(1, 9)
        await self.host.ring_raw(60, 1, cq=True)
        await self.host.ring_raw(2, 7, cq=True)
        await self.cycles(200)
        events = await self.fw.read_events()
        self.info("events after invalid doorbells: %s", sorted(events))
        self.check("inv_sq_db" in events, "invalid SQ doorbell raised no event")
        self.check("inv_cq_db" in events, "invalid CQ doorbell raised no event")
        self.check(not self.sb.unexpected, "an invalid doorbell produced a CQE")

        self.sb.final_check()


@pyuvm.test()
class DeepQueueTest(NvmeTest):
    config = dict(watchdog=2_500_000)

    async def body(self):
        await self.bring_up(queues=(), depth=4)
        await self.fw.write(R.COAL, 0xFF)
        self.info("65,536-entry queue, wrapped with invalid-opcode commands")
        cqe = await self.host.create_io_queue_pair(3, 65536, 65536)
        self.check(cqe is not None and cqe.status == SUCCESS, "65,536-entry queue pair not created")
        if cqe is None:
            return
        total = 65536 + 300
        batch = 2048
        issued = 0
        previous = []

        # Ring each batch before waiting for the one before it, so the fetch never idles on a doorbell
        while issued < total:
            n = min(batch, total - issued)
            exps = [self.issue(3, Sqe(0x7E, self.cid(3), nsid=1)) for _ in range(n)]
            await self.ring(3)
            ok = await self.wait_done(200_000, previous)
            issued += n
            previous = exps
            if not ok:
                break
            if issued % 8192 < batch:
                self.info("%d of %d SQEs issued", issued, total)
        if ok:
            await self.wait_done(200_000, previous)
        wraps = [c for c in self.host.cqs[3].entries if c.phase == 0]
        self.check(len(wraps) >= 300, f"only {len(wraps)} CQEs after the CQ wrapped")
        self.sb.final_check()


# Reads and writes
@pyuvm.test()
class ReadWriteTest(NvmeTest):
    config = dict(watchdog=600_000)

    async def measure(self, exp, label, target):
        ns = self.namespaces.get(exp.sqe.nsid)
        total, external, inside = self.env.latency.command_latency(exp, ns)
        self.info("%s: total %d cycles, host and back-end waits %d, in-controller %d (target %d)",
                  label, total, external, inside, target)
        return inside

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)

        self.info("idle 4 KiB write, cold bitmap cache")
        w = await self.rw(1, "w", 1, 0x1000, 8)
        write_lat = await self.measure(w, "idle 4 KiB write", 200) if w.completed else None

        self.info("evicting the bitmap cache with 300 scattered writes")
        exps = []
        for index in range(300):
            sqe, lists = self.write_cmd(1, 1, (index + 1) * 65536 + 8, 1)
            exps.append(self.issue(1, sqe, lists))
            if len(exps) % 32 == 0:
                await self.ring(1)
                await self.wait_done(60_000, exps[-32:])
        await self.ring(1)
        await self.wait_done(60_000, exps)

        self.info("idle 4 KiB read of the first write")
        r = await self.rw(1, "r", 1, 0x1000, 8)
        read_lat = await self.measure(r, "idle 4 KiB read", 150) if r.completed else None
        self.check(write_lat is not None and write_lat <= 200, f"idle write in-controller latency {write_lat} over 200")
        self.check(read_lat is not None and read_lat <= 150, f"idle read in-controller latency {read_lat} over 150")

        self.info("two-page transfers with PRP2, then an odd PRP1 offset that needs a list")
        await self.rw(1, "w", 1, 0x2000, 12, offset=0x800)
        await self.rw(1, "r", 1, 0x2000, 12, offset=0x804)
        await self.rw(1, "w", 1, 0x2100, 16, offset=0x204)
        await self.rw(1, "r", 1, 0x2100, 16, offset=0x10)

        self.info("64 KiB write through a PRP list that chains across a page, PRP1 offset 0x3C8")
        await self.rw(1, "w", 1, 0x3000, 128, offset=0x3C8, chain_at=5)
        await self.rw(1, "r", 1, 0x3000, 128, offset=0x40, chain_at=3)
        await self.rw(1, "r", 1, 0x3004, 37, offset=0x1F4, chain_at=2)

        self.info("4 KiB-block namespace, 16 blocks")
        await self.rw(1, "w", 2, 40, 16, offset=0x800, chain_at=4)
        await self.rw(1, "r", 2, 40, 16)

        if self.has_namespace(7, "extended-LBA namespace with metadata"):
            self.info("extended-LBA namespace with metadata, PRP list")
            await self.rw(1, "w", 7, 10, 12, offset=0x108, chain_at=2)
            await self.rw(1, "r", 7, 8, 16, offset=0x20)

        if self.has_namespace(9, "extended 4 KiB + 8 blocks"):
            self.info("extended 4 KiB + 8 blocks: a page boundary inside a slot word")
            await self.rw(1, "w", 9, 3, 2, offset=0x20)
            await self.rw(1, "w", 9, 5, 3, offset=0x1F4, chain_at=1)
            await self.rw(1, "r", 9, 2, 6, offset=0x48)

        self.info("Write Zeroes, Compare and Verify")
        await self.run_commands(1, [rw_sqe(OP_WRITE_ZEROES, self.cid(1), 1, 0x1000, 4)])
        await self.rw(1, "r", 1, 0x1000, 8)
        sqe, _ = self.read_cmd(1, 1, 0x3000, 8, opcode=OP_COMPARE)
        stored = b"".join(self.model.block(self.namespaces[1], 0x3000 + k)[0] for k in range(8))
        self.host.fill(sqe.prp1, stored)
        await self.run_commands(1, [sqe])
        sqe, _ = self.read_cmd(1, 1, 0x3000, 8, opcode=OP_COMPARE)
        await self.run_commands(1, [sqe])
        await self.run_commands(1, [rw_sqe(OP_VERIFY, self.cid(1), 1, 0x3000, 64)])

        if self.cfg.sgl_en:
            self.info("SGL data blocks of odd lengths and a bit bucket")
            lengths = [(1000, False), (72, False), (2024, False), (1000, False)]
            dptr1, dptr2, buffers = self.host.build_sgl(lengths)
            for addr, length, _ in buffers:
                self.host.fill(addr, self.pattern(length))
            sqe = rw_sqe(OP_WRITE, self.cid(1), 1, 0x5000, 8, dptr1, dptr2, psdt=1)
            await self.run_commands(1, [sqe])
            dptr1, dptr2, buffers = self.host.build_sgl([(700, False), (1300, True), (2096, False)])
            sqe = rw_sqe(OP_READ, self.cid(1), 1, 0x5000, 8, dptr1, dptr2, psdt=1)
            await self.run_commands(1, [sqe])
        self.sb.final_check()


# Protection information
@pyuvm.test()
class PiTest(NvmeTest):
    config = dict(host_busy=15, be_busy=15, dram_busy=15)

    async def body(self):
        await self.bring_up(queues=(1,), depth=32)
        ns = self.namespaces[3]
        self.info("write with PRACT (insert), read back with checks and metadata")
        await self.rw(1, "w", 3, 64, 8, pract=True, eilbrt=64, apptag=0x1234, prchk=0)
        await self.rw(1, "r", 3, 64, 8, prchk=7, eilbrt=64, apptag=0x1234)
        self.info("read with PRACT strips the metadata")
        await self.rw(1, "r", 3, 64, 8, pract=True, prchk=7, eilbrt=64, apptag=0x1234)
        self.info("write with host PI checked, then a bad guard")
        data = self.pattern(512 * 4)
        meta = b"".join(make_pi(data[k * 512:(k + 1) * 512], 0x55, 200 + k) for k in range(4))
        await self.rw(1, "w", 3, 200, 4, data=data, meta=meta, prchk=7, eilbrt=200, apptag=0x55)
        bad = bytearray(b"".join(make_pi(data[k * 512:(k + 1) * 512], 0x55, 300 + k) for k in range(4)))
        bad[8] ^= 0xFF
        exp = await self.rw(1, "w", 3, 300, 4, data=data, meta=bytes(bad), prchk=7, eilbrt=300, apptag=0x55)
        self.check(exp.status == GUARD_ERROR, "model does not predict a guard error")
        self.info("deallocated blocks skip the checks")
        await self.rw(1, "r", 3, 5000, 8, prchk=7, eilbrt=5000)
        self.sb.final_check()


# CQ full and MSI-X masking
@pyuvm.test()
class CqFullMsixTest(NvmeTest):
    config = dict(host_busy=15, be_busy=15, dram_busy=15)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=64, cq_depth=4)
        cq1 = self.host.cqs[1]
        cq1.hold_head = True
        self.info("CQ 1 (4 entries) held full while SQ 1 doorbells race")
        exps = []
        for index in range(16):
            exps.append(self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)))
            await self.ring(1)
        other = []
        for index in range(6):
            sqe, lists = self.read_cmd(2, 1, 8 * index, 8)
            other.append(self.issue(2, sqe, lists))
            await self.ring(2)
            await self.wait_done(20_000, other[-1:])
        self.info("queue pair 2 kept completing: %d of 6", sum(e.completed is not None for e in other))
        self.info("admin queue while CQ 1 is full")
        cqe = await self.host.create_io_queue_pair(3, 16)
        self.check(cqe is not None and cqe.status == SUCCESS, "admin commands stalled while CQ 1 was full")
        await self.cycles(3000)
        posted = sum(1 for c in range(4) if (self.host.read(cq1.base + 16 * c, 16)[14] & 1))
        self.check(posted <= 3, f"{posted} CQEs written into a 4-entry CQ without a head update")
        self.info("releasing CQ 1 head")
        await self.host.release_cq(1)
        await self.wait_done(40_000, exps)
        order = [c.cid for c in cq1.entries]
        self.check(order == sorted(order), f"parked completions left out of order: {order}")

        self.info("masked vector 2: pending bit, then message on unmask")
        await self.host.set_vector_mask(2, True)
        before = len(self.msix_after(2, 0))
        exp = (await self.run_commands(2, [Sqe(OP_FLUSH, self.cid(2), nsid=1)]))[0]
        await self.cycles(200)
        self.check(len(self.msix_after(2, 0)) == before, "message sent on a masked vector")
        pba = await self.host.read64(R.MSIX_PBA)
        self.check(pba >> 2 & 1 == 1, f"PBA bit 2 not set (PBA {pba:#x})")
        unmask = self.now
        await self.host.set_vector_mask(2, False)
        await self.cycles(200)
        self.check(bool(self.msix_after(2, unmask)), "no message after unmasking vector 2")
        pba = await self.host.read64(R.MSIX_PBA)
        self.check(pba >> 2 & 1 == 0, "PBA bit 2 still set after the message")

        self.info("function mask")
        self.dut.func_mask.value = 1
        start = self.now
        await self.run_commands(1, [Sqe(OP_FLUSH, self.cid(1), nsid=1)])
        await self.cycles(200)
        self.check(not self.msix_after(1, start), "message sent under the function mask")
        cleared = self.now
        self.dut.func_mask.value = 0
        await self.cycles(200)
        self.check(bool(self.msix_after(1, cleared)), "no message after the function mask cleared")
        self.sb.final_check()


# Arbitration
@pyuvm.test()
class ArbitrationTest(NvmeTest):
    async def race(self, count=96):
        """Ring low-priority SQ 1, then urgent SQ 2: SQ 1 CQEs ahead of the last SQ 2 CQE."""
        low = [self.issue(1, Sqe(0x7E, self.cid(1), nsid=1)) for _ in range(count)]
        urgent = [self.issue(2, Sqe(0x7E, self.cid(2), nsid=1)) for _ in range(count)]
        await self.ring(1)
        await self.ring(2)
        await self.wait_done(40_000, low + urgent)
        if not all(e.completed for e in low + urgent):
            return None
        last_urgent = max(e.completed for e in urgent)
        return sum(1 for e in low if e.completed < last_urgent)

    async def body(self):
        await self.bring_up(queues=(), depth=4)
        for qid, prio in ((1, 3), (2, 0)):
            cqe = await self.host.create_io_queue_pair(qid, 256, prio=prio)
            self.check(cqe is not None and cqe.status == SUCCESS, f"queue pair {qid} not created")
        await self.fw.write(R.ARB, 3)
        self.info("round robin: low and urgent queues take turns")
        ahead = await self.race()
        self.info("round robin: %s SQ 1 commands completed before the last SQ 2 command", ahead)
        self.check(ahead is not None and ahead >= 64, f"round robin served SQ 1 only {ahead} times ahead of SQ 2")
        if self.cfg.wrr_en:
            await self.fw.write(R.ARB, 0x80 | 3)
            self.info("weighted round robin: the urgent queue goes first")
            ahead = await self.race()
            self.info("weighted round robin: %s SQ 1 commands completed before the last SQ 2 command", ahead)
            self.check(ahead is not None and ahead <= 40, f"urgent SQ 2 waited for {ahead} low-priority commands")
        self.sb.final_check()


# Interrupt coalescing
@pyuvm.test()
class CoalesceTest(NvmeTest):
    config = dict(watchdog=300_000)

    def messages(self, vector, since):
        return [m[2] for m in self.host.msix if m[0] == vector and m[2] >= since]

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=64)
        self.info("count aggregation: THR 3, eight CQEs on vector 1")
        await self.fw.write(R.COAL, 3)
        await self.fw.write(R.COAL_DISABLE, 1 << 2)
        start = self.now
        exps = []
        for _ in range(8):
            exps += await self.run_commands(1, [Sqe(OP_FLUSH, self.cid(1), nsid=1)])
        await self.cycles(300)
        got = self.messages(1, start)
        self.info("vector 1: %d messages for 8 CQEs", len(got))
        self.check(len(got) == 2, f"{len(got)} messages on vector 1 for 8 CQEs with THR 3, expected 2")
        if len(got) == 2 and all(e.completed for e in exps):
            self.check(got[0] >= exps[3].completed and got[1] >= exps[7].completed,
                       "a coalesced message left before the CQE that fired it")

        self.info("coalescing disabled for vector 2, and vector 0 never coalesced")
        start = self.now
        for _ in range(3):
            await self.run_commands(2, [Sqe(OP_FLUSH, self.cid(2), nsid=1)])
        cqe = await self.host.create_io_queue_pair(3, 16)
        await self.cycles(300)
        self.check(len(self.messages(2, start)) == 3, "vector 2 with DIS set did not send one message per CQE")
        self.check(len(self.messages(0, start)) >= 2, "admin CQEs on vector 0 were coalesced")

        self.info("time aggregation: TIME 1 (57,500 cycles), THR 255")
        await self.fw.write(R.COAL, 255 | 1 << 8)
        start = self.now
        exp = (await self.run_commands(1, [Sqe(OP_FLUSH, self.cid(1), nsid=1)]))[0]
        while self.now - start < 70_000 and not self.messages(1, start):
            await self.cycles(500)
        got = self.messages(1, start)
        self.check(bool(got), "no message within 70,000 cycles under time aggregation")
        if got and exp.completed:
            delay = got[0] - exp.completed
            self.info("time-aggregated message %d cycles after its CQE", delay)
            self.check(57_500 - 14_375 <= delay <= 57_500 + 130,
                       f"time-aggregated message {delay} cycles after its CQE")
        self.sb.final_check()


# Host AXI errors
@pyuvm.test()
class HostErrorTest(NvmeTest):
    async def body(self):
        await self.bring_up(queues=(1, 2), depth=32)
        mem = self.p.host_mem

        self.info("read error on a write's data: Data Transfer Error")
        sqe, lists = self.write_cmd(1, 1, 96, 8)
        bad = (sqe.prp1, sqe.prp1 + 4096)
        mem.read_error = lambda addr, length: addr < bad[1] and bad[0] < addr + length
        exp = self.issue(1, sqe, lists)
        exp.status = DATA_XFER_ERROR
        for k in range(8):
            self.model.unknown.add(self.namespaces[1].base + 96 + k)
        await self.ring(1)
        await self.wait_done(20_000, [exp])
        mem.read_error = lambda addr, length: False
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 1 & 1 == 0, "CSTS.CFS set by an error on a command's data read")

        await self.fw.read_error_log()

        self.info("SLVERR on a CQE write: CSTS.CFS and an error log record")
        cq = self.host.cqs[2]
        mem.write_error = lambda addr, length: cq.base <= addr < cq.base + 16 * cq.depth
        exp = self.issue(2, Sqe(OP_FLUSH, self.cid(2), nsid=1))
        await self.ring(2)
        await self.cycles(5000)
        mem.write_error = lambda addr, length: False
        self.sb.drop_outstanding()
        csts = await self.host.read32(R.CSTS)
        self.check(csts >> 1 & 1 == 1, "CSTS.CFS not set after SLVERR on a CQE write")
        events = await self.fw.read_events()
        self.check("host_wr_err" in events, f"posted-write error not reported (events {sorted(events)})")
        records = await self.fw.read_error_log()
        seen = [(r["kind"], r["sqid"], r["cid"], r["index"], r["sct"], r["sc"], r["ns"], r["lba"])
                for r in records]
        self.info("%d error log records after the CQE write error", len(seen))
        want = (R.WRITE_KIND_CQE, 2, exp.cid, 2, 0, 0x04, 0, 0)
        self.check(seen and all(r == want for r in seen),
                   f"posted-write error records {seen}, expected {want}: the CQE's SQID and CID, "
                   "CQ 2, Data Transfer Error")
        self.sb.final_check()


# Dataset Management
@pyuvm.test()
class DsmTest(NvmeTest):
    config = dict(watchdog=600_000)

    async def dsm(self, nsid, ranges, expect=None, **kwargs):
        exps = await self.run_commands(1, [self.dsm_cmd(1, nsid, ranges, **kwargs)])
        if expect is not None:
            self.check(exps[0].status == expect,
                       f"model predicts {status_name(exps[0].status)} where {status_name(expect)} was worked out")
        return exps[0]

    async def example(self, variants, dmrl=0, dmrsl=0, dmsl=0, ranges=(), expect=SUCCESS):
        """Worked example: write the ranges, deallocate, read every block back."""
        await self.fw.program_dsm(dmrl, dmrsl, dmsl, variants)
        self.model.set_dsm(dmrl, dmrsl, dmsl, variants)
        for _, length, slba in ranges:
            for lba in range(slba, slba + length, 64):
                await self.rw(1, "w", 1, lba, min(64, slba + length - lba))
        hints_before = len(self.p.ftl.hints)
        exp = await self.dsm(1, list(ranges), expect)
        for _, length, slba in ranges:
            for lba in range(slba, slba + length, 64):
                await self.rw(1, "r", 1, lba, min(64, slba + length - lba))
        hints = self.p.ftl.hints[hints_before:]
        got = [(h["slba"], h["nlb"]) for h in hints]
        want = [(h["slba"], h["nlb"]) for h in exp.hints]
        self.check(got == want, f"hint records {got}, expected {want}")
        return exp

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        self.info("deallocate then read, per DRB")
        for nsid in (1, 2, 5):
            await self.rw(1, "w", nsid, 16, 8)
            await self.dsm(nsid, [(0, 8, 16)])
            await self.rw(1, "r", nsid, 16, 8)
            await self.rw(1, "r", nsid, 16, 8)

        for variants in (True, False):
            self.info("worked example DMRL 5, support-variants %d", variants)
            ranges = [(0, 4, 1000 + 16 * i) for i in range(7)]
            await self.example(variants, dmrl=5, dmrsl=0xFFFFFFFF, dmsl=1 << 40, ranges=ranges,
                               expect=SUCCESS if variants else DSM_SIZE_LIMIT)
            self.info("worked example DMRSL 100 on 150 blocks at LBA 200, support-variants %d", variants)
            await self.example(variants, dmrl=255, dmrsl=100, dmsl=1 << 40, ranges=[(0, 150, 200)],
                               expect=SUCCESS if variants else DSM_SIZE_LIMIT)
            self.info("worked example DMSL 200 over 120 and 100, support-variants %d", variants)
            await self.example(variants, dmrl=255, dmrsl=0xFFFFFFFF, dmsl=200,
                               ranges=[(0, 120, 2000), (0, 100, 3000)],
                               expect=SUCCESS if variants else DSM_SIZE_LIMIT)
        self.info("DMRSL 100 with DMSL 200 over two ranges of 150: earlier ranges count clipped")
        exp = await self.example(True, dmrl=255, dmrsl=100, dmsl=200, ranges=[(0, 150, 5000), (0, 150, 5200)])
        self.check([h["nlb"] for h in exp.hints] == [100, 100], f"model hint lengths {exp.hints}")
        await self.fw.program_dsm()
        self.model.set_dsm()

        self.info("80h rule, 82h read-only range with and without AD, 83h")
        rules = [(0x0F, 0x05)]
        ro = [(4000, 4100)]
        await self.fw.program_dsm(rules=rules, ro_ranges=ro)
        self.model.set_dsm(rules=rules, ro_ranges=ro)
        await self.rw(1, "w", 1, 4000, 8)
        await self.dsm(1, [(0x00, 8, 4400), (0x35, 8, 4500)], expect=DSM_CONFLICT)
        await self.dsm(1, [(0x00, 8, 4400), (0x00, 8, 4004)], expect=DSM_READ_ONLY)
        await self.dsm(1, [(0x00, 8, 4004)], expect=SUCCESS, ad=False, idr=True)
        await self.rw(1, "r", 1, 4000, 8)
        await self.fw.program_dsm()
        self.model.set_dsm()
        await self.dsm(1, [(0, 8, self.namespaces[1].nsze - 4)], expect=LBA_OUT_OF_RANGE)

        self.info("DULBE: 87h on Read, Verify and Compare, and a read straddling a pending range")
        await self.rw(1, "w", 4, 0, 64)
        exp = await self.rw(1, "r", 4, 100, 8)
        self.check(exp.status == DEALLOCATED, "model does not predict 87h for an unwritten DULBE read")
        await self.dsm(4, [(0, 16, 24)])
        await self.rw(1, "r", 4, 16, 16)
        await self.run_commands(1, [rw_sqe(OP_VERIFY, self.cid(1), 4, 20, 8)])
        sqe, _ = self.read_cmd(1, 4, 20, 8, opcode=OP_COMPARE)
        await self.run_commands(1, [sqe])
        await self.rw(1, "r", 4, 0, 8)

        self.info("256-range deallocate at maximum lengths, table empty")
        ranges = [(0, 0xFFFF_FFFF, i << 26) for i in range(256)]
        big = Namespace(8, nsze=1 << 35, base=1 << 35, drb=1)
        self.namespaces[8] = big
        await self.fw.program_namespace(big)
        self.model.add_namespace(big)
        await self.cycles(2000)
        exp = await self.dsm(8, ranges)
        if exp.completed is not None:
            reads = [s for s, e, a, b in self.env.latency.host_reads if exp.doorbell <= s <= exp.completed
                     and any(a < x + n and x < b for x, n in exp.buffers)]
            list_done = max((e for s, e, a, b in self.env.latency.host_reads
                             if any(a < x + n and x < b for x, n in exp.buffers)), default=None)
            beyond = exp.completed - list_done if list_done else None
            self.info("256-range deallocate: CQE %s cycles after the range list arrived (target 800)", beyond)
            self.check(beyond is not None and beyond <= 800, f"256-range deallocate CQE {beyond} cycles beyond the host read")
            exp2 = await self.dsm(8, [(0, 0xFFFF_FFFF, (i << 26) + (1 << 25)) for i in range(256)])
            if exp2.completed is not None:
                self.info("back-to-back 256-range deallocate: %d cycles doorbell to CQE",
                          exp2.completed - exp2.doorbell)
            self.info("write into the middle of a pending range with the table full")
            w = await self.rw(1, "w", 8, (3 << 26) + 1000, 8)
            if w.completed is not None:
                total, external, inside = self.env.latency.command_latency(w, big)
                self.info("write into a pending range: total %d, in-controller %d cycles", total, inside)
            await self.rw(1, "r", 8, (3 << 26) + 996, 16)
        self.sb.final_check()


@pyuvm.test()
class DsmRandomTest(NvmeTest):
    config = dict(watchdog=800_000, be_jitter=300, host_busy=20, be_busy=20, dram_busy=20)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=64)
        span = 256
        for wave in range(24):
            taken = set()
            exps = []
            for _ in range(6):
                kind = self.rng.choice(["w", "w", "r", "r", "dsm", "wz"])
                slba = self.rng.randrange(span)
                length = self.rng.randrange(1, 24)
                blocks = set(range(slba, min(span, slba + length)))
                if blocks & taken or not blocks:
                    continue
                taken |= blocks
                sqid = self.rng.choice([1, 2])
                nsid = self.rng.choice([1, 4])
                n = len(blocks)
                if kind == "w":
                    sqe, lists = self.write_cmd(sqid, nsid, slba, n, offset=self.rng.randrange(0, 4096, 4))
                elif kind == "r":
                    sqe, lists = self.read_cmd(sqid, nsid, slba, n, offset=self.rng.randrange(0, 4096, 4))
                elif kind == "wz":
                    sqe, lists = rw_sqe(OP_WRITE_ZEROES, self.cid(sqid), nsid, slba, n), []
                else:
                    pieces = [(self.rng.getrandbits(32) & 0xFF00_0000, len(blocks), slba)]
                    sqe, lists = self.dsm_cmd(sqid, nsid, pieces), []
                exps.append(self.issue(sqid, sqe, lists))
                self.info("wave %d: %s on SQ %d CID %d, NSID %d, LBA %d, %d blocks, expects %s", wave, kind, sqid,
                          sqe.cid, nsid, slba, n, status_name(exps[-1].status))
            for sqid in (1, 2):
                if self.pending_ring.get(sqid):
                    await self.ring(sqid)
            await self.wait_done(60_000, exps)
            self.info("wave %d: %d commands", wave, len(exps))
        self.sb.final_check()


# Hard reset
@pyuvm.test()
class HardResetTest(NvmeTest):
    config = dict(watchdog=600_000, host_busy=15, be_busy=15, dram_busy=15)

    async def body(self):
        await self.bring_up(queues=(1,), depth=64)
        self.info("DR-2 sequence: write, deallocate, write into the range")
        await self.rw(1, "w", 1, 512, 32)
        await self.run_commands(1, [self.dsm_cmd(1, 1, [(0, 32, 512)])])
        await self.rw(1, "w", 1, 520, 8)

        self.info("traffic in flight, then hard reset with the partner models")
        for index in range(24):
            sqe, lists = self.read_cmd(1, 1, 512 + 8 * (index % 4), 8) if index % 2 else \
                self.write_cmd(1, 1, 4096 + 8 * index, 8)
            self.issue(1, sqe, lists)
        await self.ring(1)
        await self.cycles(900)
        dropped = self.sb.drop_outstanding()
        for exp in dropped:
            if exp.sqe.opcode == OP_WRITE:
                for k in range(exp.sqe.nlb + 1):
                    self.model.unknown.add(self.namespaces[1].base + exp.sqe.slba + k)
        self.info("%d commands in flight at reset", len(dropped))
        ready_high = await self.hard_reset()
        self.check(not ready_high, f"ready asserted while rst_n was low: {sorted(ready_high)}")
        self.host.forget_queues()
        self.fw.stop()

        self.info("accesses in the first cycle after reset")
        bar_read = cocotb.start_soon(self.host.read32(R.CSTS))
        fw_read = cocotb.start_soon(self.fw.read(R.FW_ID))
        await ClockCycles(self.dut.clk, 200)
        self.check(bar_read.done(), "BAR0 read right after reset not answered in 200 cycles")
        self.check(fw_read.done(), "firmware read right after reset not answered in 200 cycles")
        if bar_read.done():
            self.check(bar_read.result() & 1 == 0, "CSTS.RDY set after hard reset")
        if fw_read.done():
            self.check(fw_read.result() == R.FW_ID_VALUE, "FW_ID wrong after reset")

        self.info("stale back-end response with nothing outstanding")
        await self.fw.read_events()
        self.p.ftl.send_stale_response(5, 3)
        await self.cycles(100)
        events = await self.fw.read_events()
        self.check("stale_be_rsp" in events, f"stale back-end response not reported (events {sorted(events)})")
        self.p.host_mem.send_stale_read(77)
        self.p.dram.send_stale_read(13)
        await self.cycles(100)
        events = await self.fw.read_events()
        self.check("stale_host_rsp" in events, f"stale host read data not reported (events {sorted(events)})")
        self.check("stale_dram_rsp" in events, f"stale DRAM read data not reported (events {sorted(events)})")

        self.info("bring-up after reset with level 3 reload, then reads checked against the model")
        self.next_cid = {}
        await self.bring_up(queues=(1,), depth=64, reload=True)
        await self.rw(1, "r", 1, 512, 32)
        await self.rw(1, "r", 1, 520, 8)
        self.sb.final_check()


# CC.EN cleared under load
@pyuvm.test()
class DisableTest(NvmeTest):
    config = dict(watchdog=800_000)

    async def body(self):
        queues = tuple(range(1, 17))
        await self.bring_up(queues=queues, depth=512)
        pool = list(range(0, 512, 8))
        self.info("writing %d units for the reads", len(pool))
        for start in range(0, len(pool), 16):
            exps = []
            for lba in pool[start:start + 16]:
                sqe, lists = self.write_cmd(1, 1, lba, 8)
                exps.append(self.issue(1, sqe, lists))
            await self.ring(1)
            await self.wait_done(60_000, exps)
        self.info("filling 16 queues with 4,096 reads")
        for qid in queues:
            for index in range(256):
                sqe, lists = self.read_cmd(qid, 1, self.rng.choice(pool), 8)
                self.issue(qid, sqe, lists)
        for qid in queues:
            await self.ring(qid)
        await self.cycles(3000)
        outstanding = len(self.p.ftl.outstanding)
        self.info("clearing CC.EN with %d back-end requests outstanding", outstanding)
        self.check(outstanding > 0, "no back-end request outstanding when CC.EN was cleared")
        await self.host.disable()
        start = self.now
        while self.now - start < 60_000:
            csts = await self.host.read32(R.CSTS)
            if not csts & 1:
                break
            await self.cycles(32)
        rdy_clear = self.now
        last_rsp = max([r.answered for r in self.p.ftl.answered] + [start])
        self.info("RDY cleared %d cycles after CC.EN cleared, %d after the last back-end response",
                  rdy_clear - start, rdy_clear - last_rsp)
        if rdy_clear - start >= 60_000:
            status = await self.fw.read(R.FW_STATUS)
            slots = await self.fw.read(R.SLOTS_IN_USE)
            trk = await self.fw.read(R.TRK_STATUS)
            self.info("stuck in stop: FW_STATUS %#x, SLOTS_IN_USE %d, TRK_STATUS %#x", status, slots, trk)
        self.check(rdy_clear - start < 60_000, "RDY not cleared within 60,000 cycles of clearing CC.EN")
        self.check(rdy_clear - last_rsp <= 5000, f"RDY cleared {rdy_clear - last_rsp} cycles after the last "
                   "back-end response, target 5,000")
        self.check(self.p.host_mem.outstanding_reads == 0, "host reads still outstanding after RDY cleared")
        self.check(self.p.dram.outstanding_reads == 0, "DRAM reads still outstanding after RDY cleared")
        self.check(not self.p.ftl.outstanding, "back-end requests still outstanding after RDY cleared")
        dropped = self.sb.drop_outstanding()
        self.info("%d commands dropped without a CQE", len(dropped))
        self.sb.final_check()


# Shutdown and queue deletion
@pyuvm.test()
class ShutdownTest(NvmeTest):
    config = dict(watchdog=400_000)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=64)
        self.info("writes and reads in flight, then CC.SHN normal shutdown")
        exps = []
        for index in range(16):
            qid = 1 + index % 2
            if index % 3:
                sqe, lists = self.write_cmd(qid, 1, 8 * index, 8)
            else:
                sqe, lists = self.read_cmd(qid, 1, 8 * index, 8)
            exps.append(self.issue(qid, sqe, lists))
        await self.ring(1)
        await self.ring(2)
        await self.cycles(1500)
        await self.host.write32(R.CC, 1 | 1 << 14 | 6 << 16 | 4 << 20)
        start = self.now
        shst = None
        while self.now - start < 100_000:
            shst = (await self.host.read32(R.CSTS)) >> 2 & 3
            if shst == 2:
                break
            await self.cycles(64)
        self.info("SHST %d after %d cycles", shst, self.now - start)
        self.check(shst == 2, f"shutdown not reported complete (SHST {shst})")
        self.check(all(e.completed is not None for e in exps), "commands in flight did not complete before SHST 10b")
        last_write = max((r.accepted for r in self.p.ftl.stream if r.op == BE_WRITE), default=0)
        drain = [r for r in self.p.ftl.stream if r.op == 2 and r.accepted > last_write]
        self.check(bool(drain), "no back-end flush after the last write of the shutdown")
        self.sb.final_check()


@pyuvm.test()
class QueueDeleteTest(NvmeTest):
    config = dict(watchdog=400_000)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=256)
        await self.rw(1, "w", 1, 0, 8)
        self.info("deleting SQ 2 with 200 reads queued")
        exps = []
        for _ in range(200):
            sqe, lists = self.read_cmd(2, 1, 0, 8)
            exp = self.issue(2, sqe, lists)
            exp.alt_status.add(ABORT_SQ_DELETED)
            exps.append(exp)
        await self.ring(2)
        await self.cycles(600)
        await self.fw.read_events()
        delete = cocotb.start_soon(self.host.admin(0x00, 2, timeout=100_000))
        while not any(a["opcode"] == 0x00 for a in self.fw.admin_log):
            await self.cycles(16)
        await self.cycles(200)

        self.info("ringing SQ 2 again after its deletion started")
        late_sqes = []
        for _ in range(20):
            sqe, lists = self.read_cmd(2, 1, 0, 8)
            late_sqes.append(self.issue(2, sqe, lists))
        await self.ring(2)
        cqe = await delete
        self.check(cqe is not None and cqe.status == SUCCESS, "Delete I/O SQ not completed")
        await self.cycles(2000)
        fetched_late = [e for e in late_sqes if e.completed is not None]
        self.check(not fetched_late, f"{len(fetched_late)} SQEs rung after the deletion were fetched")
        events = await self.fw.read_events()
        self.check("inv_sq_db" in events, "doorbell of a deleted SQ raised no invalid-doorbell event")
        exps += late_sqes
        done = [e for e in exps if e.completed is not None]
        aborted = [e for e in done if e.cqe.status == ABORT_SQ_DELETED]
        self.info("%d of %d commands completed, %d of them with 08h", len(done), len(exps), len(aborted))
        late = [e for e in done if cqe is not None and e.completed > cqe.cycle]
        self.check(not late, f"{len(late)} CQEs of SQ 2 after its deletion was reported")
        for exp in exps:
            if exp.completed is None:
                self.sb.expected.pop((exp.sqid, exp.cid), None)
                self.model.retire(exp)
        self.info("queue pair 1 still works")
        await self.rw(1, "r", 1, 0, 8)
        self.sb.final_check()


# Abort and SQ deletion with the slots held by flushes
ABORT = 0x104
ABORT_STATUS = 0x108
ABORT_REQUESTED = (0, 0x07)


class AbortBase(NvmeTest):
    """Abort requests through the firmware port."""

    async def abort(self, sqid, cid):
        """Run one Abort request and return NOT_ABORTED."""
        start = self.now
        await self.fw.write(ABORT, sqid | cid << 16)
        status = 0
        for _ in range(32):
            status = await self.fw.read(ABORT_STATUS)
            if status & 2:
                break
        took = self.now - start
        self.check(status & 3 == 2, f"Abort of SQ {sqid} CID {cid}: status {status:#x} after {took} cycles")
        self.check(took <= 64 + 16, f"Abort of SQ {sqid} CID {cid} answered after {took} cycles")
        return (status >> 2) & 1, took

    def flushes(self, sqid, count):
        exps = [self.issue(sqid, Sqe(OP_FLUSH, self.cid(sqid), nsid=1)) for _ in range(count)]
        for exp in exps:
            exp.alt_status.add(ABORT_REQUESTED)
        return exps


@pyuvm.test()
class AbortTest(AbortBase):
    config = dict(watchdog=300_000)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=256)
        await self.fw.read_error_log()

        self.info("aborts that find no command")
        for sqid, cid in ((0, 0), (129, 0), (200, 5), (1, 0x7777)):
            not_aborted, took = await self.abort(sqid, cid)
            self.info("abort SQ %d CID %#x: NOT_ABORTED %d after %d cycles", sqid, cid, not_aborted, took)
            self.check(not_aborted == 1, f"Abort of SQ {sqid} CID {cid} with nothing in flight reported aborted")

        self.info("200 flushes hold every slot, then the last ten and the first are aborted")
        exps = self.flushes(1, 200)
        await self.ring(1)
        await self.cycles(1500)
        answers = {}
        for exp in exps[190:] + exps[:1]:
            answers[exp.cid], took = await self.abort(1, exp.cid)
            self.info("abort CID %d: NOT_ABORTED %d after %d cycles", exp.cid, answers[exp.cid], took)
        await self.wait_done(60_000, exps)
        for exp in exps:
            if exp.cid in answers and exp.completed is not None:
                aborted = exp.cqe.status == ABORT_REQUESTED
                self.check(aborted == (answers[exp.cid] == 0),
                           f"CID {exp.cid}: NOT_ABORTED {answers[exp.cid]} but CQE {status_name(exp.cqe.status)}")
            elif exp.completed is not None:
                self.check(exp.cqe.status == SUCCESS, f"CID {exp.cid} not aborted but ended with "
                           f"{status_name(exp.cqe.status)}")
        self.check(all(answers[e.cid] == 0 for e in exps[190:]), "a flush waiting for a slot was not aborted")
        self.check(answers[exps[0].cid] == 1, "the first flush, already started, was reported aborted")
        records = await self.fw.read_error_log()
        logged = {r["cid"] for r in records if r["sqid"] == 1 and (r["sct"], r["sc"]) == ABORT_REQUESTED}
        wanted = {cid for cid, value in answers.items() if value == 0}
        self.check(logged == wanted, f"error log holds 07h for CIDs {sorted(logged)}, expected {sorted(wanted)}")

        self.info("an abort of a completed command")
        not_aborted, _ = await self.abort(1, exps[5].cid)
        self.check(not_aborted == 1, "Abort of a completed command reported aborted")

        self.info("deleting SQ 2 with 200 flushes queued behind full slots")
        exps = self.flushes(2, 200)
        for exp in exps:
            exp.alt_status = {ABORT_SQ_DELETED}
        await self.ring(2)
        await self.cycles(1500)
        cqe = await self.host.admin(0x00, 2, timeout=100_000)
        self.check(cqe is not None and cqe.status == SUCCESS, "Delete I/O SQ not completed")
        await self.cycles(200)
        done = [e for e in exps if e.completed is not None]
        deleted = [e for e in done if e.cqe.status == ABORT_SQ_DELETED]
        self.info("%d of 200 flushes completed before the deletion was reported, %d with 08h",
                  len(done), len(deleted))
        self.check(len(done) == 200, f"{200 - len(done)} flushes of the deleted SQ have no CQE")
        self.check(len(deleted) >= 60, f"only {len(deleted)} flushes waiting for a slot ended with 08h")
        late = [e for e in done if cqe is not None and e.completed > cqe.cycle]
        self.check(not late, f"{len(late)} CQEs of SQ 2 after its deletion was reported")

        self.info("SQ 2 created again with 32 entries")
        self.host.sqs[2] = SubmissionQueue(2, self.host.sqs[2].base, 32, 2)
        cqe = await self.host.admin(0x01, 31 << 16 | 2, 2 << 16 | 1, self.host.sqs[2].base)
        self.check(cqe is not None and cqe.status == SUCCESS, "SQ 2 not created again")
        await self.rw(2, "w", 1, 64, 8)
        await self.rw(2, "r", 1, 64, 8)
        self.sb.final_check()

        self.info("doorbells while a disable runs and while RDY is clear")
        await self.fw.read_events()
        await self.host.disable()
        await self.host.ring_raw(1, 3)
        await self.host.ring_raw(2, 1, cq=True)
        self.check(await self.host.wait_ready(False, 20_000) is not None, "RDY not cleared")
        await self.host.ring_raw(1, 4)
        await self.host.ring_raw(200, 1)
        await self.host.ring_raw(1, 1, cq=True)
        await self.cycles(200)
        self.check(await self.host.enable() is not None, "RDY not set again")
        await self.cycles(500)
        events = await self.fw.read_events()
        self.info("events after the disable: %s", sorted(events))
        self.check(not events & {"inv_sq_db", "inv_cq_db"}, "a discarded doorbell raised an event")
        self.check(not self.sb.unexpected, "a discarded doorbell produced a CQE")
        await self.host.ring_raw(1, 1)
        await self.cycles(200)
        events = await self.fw.read_events()
        self.check("inv_sq_db" in events, "a doorbell to a queue cleared by the disable raised no event")


@pyuvm.test()
class AbortRandomTest(AbortBase):
    """Aborts at random times against reads, verifies and flushes that complete on their own."""
    config = dict(watchdog=600_000, be_latency=1000, be_jitter=1000)

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=512)
        await self.rw(1, "w", 1, 0, 64)
        answers = []
        rounds = 8
        for round_ in range(rounds):
            exps = []
            for _ in range(self.rng.randrange(40, 200)):
                sqid = self.rng.choice((1, 2))
                kind = self.rng.random()
                if kind < 0.5:
                    sqe, lists = self.read_cmd(sqid, 1, 8 * self.rng.randrange(16), 8)
                elif kind < 0.75:
                    sqe, lists = self.read_cmd(sqid, 1, self.rng.randrange(128), 1 + self.rng.randrange(16),
                                               opcode=OP_VERIFY)
                else:
                    sqe, lists = Sqe(OP_FLUSH, self.cid(sqid), nsid=1), ()
                exp = self.issue(sqid, sqe, lists)
                exp.alt_status.add(ABORT_REQUESTED)
                exps.append(exp)
            await self.ring(1)
            await self.ring(2)
            targets = self.rng.sample(exps, 8)
            await self.cycles(self.rng.randrange(300, 900))
            for exp in targets:
                await self.cycles(self.rng.randrange(0, 200))
                not_aborted, _ = await self.abort(exp.sqid, exp.cid)
                answers.append((exp, not_aborted, exp.completed is not None))
            await self.wait_done(100_000, exps)
        aborted = 0
        for exp, not_aborted, done_before in answers:
            got = exp.cqe.status == ABORT_REQUESTED
            aborted += got
            self.check(got == (not_aborted == 0), f"SQ {exp.sqid} CID {exp.cid}: NOT_ABORTED {not_aborted} "
                       f"but CQE {status_name(exp.cqe.status)}")
            self.check(not (done_before and not_aborted == 0), f"SQ {exp.sqid} CID {exp.cid} aborted after "
                       "its CQE")
        others = [e for e in self.sb.completed if e.cqe.status == ABORT_REQUESTED and
                  all(e is not a[0] for a in answers)]
        self.check(not others, f"{len(others)} commands ended with 07h without an Abort")
        self.info("%d aborts in %d rounds, %d commands aborted", len(answers), rounds, aborted)
        self.check(0 < aborted < len(answers), "the random aborts never or always hit a command")
        self.sb.final_check()


# Commands waiting for a scheduler context
@pyuvm.test()
class QueuedAbortTest(AbortBase):
    config = dict(watchdog=300_000)

    async def sq_head(self, qid):
        return (await self.fw.read(R.SQ_TABLE + 16 * qid + 12)) >> 16

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=512)
        await self.fw.read_error_log()

        self.info("500 flushes, more than the scheduler has contexts, all fetched")
        exps = self.flushes(1, 500)
        await self.ring(1)
        start = self.now
        head = 0
        while self.now - start < 5000:
            head = await self.sq_head(1)
            if head == 500:
                break
            await self.cycles(32)
        self.check(head == 500, f"SQ 1 head {head} with 500 flushes rung, expected every SQE fetched")

        self.info("aborting the last ten, waiting in the dispatch queue, and the first, started")
        answers = {}
        for exp in exps[490:] + exps[:1]:
            answers[exp.cid], took = await self.abort(1, exp.cid)
            self.info("abort CID %d: NOT_ABORTED %d after %d cycles", exp.cid, answers[exp.cid], took)
        self.check(all(answers[e.cid] == 0 for e in exps[490:]), "a queued flush was not aborted")
        self.check(answers[exps[0].cid] == 1, "the first flush, already started, was reported aborted")

        await self.wait_done(60_000, exps)
        for exp in exps:
            if exp.completed is None:
                continue
            aborted = exp.cqe.status == ABORT_REQUESTED
            wanted = answers.get(exp.cid) == 0
            self.check(aborted == wanted, f"CID {exp.cid}: CQE {status_name(exp.cqe.status)}, "
                       f"NOT_ABORTED {answers.get(exp.cid)}")
        records = await self.fw.read_error_log()
        logged = {r["cid"] for r in records if r["sqid"] == 1 and (r["sct"], r["sc"]) == ABORT_REQUESTED}
        wanted = {cid for cid, value in answers.items() if value == 0}
        self.check(logged == wanted, f"error log holds 07h for CIDs {sorted(logged)}, expected {sorted(wanted)}")

        self.info("300 flushes on SQ 2 queued behind 400 on SQ 1, then SQ 2 deleted")
        ahead = self.flushes(1, 400)
        await self.ring(1)
        start = self.now
        while self.now - start < 5000 and await self.sq_head(1) != 900 % 512:
            await self.cycles(32)
        deleted_exps = self.flushes(2, 300)
        for exp in deleted_exps:
            exp.alt_status = {ABORT_SQ_DELETED}
        await self.ring(2)
        start = self.now
        while self.now - start < 5000 and await self.sq_head(2) != 300:
            await self.cycles(32)
        cqe = await self.host.admin(0x00, 2, timeout=100_000)
        self.check(cqe is not None and cqe.status == SUCCESS, "Delete I/O SQ not completed")
        await self.cycles(200)
        done = [e for e in deleted_exps if e.completed is not None]
        deleted = [e for e in done if e.cqe.status == ABORT_SQ_DELETED]
        self.info("%d of 300 flushes of SQ 2 completed, %d with 08h", len(done), len(deleted))
        self.check(len(done) == 300, f"{300 - len(done)} flushes of the deleted SQ have no CQE")
        self.check(len(deleted) >= 200, f"only {len(deleted)} queued flushes of SQ 2 ended with 08h")
        late = [e for e in done if cqe is not None and e.completed > cqe.cycle]
        self.check(not late, f"{len(late)} CQEs of SQ 2 after its deletion was reported")
        await self.wait_done(60_000, ahead)
        self.sb.final_check()


# A namespace entry written while commands to it wait in the dispatch queue
@pyuvm.test()
class NamespaceRewriteTest(QueuedAbortTest):
    config = dict(watchdog=300_000)

    async def body(self):
        await self.bring_up(queues=(1,), depth=512)
        await self.fw.read_error_log()

        self.info("500 flushes of NSID 1, more than the scheduler has contexts, all fetched")
        exps = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(500)]
        for exp in exps:
            exp.alt_status = {INVALID_NAMESPACE}
        await self.ring(1)
        start = self.now
        head = 0
        while self.now - start < 5000:
            head = await self.sq_head(1)
            if head == 500:
                break
            await self.cycles(32)
        self.check(head == 500, f"SQ 1 head {head} with 500 flushes rung, expected every SQE fetched")

        self.info("namespace 1 written again with its own values")
        written = self.now
        await self.fw.program_namespace(self.namespaces[1])
        await self.wait_done(60_000, exps)
        done = [e for e in exps if e.completed is not None]
        changed = [e for e in done if e.cqe.status == INVALID_NAMESPACE]
        self.info("%d of 500 flushes completed, %d with 0Bh", len(done), len(changed))
        self.check(len(done) == 500, f"{500 - len(done)} flushes have no CQE")
        self.check(len(changed) >= 100, f"only {len(changed)} queued flushes ended with 0Bh")
        early = [e for e in changed if e.completed < written]
        self.check(not early, f"{len(early)} flushes ended with 0Bh before the namespace was written")
        records = [r for r in await self.fw.read_error_log() if r["sqid"] == 1]
        wanted = {e.cid for e in changed}
        stray = [r for r in records if (r["sct"], r["sc"]) != INVALID_NAMESPACE or r["cid"] not in wanted
                 or r["ns"] != 0]
        self.check(not stray, f"{len(stray)} error log records do not match a 0Bh completion of namespace 1")
        self.check(len(records) == min(16, len(wanted)), f"error log holds {len(records)} records of SQ 1, "
                   f"expected the newest {min(16, len(wanted))}")

        self.info("reads and writes of namespace 1 after the write")
        await self.rw(1, "w", 1, 64, 8)
        await self.rw(1, "r", 1, 64, 8)
        self.sb.final_check()


# A namespace entry written a multiple of 256 times while commands to it wait
@pyuvm.test()
class NamespaceWrapTest(QueuedAbortTest):
    config = dict(watchdog=2_000_000)

    def watch_dispatch(self):
        """Count the commands taken on disp, and say whether one waits there."""
        top = self.dut.dut
        state = {"taken": 0}

        async def watch():
            edge = RisingEdge(self.dut.clk)
            while True:
                await edge
                if int(top.disp_valid.value) and int(top.disp_ready.value):
                    state["taken"] += 1

        return state, cocotb.start_soon(watch())

    async def round(self, writes, fetched, state):
        ns = self.namespaces[1]
        self.info("back end held, 300 flushes and 4 reads of NSID 1 queued")
        self.p.ftl.hold(True)
        exps = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(300)]
        for lba in range(4):
            sqe, lists = self.read_cmd(1, 1, 64 * lba, 8)
            exps.append(self.issue(1, sqe, lists))
        for exp in exps:
            exp.alt_status = {INVALID_NAMESPACE}
        await self.ring(1)
        fetched = (fetched + len(exps)) % 512
        start = self.now
        while self.now - start < 5000 and await self.sq_head(1) != fetched:
            await self.cycles(32)
        await self.cycles(2000)
        self.check(await self.sq_head(1) == fetched, f"SQ 1 head not at {fetched} with every SQE rung")

        # Every command loaded into the disp register before the first write keeps the entry it
        # was validated with, and every later one has seen the writes
        first_write = self.now
        taken = state["taken"]
        presented = int(self.dut.dut.disp_valid.value)
        dispatched = taken - state["base"] + presented
        self.info("%d commands dispatched, %d waiting in the dispatch queue",
                  dispatched, len(exps) - dispatched)
        self.check(0 < dispatched < len(exps) - 4, f"{dispatched} of {len(exps)} commands dispatched "
                   "with the back end held, expected some but not all flushes")
        # Hold the host writes too, so that the CQEs of commands ended at the queue head back up
        # into the command table and the rest of the queue waits through the writes unchecked
        self.info("host writes held, entry written %d times", writes)
        host_write = (self.p.host_mem.aw, self.p.host_mem.w)
        for channel in host_write:
            channel.pause = True
        for _ in range(writes):
            await self.fw.write(R.NS_TABLE + 32 * (ns.nsid - 1) + 0x10, ns.format_word())
        ended = sum(e.completed is not None for e in exps)
        self.check(state["taken"] == taken, "a command was dispatched while the back end was held")
        self.check(ended < 10, f"{ended} CQEs written while the host writes were held")

        for channel in host_write:
            channel.pause = False
        self.p.ftl.hold(False)
        await self.wait_done(100_000, exps)
        state["base"] = state["taken"]
        wrong = []
        for index, exp in enumerate(exps):
            wanted = SUCCESS if index < dispatched else INVALID_NAMESPACE
            if exp.completed is None or exp.cqe.status != wanted:
                wrong.append((index, exp.cid, None if exp.completed is None else status_name(exp.cqe.status),
                              status_name(wanted)))
        early = [e for e in exps if e.completed is not None and e.cqe.status == INVALID_NAMESPACE
                 and e.completed < first_write]
        self.info("%d writes: %d commands ended with 0Bh, %d as expected",
                  writes, sum(e.completed is not None and e.cqe.status == INVALID_NAMESPACE for e in exps),
                  len(exps) - len(wrong))
        self.check(not wrong, f"{writes} writes: {len(wrong)} commands ended otherwise than expected, "
                   f"first (index, CID, status, expected) {wrong[:4]}")
        self.check(not early, f"{len(early)} commands ended with 0Bh before the entry was written")
        return fetched

    async def paid_round(self, advances, fetched, state):
        """Write the entry once, then advances - 1 times after one more command has been queued."""
        ns = self.namespaces[1]
        address = R.NS_TABLE + 32 * (ns.nsid - 1) + 0x10
        self.info("back end held, 300 flushes of NSID 1 on SQ 1")
        self.p.ftl.hold(True)
        exps = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(300)]
        for exp in exps:
            exp.alt_status = {INVALID_NAMESPACE}
        await self.ring(1)
        fetched[1] = (fetched[1] + len(exps)) % 512
        start = self.now
        while self.now - start < 5000 and await self.sq_head(1) != fetched[1]:
            await self.cycles(32)
        await self.cycles(2000)
        dispatched = state["taken"] - state["base"] + int(self.dut.dut.disp_valid.value)

        self.info("host writes held, entry written once and then after each of %d flushes on SQ 2",
                  advances - 1)
        host_write = (self.p.host_mem.aw, self.p.host_mem.w)
        for channel in host_write:
            channel.pause = True
        first_write = self.now
        await self.fw.write(address, ns.format_word())
        for _ in range(advances - 1):
            exp = self.issue(2, Sqe(OP_FLUSH, self.cid(2), nsid=1))
            exp.alt_status = {INVALID_NAMESPACE}
            exps.append(exp)
            await self.ring(2)
            fetched[2] = (fetched[2] + 1) % 512
            start = self.now
            while self.now - start < 5000 and await self.sq_head(2) != fetched[2]:
                await self.cycles(8)
            await self.cycles(16)
            await self.fw.write(address, ns.format_word())
        self.check(state["taken"] - state["base"] + int(self.dut.dut.disp_valid.value) == dispatched,
                   "a command was dispatched while the back end was held")

        for channel in host_write:
            channel.pause = False
        self.p.ftl.hold(False)
        await self.wait_done(200_000, exps)
        state["base"] = state["taken"]
        wrong = [(index, exp.sqid, exp.cid, None if exp.completed is None else status_name(exp.cqe.status))
                 for index, exp in enumerate(exps)
                 if exp.completed is None
                 or exp.cqe.status != (SUCCESS if index < dispatched else INVALID_NAMESPACE)]
        early = [e for e in exps if e.completed is not None and e.cqe.status == INVALID_NAMESPACE
                 and e.completed < first_write]
        self.info("%d advances paid by queued commands: %d of %d commands as expected",
                  advances, len(exps) - len(wrong), len(exps))
        self.check(not wrong, f"{advances} paid advances: {len(wrong)} commands ended otherwise than "
                   f"expected, first (index, SQID, CID, status) {wrong[:4]}")
        self.check(not early, f"{len(early)} commands ended with 0Bh before the entry was written")

    async def body(self):
        await self.bring_up(queues=(1, 2), depth=512)
        state, task = self.watch_dispatch()
        state["base"] = 0
        fetched = 0
        counts = [255, 256, 257, 512, 512 + self.rng.choice((-3, -2, -1, 1, 2, 3)), 8192]
        for writes in counts:
            fetched = await self.round(writes, fetched, state)

        # A count that every write advanced would come back after 2^13 writes above, and one of
        # eight bits after 256 advances that queued commands paid for here
        fetched = {1: fetched, 2: 0}
        for advances in (256, 512):
            await self.paid_round(advances, fetched, state)
        task.kill()

        self.info("reads and writes of namespace 1 after the writes")
        await self.rw(1, "w", 1, 64, 8)
        await self.rw(1, "r", 1, 64, 8)
        self.sb.final_check()


# Loaded reads
@pyuvm.test()
class LoadedReadTest(NvmeTest):
    config = dict(watchdog=1_200_000)

    async def body(self):
        queues = tuple(range(1, 129))
        self.info("format: 4,096 written blocks of 4 KiB in the back end and the DRAM bitmap")
        lbas = list(range(4096))
        self.preformat(2, lbas, lambda lba: lba.to_bytes(4, "little") * 1024)
        self.rng.shuffle(lbas)
        await self.bring_up(queues=queues, depth=64, vectors=130, reload=True, parallel=8)
        await self.cycles(5000)
        self.env.latency.start_trace(self.dut, self.dut.clk)
        self.info("128 queues x 32 random 4 KiB reads")
        exps = []
        for qid in queues:
            for _ in range(32):
                sqe, lists = self.read_cmd(qid, 2, lbas.pop(), 1)
                exps.append(self.issue(qid, sqe, lists))
        for qid in queues:
            cocotb.start_soon(self.ring(qid))
        start = self.now
        # Stop waiting at 800,000 cycles, about 1.5 times what 4,096 units take on the 256-bit data streams
        while self.now - start < 800_000 and not all(e.completed is not None for e in exps):
            await self.cycles(1_000)
            if (self.now - start) % 20_000 < 1_000:
                self.info("%d of 4,096 reads completed", sum(e.completed is not None for e in exps))
        done = [e for e in exps if e.completed is not None]
        if not self.check(len(done) == len(exps), f"{len(exps) - len(done)} of 4,096 reads not done "
                          "800,000 cycles after the doorbells"):
            self.sb.drop_outstanding()
        if not done:
            return
        ns = self.namespaces[2]
        waits = self.env.latency.slot_wait_intervals(exps, ns)
        inside = [self.env.latency.command_latency(e, ns, w)[2]
                  for e, w in zip(exps, waits) if e.completed is not None]
        p999 = percentile(inside, 0.999)
        span_lo = min(e.doorbell for e in done)
        span_hi = max(e.completed for e in done)
        data_beats = sum(e - s for s, e, a, b in self.env.latency.data_bursts if s >= span_lo)
        util = data_beats / max(1, span_hi - span_lo)
        self.info("loaded reads: %d done in %d cycles, p50 %s, p99.9 %s cycles in-controller (target 600), "
                  "host-write utilization %.1f%% (target 90%%)", len(done), span_hi - span_lo,
                  percentile(inside, 0.5), p999, 100 * util)
        self.check(p999 is not None and p999 <= 600, f"p99.9 in-controller latency {p999} over 600")
        self.check(util >= 0.90, f"host-write utilization {100 * util:.1f}% under 90%")
        self.sb.final_check()


# Reduced builds
@pyuvm.test()
class ReducedBuildTest(NvmeTest):
    async def body(self):
        cap = await self.host.read64(R.CAP)
        self.check(bool(cap >> 17 & 1) == self.cfg.wrr_en, "CAP.AMS does not follow the build")
        await self.bring_up(queues=(1,), depth=32)
        await self.rw(1, "w", 1, 64, 8)
        await self.rw(1, "r", 1, 64, 8)
        if not self.cfg.sgl_en:
            self.info("SGL descriptor without SGL support")
            exp = (await self.run_commands(1, [rw_sqe(OP_READ, self.cid(1), 1, 0, 1, 0, 0, psdt=1)]))[0]
            self.check(exp.status == INVALID_FIELD, "model does not predict Invalid Field for PSDT 01b")
        if not self.cfg.pi_en:
            self.info("PI namespace without the protection engine: metadata passes unchecked")
            data = self.pattern(4 * 512)
            await self.rw(1, "w", 3, 10, 4, data=data, meta=b"\x11" * 32, prchk=7)
            await self.rw(1, "r", 3, 10, 4, prchk=7)
        self.sb.final_check()


# Large transfers
@pyuvm.test()
class LargeTransferTest(NvmeTest):
    """128 KiB reads and writes on 8 queues, with PRP lists and with SGLs.

    Four commands per queue already hold 1,024 units against the 128 slots,
    so the buffer stays full and the figures are those of a deeper queue.
    Host memory returns read bursts back to back, as a link does, because the
    default model leaves two idle cycles after every burst and so caps the
    read channel at 16 of 18 cycles.
    """

    config = dict(watchdog=2_000_000, host_back_to_back=True)
    depth = 4
    target = 0.90

    def large_cmd(self, qid, opcode, slba, sgl):
        ns = self.namespaces[1]
        nblocks = 128 * 1024 // ns.block_bytes
        length = nblocks * ns.block_bytes
        if sgl:
            prp1, prp2, buffers = self.host.build_sgl([(4096, False)] * (length // 4096))
            for addr, size, _ in buffers:
                self.host.fill(addr, self.rng.randbytes(size) if opcode == OP_WRITE else b"\x5a" * size)
            return rw_sqe(opcode, self.cid(qid), 1, slba, nblocks, prp1, prp2, psdt=1), []
        buf, _, prp2, lists = self.host.build_prp(length, 0)
        self.host.fill(buf, self.rng.randbytes(length) if opcode == OP_WRITE else b"\x5a" * length)
        return rw_sqe(opcode, self.cid(qid), 1, slba, nblocks, buf, prp2), lists

    def data_beats(self, opcode, exps, reads_before, bursts_before):
        """Beats of command data on the host channel that the opcode streams on."""
        pages = {page for e in exps for addr, size in e.buffers
                 for page in range(addr // 4096, (addr + size - 1) // 4096 + 1)}
        if opcode == OP_WRITE:
            items = [(lo, hi) for _, _, lo, hi in self.env.latency.host_reads[reads_before:]]
        else:
            items = [(lo, hi) for _, _, lo, hi in self.env.latency.data_bursts[bursts_before:]]
        return sum((hi - (lo - lo % 32) + 31) // 32 for lo, hi in items if lo // 4096 in pages)

    async def batch(self, label, opcode, sgl, queues):
        exps = []
        for qid in queues:
            for index in range(self.depth):
                slba = ((qid - 1) * self.depth + index) * 256
                sqe, lists = self.large_cmd(qid, opcode, slba, sgl)
                exps.append(self.issue(qid, sqe, lists))
        reads_before = len(self.env.latency.host_reads)
        bursts_before = len(self.env.latency.data_bursts)
        self.info("%s: ringing %d doorbells for %d commands", label, len(queues), len(exps))
        for qid in queues:
            await self.ring(qid)
        start = self.now
        while self.now - start < 400_000 and not all(e.completed is not None for e in exps):
            await self.cycles(1_000)
            if (self.now - start) % 25_000 < 1_000:
                self.info("%s: %d of %d commands completed", label,
                          sum(e.completed is not None for e in exps), len(exps))
        done = [e for e in exps if e.completed is not None]
        if not self.check(len(done) == len(exps), f"{label}: {len(exps) - len(done)} commands not done"):
            self.sb.drop_outstanding()
            return
        span = max(1, max(e.completed for e in done) - min(e.doorbell for e in done))
        channel = "host-read" if opcode == OP_WRITE else "host-write"
        util = self.data_beats(opcode, exps, reads_before, bursts_before) / span
        self.info("%s: %d commands of 128 KiB in %d cycles, %.1f bytes per cycle, %s utilization %.1f%% "
                  "(target %.0f%%)", label, len(done), span, len(done) * 131072 / span, channel,
                  100 * util, 100 * self.target)
        self.check(util >= self.target, f"{label}: {channel} utilization {100 * util:.1f}% under "
                   f"{100 * self.target:.0f}%")

    async def body(self):
        queues = tuple(range(1, 9))
        await self.bring_up(queues=queues, depth=32, mdts=5)
        self.env.latency.start_trace(self.dut, self.dut.clk)
        await self.batch("PRP writes", OP_WRITE, False, queues)
        await self.batch("PRP reads", OP_READ, False, queues)
        if self.cfg.sgl_en:
            await self.batch("SGL writes", OP_WRITE, True, queues)
            await self.batch("SGL reads", OP_READ, True, queues)
        self.sb.final_check()


# SQ busy flags
@pyuvm.test()
class QueueBusyTest(NvmeTest):
    async def busy(self, qid):
        return (await self.fw.read(R.SQ_TABLE + 16 * qid + 0xC)) >> 1 & 1

    async def check_busy(self, expected, label):
        for qid, want in expected.items():
            got = await self.busy(qid)
            self.check(got == want, f"{label}: SQ {qid} BUSY reads {got}, expected {want}")

    async def reads_in_flight(self, counts):
        # Write the blocks first, so that each read waits for the back end
        for qid, count in counts.items():
            for k in range(count):
                await self.rw(qid, "w", 1, 1024 * qid + 8 * k, 8)
        await self.cycles(500)
        exps = []
        for qid, count in counts.items():
            for k in range(count):
                sqe, lists = self.read_cmd(qid, 1, 1024 * qid + 8 * k, 8)
                exps.append(self.issue(qid, sqe, lists))
            await self.ring(qid)

        # Wait past the SQE fetch but well short of the back end's answer
        await self.cycles(1000)
        self.check(all(e.completed is None for e in exps), "a read completed before BUSY was sampled")
        return exps

    async def body(self):
        queues = (1, 2, 3)
        await self.bring_up(queues=queues, depth=32)
        await self.check_busy({qid: 0 for qid in queues}, "idle")

        self.info("four reads on SQ 1 and two on SQ 2, none on SQ 3")
        exps = await self.reads_in_flight({1: 4, 2: 2})
        await self.check_busy({1: 1, 2: 1, 3: 0}, "reads in flight")
        await self.wait_done(40_000, exps)
        await self.cycles(200)
        await self.check_busy({qid: 0 for qid in queues}, "all reads completed")

        self.info("three reads on SQ 3 alone")
        exps = await self.reads_in_flight({3: 3})
        await self.check_busy({1: 0, 2: 0, 3: 1}, "SQ 3 reads in flight")
        await self.wait_done(40_000, exps)
        await self.cycles(200)
        await self.check_busy({qid: 0 for qid in queues}, "SQ 3 reads completed")
        self.sb.final_check()


# Commands refused by the validator
@pyuvm.test()
class PrpOffsetRejectTest(NvmeTest):
    async def body(self):
        await self.bring_up(queues=(1,), depth=32)
        self.info("write eight blocks, so that a read of them needs the back end")
        await self.rw(1, "w", 1, 900, 8)
        await self.cycles(500)
        before = len(self.p.ftl.stream)

        self.info("Read, Compare and Write with PRP1 bits 1:0 set")
        exps = []
        for opcode, slba in ((OP_READ, 900), (OP_COMPARE, 900), (OP_WRITE, 920)):
            buf = self.host.alloc(8 * 512 + 8)
            sqe = rw_sqe(opcode, self.cid(1), 1, slba, 8, buf + 2)
            exp = self.issue(1, sqe)
            self.check(exp.status[1] == 0x13, f"model predicts {status_name(exp.status)} for PRP1 offset 2")
            exps.append(exp)
        await self.ring(1)
        await self.wait_done(30_000, exps)
        await self.cycles(3000)

        # A command that fails validation is never dispatched
        after = self.p.ftl.stream[before:]
        self.check(not after, f"{len(after)} back-end request(s) for commands that failed validation: "
                   f"{[(r.op, r.seq) for r in after]}")
        self.sb.final_check()


# Unit counter
@pyuvm.test()
class UnitCountTest(NvmeTest):
    async def body(self):
        await self.bring_up(queues=(1,), depth=32)
        start = await self.fw.read(R.UNITS_ISSUED)
        self.info("UNITS_ISSUED %d after bring-up", start)

        # Every command is 4 KiB aligned, so each 4 KiB of data is one unit
        commands = [("w", 1, 0x4000, 8), ("w", 1, 0x4100, 32), ("w", 2, 500, 3),
                    ("r", 1, 0x4000, 8), ("r", 1, 0x4100, 32), ("r", 2, 500, 3)]
        expected = 0
        for kind, nsid, slba, nblocks in commands:
            await self.rw(1, kind, nsid, slba, nblocks)
            ns = self.namespaces[nsid]
            expected += nblocks * ns.block_bytes // 4096
            count = (await self.fw.read(R.UNITS_ISSUED) - start) & 0xFFFF_FFFF
            self.check(count == expected, f"UNITS_ISSUED advanced by {count} after "
                       f"{kind} of {nblocks} blocks on namespace {nsid}, expected {expected}")
        self.sb.final_check()
