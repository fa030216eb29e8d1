"""Random commands with Aborts and SQ deletions"""

import random
import warnings

import cocotb
import pyuvm
from cocotb.triggers import Lock

from cocotb_errors import ErrorsTest
from env import regmap as R
from env.axi_mem import ready_pattern
from env.firmware import Namespace
from env.host import IO_SQ_BASE, SubmissionQueue
from env.ports import HostPortMonitor
from env.streams import BE_DEALLOC, BE_FLUSH, BE_READ, BE_WRITE
from model import (ABORT_REQUESTED, ABORT_SQ_DELETED, OP_COMPARE, OP_DSM, OP_FLUSH, OP_READ,
                   OP_VERIFY, OP_WRITE, OP_WRITE_ZEROES, SUCCESS, Sqe, rw_sqe, status_name)

warnings.filterwarnings("ignore", category=DeprecationWarning)

UNIT_BYTES = 4096
QUEUES = (1, 2, 3, 4)
DEPTH = 32
ALL_NAMESPACES = 0xFFFFFFFF
CANCELLED = (ABORT_REQUESTED, ABORT_SQ_DELETED)

# Written blocks that reads, compares and verifies take from, each block once, ahead of the blocks
# that other commands take. Every command owns its units, so each back-end request names its command
POOL_BLOCKS = {1: 4096, 2: 512, 3: 4096, 4: 512}
FRESH_START = 1 << 16

# Back-end request that each opcode's units send
UNIT_OP = {OP_READ: BE_READ, OP_COMPARE: BE_READ, OP_VERIFY: BE_READ, OP_WRITE: BE_WRITE,
           OP_WRITE_ZEROES: BE_WRITE}
KINDS = ["read", "write", "zeroes", "compare", "verify", "flush", "dsm"]
WEIGHTS = [5, 5, 1, 2, 2, 2, 1]


def mix_namespaces():
    """512 B and 4 KiB blocks, without metadata, with separate and with extended 8-byte metadata."""
    return {
        1: Namespace(1, nsze=1 << 20, base=0, drb=1),
        2: Namespace(2, nsze=1 << 18, base=1 << 24, lbads4k=True, drb=2),
        3: Namespace(3, nsze=1 << 20, base=2 << 24, meta8=True, drb=0),
        4: Namespace(4, nsze=1 << 18, base=3 << 24, lbads4k=True, meta8=True, ext_lba=True, drb=1),
    }


def block_data(glba, size):
    return (glba * 0x9E3779B1 & 0xFFFFFFFF).to_bytes(4, "little") * (size // 4)


class SqDeleteMix(ErrorsTest):
    """Commands of every NVM opcode on four 32-entry SQs, Aborts and SQ deletions at random times.

    Each command owns whole units of blocks, so that every back-end request
    can be charged to one command and counted against its units.
    """

    config = dict(watchdog=700_000, be_latency=400, be_jitter=400)
    total = 700
    # Cycles that every command has to complete in after the last doorbell
    drain_cycles = 100_000
    abort_gap = (400, 2000)
    delete_gap = (500, 2000)
    # Share of deletions that take two SQs at once, and of commands that fit one unit
    pair_deletes = 0.3
    one_unit = 0.5
    host_w_busy = 0
    be_req_busy = 0
    seed_offset = 0

    def build_phase(self):
        super().build_phase()
        self.namespaces = mix_namespaces()
        self.rng = random.Random(self.cfg.seed * 7919 + 41 + self.seed_offset)

    # Blocks
    def unit_blocks(self, ns):
        return UNIT_BYTES // ns.block_bytes

    def take_region(self, nsid, nblocks, pool):
        """LBA of nblocks that share no unit with another command, from the written pool or fresh blocks.

        A command of one unit or less stays within one unit.
        """
        ns = self.namespaces[nsid]
        per = self.unit_blocks(ns)
        cursor = self.pool_cursor if pool else self.fresh_cursor
        start = cursor[nsid] + self.rng.randrange(per - nblocks + 1 if nblocks <= per else per)
        end = start + nblocks
        if pool and end > POOL_BLOCKS[nsid]:
            return None
        cursor[nsid] = -(-end // per) * per
        return start

    def units(self, exp):
        """Back-end requests that the command's units may send, as (op, glba, nblocks)."""
        sqe = exp.sqe
        if sqe.opcode in UNIT_OP:
            ns = self.namespaces[sqe.nsid]
            per = self.unit_blocks(ns)
            first = ns.base + sqe.slba
            end = first + sqe.nlb + 1
            out = []
            glba = first
            while glba < end:
                stop = min(end, (glba // per + 1) * per)
                out.append((UNIT_OP[sqe.opcode], glba, stop - glba))
                glba = stop
            return out
        if sqe.opcode == OP_DSM:
            return [(BE_DEALLOC, self.namespaces[sqe.nsid].base + slba, length) for slba, length in exp.ranges]
        return []

    # Commands
    def compare_cmd(self, sqid, nsid, slba, n):
        ns = self.namespaces[nsid]
        sqe, _ = self.read_cmd(sqid, nsid, slba, n, offset=self.rng.randrange(0, 4096, 4), opcode=OP_COMPARE)
        content, metas = b"", b""
        for k in range(n):
            stored = self.model.block(ns, slba + k)
            if stored is None:
                glba = ns.base + slba + k
                stored = bytes([self.model.fill_pattern(ns, glba)]) * ns.block_bytes, self.model.fill_meta(ns, glba)
            data, meta = stored
            if self.rng.random() < 0.2:
                data = bytearray(data)
                data[self.rng.randrange(len(data))] ^= 1 << self.rng.randrange(8)
                data = bytes(data)
            content += data + (meta if ns.ext_lba else b"")
            metas += meta
        self.host.fill(sqe.prp1, content)
        if sqe.mptr:
            self.host.fill(sqe.mptr, metas)
        return sqe

    def random_command(self, sqid):
        rng = self.rng
        kind = rng.choices(KINDS, WEIGHTS)[0]
        nsid = rng.choice(sorted(self.namespaces))
        ns = self.namespaces[nsid]
        per = self.unit_blocks(ns)
        n = rng.randint(1, per if rng.random() < self.one_unit else 4 if ns.lbads4k else 16)
        ranges = []
        pool = False
        if kind == "flush":
            sqe = Sqe(OP_FLUSH, self.cid(sqid), nsid=ALL_NAMESPACES if rng.random() < 0.4 else nsid)
        elif kind in ("read", "compare", "verify"):
            # Most reads take written blocks and go to the back end, the others read the fill
            pool = rng.random() < 0.85
            slba = self.take_region(nsid, n, pool=pool)
            if slba is None:
                pool = False
                slba = self.take_region(nsid, n, pool=False)
            if kind == "read":
                sqe, _ = self.read_cmd(sqid, nsid, slba, n, offset=rng.randrange(0, 4096, 4))
            elif kind == "compare":
                sqe = self.compare_cmd(sqid, nsid, slba, n)
            else:
                sqe = rw_sqe(OP_VERIFY, self.cid(sqid), nsid, slba, n)
        elif kind == "write":
            slba = self.take_region(nsid, n, pool=False)
            stride = ns.block_bytes + (8 if ns.ext_lba else 0)
            meta = dict(meta=rng.randbytes(8 * n)) if ns.meta8 and not ns.ext_lba else {}
            sqe, _ = self.write_cmd(sqid, nsid, slba, n, offset=rng.randrange(0, 4096, 4),
                                    data=rng.randbytes(n * stride), **meta)
        elif kind == "zeroes":
            slba = self.take_region(nsid, n, pool=False)
            sqe = rw_sqe(OP_WRITE_ZEROES, self.cid(sqid), nsid, slba, n, deac=rng.random() < 0.3)
        else:
            # Disjoint ranges with gaps inside one region
            count = rng.randint(1, 3)
            lengths = [rng.randint(1, 24) for _ in range(count)]
            slba = self.take_region(nsid, sum(lengths) + 4 * count, pool=False)
            at = slba
            for length in lengths:
                at += rng.randrange(4)
                ranges.append((at, length))
                at += length
            ad = rng.random() < 0.8
            sqe = self.dsm_cmd(sqid, nsid, [(0, length, start) for start, length in ranges], ad=ad,
                               idr=rng.random() < 0.3, idw=rng.random() < 0.3)
            if not ad:
                ranges = []
        return kind, sqe, ranges, pool

    def outstanding(self, sqid):
        return [e for e in self.generation[sqid] if e.completed is None]

    # Submission
    async def submit_loop(self):
        issued = 0
        while issued < self.total:
            free = [q for q in QUEUES if not self.locks[q].locked() and len(self.outstanding(q)) < DEPTH - 1]
            if not free:
                await self.cycles(8)
                continue
            sqid = self.rng.choice(free)
            async with self.locks[sqid]:
                room = DEPTH - 1 - len(self.outstanding(sqid))
                for _ in range(min(room, self.rng.randint(1, 6), self.total - issued)):
                    kind, sqe, ranges, pool = self.random_command(sqid)
                    exp = self.issue_cancellable(sqid, sqe)
                    exp.kind = kind
                    exp.ranges = ranges
                    exp.pool = pool
                    exp.abort_answer = None
                    self.register_units(exp)
                    self.kinds[kind] = self.kinds.get(kind, 0) + 1
                    self.generation[sqid].append(exp)
                    self.all_exps.append(exp)
                    issued += 1
                await self.ring(sqid)
            await self.cycles(self.rng.randrange(0, 40))
            if issued // 100 > self.reported:
                self.reported = issued // 100
                done = sum(1 for e in self.all_exps if e.completed is not None)
                self.info("%d commands issued, %d completed, %d Aborts, %d SQ deletions, %d back-end requests",
                          issued, done, len(self.abort_targets), len(self.deleted), len(self.p.ftl.stream))
            repeated = self.duplicate_units()
            if repeated:
                self.check(False, f"{repeated}, traffic stopped")
                break
        self.last_doorbell = self.now

    async def abort_loop(self):
        while not self.stopping:
            await self.cycles(self.rng.randrange(*self.abort_gap))
            candidates = [e for q in QUEUES if not self.locks[q].locked() for e in self.outstanding(q)
                          if e.doorbell is not None and e.abort_answer is None]
            if not candidates:
                continue

            # Prefer young commands, which still wait in the dispatch queue or in the scheduler
            candidates.sort(key=lambda e: e.doorbell)
            exp = candidates[-1 - min(len(candidates) - 1, int(self.rng.expovariate(0.3)))]
            exp.abort_answer = "asked"
            exp.alt_status.add(ABORT_REQUESTED)
            answer = await self.abort(exp.sqid, exp.cid, f"Abort of SQ {exp.sqid} CID {exp.cid}")
            exp.abort_answer = answer
            self.abort_targets.append(exp)
            if answer:
                exp.alt_status.discard(ABORT_REQUESTED)

    async def delete_loop(self):
        while not self.stopping:
            await self.cycles(self.rng.randrange(*self.delete_gap))
            if self.stopping:
                break
            busy = [q for q in QUEUES if self.outstanding(q)]
            if not busy:
                continue
            qids = sorted(self.rng.sample(busy, min(len(busy), 2 if self.rng.random() < self.pair_deletes else 1)))
            for qid in qids:
                await self.locks[qid].acquire()
            try:
                await self.delete_and_create(qids)
            finally:
                for qid in qids:
                    self.locks[qid].release()

    async def delete_and_create(self, qids):
        """Clear ENABLE, wait for BUSY clear and enable the SQs again at a new base."""
        waiting = {}
        for qid in qids:
            waiting[qid] = self.outstanding(qid)
            for exp in waiting[qid]:
                exp.alt_status.add(ABORT_SQ_DELETED)
        records = await self.fw.delete_sqs(qids)
        for qid, record in zip(qids, records):
            self.check(record["idle"] is not None, f"SQ {qid} still BUSY {self.fw.delete_timeout} cycles after "
                       "ENABLE was cleared")
            self.deleted.append(dict(qid=qid, exps=self.generation[qid], cleared=record["cleared"],
                                     idle=record["idle"]))
            self.info("SQ %d deleted with %d of its commands outstanding, BUSY clear after %s cycles", qid,
                      len(waiting[qid]), None if record["idle"] is None else record["idle"] - record["cleared"])

            self.bases[qid] += 1
            base = IO_SQ_BASE + (qid << 23) + (self.bases[qid] << 16)
            entry = R.SQ_TABLE + 16 * qid
            await self.fw.write64(entry, base)
            await self.fw.write(entry + 8, (DEPTH - 1) | qid << 16)
            await self.fw.write(entry + 12, 1)
            self.host.sqs[qid] = SubmissionQueue(qid, base, DEPTH, qid)
            self.generation[qid] = []

    # Back-end accounting
    def charge_requests(self):
        """Charge every new back-end request to the unit it names; returns the texts of faults."""
        faults = []
        stream = self.p.ftl.stream
        while self.charged < len(stream):
            req = stream[self.charged]
            self.charged += 1
            if req.op == BE_FLUSH:
                self.flushes[req.ns] = self.flushes.get(req.ns, 0) + 1
                continue
            owner = self.unit_owner.get(req.glba)
            if owner is None or owner[1] != (req.op, req.glba, req.nblocks):
                faults.append(f"back-end request op {req.op} glba {req.glba:#x} nblocks {req.nblocks} at cycle "
                              f"{req.accepted} is no unit of any command")
                continue
            exp = owner[0]
            exp.requests[req.glba] = exp.requests.get(req.glba, 0) + 1
        return faults

    def duplicate_units(self):
        """Charge new requests; returns the text of the first unit sent twice, or None."""
        self.unit_faults += self.charge_requests()
        for exp in self.all_exps:
            for glba, count in exp.requests.items():
                if count > 1:
                    cycles = [r.accepted for r in self.p.ftl.stream if r.op != BE_FLUSH and r.glba == glba]
                    return (f"SQ {exp.sqid} CID {exp.cid} {exp.kind}: the unit at glba {glba:#x} was sent to the "
                            f"back end {count} times (cycles {cycles[:4]})")
        return None

    def register_units(self, exp):
        exp.requests = {}
        for unit in self.units(exp):
            self.unit_owner[unit[1]] = (exp, unit)

    def sends(self, exp):
        """Back-end requests of a command that succeeds: none for Flush and for reads of unwritten blocks."""
        if exp.sqe.opcode in (OP_READ, OP_COMPARE, OP_VERIFY) and not exp.pool:
            return 0
        return len(self.units(exp))

    def check_backend(self):
        """Each unit at most once, exactly once for a command that succeeded, never for a cancelled one."""
        self.unit_faults += self.charge_requests()
        for text in self.unit_faults[:8]:
            self.check(False, text)
        repeats = 0
        for exp in self.all_exps:
            units = self.units(exp)
            sent = sum(exp.requests.values())
            twice = {glba: count for glba, count in exp.requests.items() if count > 1}
            repeats += len(twice)
            if twice:
                self.check(False, f"SQ {exp.sqid} CID {exp.cid} {exp.kind}: units at glba "
                           f"{[hex(g) for g in sorted(twice)][:4]} sent {sorted(twice.values())[-1]} times, "
                           f"{sent} requests for {len(units)} units")
            if exp.completed is None:
                continue
            status = exp.cqe.status
            if status in CANCELLED:
                self.check(sent == 0, f"SQ {exp.sqid} CID {exp.cid} {exp.kind} ended with {status_name(status)} "
                           f"after {sent} back-end requests")
            elif status == SUCCESS:
                self.check(sent == self.sends(exp), f"SQ {exp.sqid} CID {exp.cid} {exp.kind}: {sent} back-end "
                           f"requests for {len(units)} units, {self.sends(exp)} expected")

        # A Flush sends one BE_FLUSH with NSID - 1, or 0 for every namespace, once started
        for ns_field in sorted(set(self.flushes) | {nsid - 1 for nsid in self.namespaces}):
            mine = [e for e in self.all_exps if e.kind == "flush" and e.completed is not None
                    and (0 if e.sqe.nsid == ALL_NAMESPACES else e.sqe.nsid - 1) == ns_field]
            done = sum(1 for e in mine if e.cqe.status == SUCCESS)
            started = sum(1 for e in mine if e.cqe.status not in CANCELLED)
            got = self.flushes.get(ns_field, 0)
            self.info("BE_FLUSH with namespace %d: %d requests, %d Flushes succeeded, %d not cancelled",
                      ns_field, got, done, started)
            self.check(done <= got <= started, f"{got} BE_FLUSH requests with namespace {ns_field} for {done} "
                       f"Flushes that succeeded and {started} not cancelled")
        return repeats

    # Stored data
    def check_media(self):
        """Written blocks hold the command's data on success and nothing when it was cancelled."""
        checked = 0
        for exp in self.all_exps:
            if exp.kind not in ("write", "zeroes") or exp.completed is None:
                continue
            ns = self.namespaces[exp.sqe.nsid]
            status = exp.cqe.status
            for k in range(exp.sqe.nlb + 1):
                lba = exp.sqe.slba + k
                stored = self.p.ftl.block_state(ns.base + lba)
                if status in CANCELLED:
                    want = None
                elif status == SUCCESS:
                    want = self.model.block(ns, lba)
                else:
                    continue
                checked += 1
                if stored != want:
                    self.check(False, f"SQ {exp.sqid} CID {exp.cid} {exp.kind} ({status_name(status)}): block "
                               f"{lba} of NSID {ns.nsid} holds {'nothing' if stored is None else 'other data'} "
                               f"at the back end")
                    break
        return checked

    async def body(self):
        for nsid, ns in self.namespaces.items():
            size = ns.block_bytes
            self.preformat(nsid, range(POOL_BLOCKS[nsid]), lambda lba, ns=ns, size=size: block_data(ns.base + lba,
                                                                                                   size))
        await self.bring_up(queues=QUEUES, depth=DEPTH, reload=True)
        if self.host_w_busy:
            self.p.host_mem.w.set_pause_generator(ready_pattern(random.Random(self.rng.random()), self.host_w_busy))
        if self.be_req_busy:
            self.p.ftl.req.set_pause_generator(ready_pattern(random.Random(self.rng.random()), self.be_req_busy))
        self.info("host W ready in %d %% of cycles, back-end requests taken in %d %% of cycles",
                  100 - self.host_w_busy, 100 - self.be_req_busy)
        self.ports = HostPortMonitor(self.dut, self.dut.clk, self.p.cycles)
        self.ports.start()
        await self.fw.read_error_log()

        self.pool_cursor = {nsid: 0 for nsid in self.namespaces}
        self.fresh_cursor = {nsid: FRESH_START for nsid in self.namespaces}
        self.locks = {q: Lock() for q in QUEUES}
        self.generation = {q: [] for q in QUEUES}
        self.bases = {q: 0 for q in QUEUES}
        self.all_exps = []
        self.kinds = {}
        self.abort_targets = []
        self.deleted = []
        self.unit_owner = {}
        self.flushes = {}
        self.charged = 0
        self.unit_faults = []
        self.stopping = False
        self.reported = 0

        aborter = cocotb.start_soon(self.abort_loop())
        deleter = cocotb.start_soon(self.delete_loop())
        await self.submit_loop()
        self.info("last doorbell at cycle %d, every command must complete within %d cycles", self.now,
                  self.drain_cycles)
        start = self.now
        while self.now - start < self.drain_cycles:
            deleted_ids = {id(e) for record in self.deleted for e in record["exps"]}
            live = [e for e in self.all_exps if e.completed is None
                    and not (id(e) in deleted_ids and self.never_fetched(e))]
            if not live:
                break
            repeated = self.duplicate_units()
            if repeated:
                self.check(False, f"{repeated}, waiting stopped")
                break
            await self.cycles(64)
        self.stopping = True
        for task in (aborter, deleter):
            await task
        await self.cycles(500)
        self.judge()

    def never_fetched(self, exp):
        """Whether no host read covered the SQE after its doorbell, which only a deleted SQ leaves behind.

        The SQ wraps, so a read before the doorbell was of an earlier SQE in the same entry.
        """
        return not self.ports.reads_touching(exp.sqe_addr, exp.sqe_addr + 64, since=exp.doorbell)

    def judge(self):
        self.info("mix: %s", ", ".join(f"{k} {v}" for k, v in sorted(self.kinds.items())))

        # Drop the SQEs that a deletion left unfetched, which must have no CQE
        dropped = 0
        deleted_ids = {id(e) for record in self.deleted for e in record["exps"]}
        for exp in self.all_exps:
            if id(exp) in deleted_ids and self.never_fetched(exp):
                dropped += 1
                self.check(self.cqe_count(exp.sqid, exp.cid) == 0, f"SQ {exp.sqid} CID {exp.cid}: CQE for an SQE "
                           "that no fetch read")
                if self.sb.expected.get((exp.sqid, exp.cid)):
                    self.sb.expected[(exp.sqid, exp.cid)].remove(exp)
                    if not self.sb.expected[(exp.sqid, exp.cid)]:
                        del self.sb.expected[(exp.sqid, exp.cid)]
                self.model.retire(exp)
                exp.dropped = True
        accepted = [e for e in self.all_exps if not getattr(e, "dropped", False)]
        late = [e for e in accepted if e.completed is None]
        self.check(not late, f"{len(late)} of {len(accepted)} accepted commands have no CQE "
                   f"{self.drain_cycles} cycles after the last doorbell, first {late[:3]}")
        for exp in late[:4]:
            self.charge_requests()
            fetches = [item[0] for item in self.ports.reads_touching(exp.sqe_addr, exp.sqe_addr + 64,
                                                                     since=exp.doorbell)]
            deletion = next((r for r in self.deleted if any(e is exp for e in r["exps"])), None)
            self.info("no CQE: SQ %d CID %d %s of %d blocks at LBA %d of NSID %d, rung at cycle %s, SQE read at "
                      "cycles %s, %s, Abort %s, %d of %d units sent", exp.sqid, exp.cid, exp.kind, exp.sqe.nlb + 1,
                      exp.sqe.slba, exp.sqe.nsid, exp.doorbell, fetches,
                      "SQ live" if deletion is None else f"ENABLE cleared at cycle {deletion['cleared']}, BUSY "
                      f"clear at cycle {deletion['idle']}", exp.abort_answer, sum(exp.requests.values()),
                      len(self.units(exp)))
        for exp in accepted:
            count = self.cqe_count(exp.sqid, exp.cid)
            if count > 1 or (count == 0 and exp.completed is not None):
                self.check(False, f"SQ {exp.sqid} CID {exp.cid}: {count} CQEs")

        # Status of cancelled commands: 07h exactly when an Abort answered NOT_ABORTED 0
        statuses = {}
        for exp in accepted:
            if exp.completed is None:
                continue
            name = status_name(exp.cqe.status)
            statuses[name] = statuses.get(name, 0) + 1
            aborted = exp.cqe.status == ABORT_REQUESTED
            if exp.abort_answer is None:
                self.check(not aborted, f"SQ {exp.sqid} CID {exp.cid} ended with 07h without an Abort")
            elif exp.abort_answer != "asked":
                self.check(aborted == (exp.abort_answer == 0), f"SQ {exp.sqid} CID {exp.cid}: NOT_ABORTED "
                           f"{int(exp.abort_answer)} but CQE {status_name(exp.cqe.status)}")
        answered = [e.abort_answer for e in self.abort_targets]
        self.info("%d Aborts (%d NOT_ABORTED 0), %d SQ deletions, %d SQEs left unfetched by them", len(answered),
                  sum(1 for a in answered if a == 0), len(self.deleted), dropped)
        self.info("CQE status: %s", ", ".join(f"{k} {v}" for k, v in sorted(statuses.items())))

        repeats = self.check_backend()
        checked = self.check_media()
        self.info("%d back-end requests charged to units, %d units sent more than once, %d written blocks "
                  "compared at the back end", self.charged, repeats, checked)
        self.check(statuses.get("ABORT_REQUESTED", 0) > 0 and statuses.get("ABORT_SQ_DELETED", 0) > 0,
                   "no command was cancelled by an Abort or by an SQ deletion")
        self.check(statuses.get("SUCCESS", 0) > len(accepted) // 4, "fewer than a quarter of the commands succeeded")
        self.sb.final_check()


# Every peer ready in every cycle
@pyuvm.test()
class SqDeleteMixTest(SqDeleteMix):
    pass


# The host takes W beats in about 15 % of cycles and the back end takes requests in about 70 %
@pyuvm.test()
class SqDeleteMixSlowTest(SqDeleteMix):
    host_w_busy = 85
    be_req_busy = 30
    seed_offset = 2
