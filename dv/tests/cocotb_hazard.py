"""Completion rate, Abort and SQ deletion storms, and commands that finish together"""

import warnings

import cocotb
import pyuvm

from cocotb_errors import ErrorsTest
from env import regmap as R
from env.host import IO_SQ_BASE, MSIX_BASE, SubmissionQueue
from env.ports import HostPortMonitor, StreamPortMonitor
from env.streams import BE_FLUSH, BE_READ, BE_ST_MEDIA, BE_ST_OK, BE_WRITE
from model import (ABORT_REQUESTED, ABORT_SQ_DELETED, OP_COMPARE, OP_FLUSH, OP_READ, OP_VERIFY, OP_WRITE_ZEROES,
                   SUCCESS, UNRECOVERED_READ, Sqe, rw_sqe, status_name)

warnings.filterwarnings("ignore", category=DeprecationWarning)

ADMIN_DELETE_SQ = 0x00
ADMIN_CREATE_SQ = 0x01
ADMIN_ABORT = 0x08
TAGS = 4096
SLOTS = 128

# A burst of completions at the completion engine's own rate comes from the dispatch queue: commands
# of a deleted SQ that wait in the queue end with 08h at its check stage, one a cycle (command table
# interface, Dispatch queue), without a scheduler context. The completion stage takes one a cycle
# (command table interface, Completions), the completion engine accepts one completion a cycle, also
# when consecutive CQEs go to one CQ (completion engine interface, Completions), a CQE is one
# single-beat posted write, and the DMA write side sustains one beat a cycle (host DMA interface,
# Performance). So N such completions must leave as CQE writes on N consecutive cycles of the host
# AW channel: the k-th CQE write of the burst (k from 0) is on AW at most k cycles after the first.
# Messages and the CQEs of other commands share the AW channel, so the bound is that every AW
# cycle from the first to the last CQE of the burst carries a posted write.
CPL_RATE = 1

# An Abort is answered within 64 cycles of its ABORT write (command table interface, Abort), so an
# SQE whose first beat arrives later than that cannot have been found in flight. An SQE whose beats,
# and those of every older SQE of its SQ, arrived INSERT_MARGIN cycles before the write has been
# handed to the command table and inserted in its key table, a few one-cycle stages later, and so
# is in flight. With every slot held it is not started, so it must be aborted
ABORT_WINDOW = 64
INSERT_MARGIN = 200


def in_cq(cqs, addr):
    return next((cq.qid for cq in cqs if cq.contains(addr)), None)


class HazardTest(ErrorsTest):
    """Port monitors, held back-end answers and the all-tags check."""

    def start_monitors(self):
        self.ports = HostPortMonitor(self.dut, self.dut.clk, self.p.cycles)
        self.ports.start()
        self.rsp_port = StreamPortMonitor(self.dut, self.dut.clk, self.p.cycles, "be_rsp", ("slot", "gen", "status"))
        self.rsp_port.start()

    async def clear_error_log(self):
        await self.fw.read_error_log()
        self.log_read = self.now

    async def check_error_log(self, label):
        """The error log must hold the records of the 16 newest error CQEs since it was last read."""
        errors = sorted((e.completed, e.sqid, e.cid, *e.cqe.status) for e in self.sb.completed
                        if e.cqe.status != SUCCESS and e.completed >= self.log_read)
        records = await self.fw.read_error_log()
        self.log_read = self.now
        seen = sorted((r["sqid"], r["cid"], r["sct"], r["sc"]) for r in records)
        wanted = sorted(error[1:] for error in errors[-16:])
        self.info("%s: %d error log records for %d error CQEs", label, len(seen), len(errors))
        self.check(seen == wanted, f"{label}: error log holds {len(seen)} records, {len(set(seen) - set(wanted))} "
                   f"of them not among the newest {len(wanted)} of {len(errors)} error CQEs")

    async def queue_pairs(self, qids, depth, cq_depth=None, ien=True):
        for qid in qids:
            cqe = await self.host.create_io_queue_pair(qid, depth, cq_depth, ien=ien)
            self.check(cqe is not None and cqe.status == SUCCESS, f"queue pair {qid} not created")

    async def wait_held(self, count, op=None, timeout=30_000):
        """Wait until count requests wait for their answer at the held back end; returns them."""
        start = self.now
        held = self.p.ftl.held(op)
        while len(held) < count and self.now - start < timeout:
            await self.cycles(32)
            held = self.p.ftl.held(op)
        self.check(len(held) >= count, f"{len(held)} back-end requests held after {timeout} cycles, "
                   f"{count} expected")
        return held

    async def hold_slots(self, sqid, count):
        """Hold the back end and bind count slots to flushes of one SQ; returns the flushes."""
        self.p.ftl.hold(True)
        before = len(self.p.ftl.held())
        flushes = [self.issue(sqid, Sqe(OP_FLUSH, self.cid(sqid), nsid=1)) for _ in range(count)]
        await self.ring(sqid)
        await self.wait_held(before + count)
        slots = await self.slots_in_use()
        self.check(slots == SLOTS, f"{slots} slots in use with every slot held by the back end")
        return flushes

    async def wait_arrived(self, exps, timeout=20_000):
        """Wait until both beats of every SQE have come back from the host."""
        start = self.now
        while self.now - start < timeout:
            if all(self.ports.arrival(e.sqe_addr + 32) for e in exps):
                return True
            await self.cycles(16)
        return self.check(False, f"SQEs not all read back {timeout} cycles after the doorbell")

    def fetched(self, exps):
        """Split commands into those whose SQE a host read covered and those never fetched."""
        reads = [(addr, addr + 32 * beats) for _, _, addr, beats in self.ports.ar]
        taken, left = [], []
        for exp in exps:
            hit = any(lo <= exp.sqe_addr < hi for lo, hi in reads)
            (taken if hit else left).append(exp)
        return taken, left

    def mixed(self, sqid, index, region):
        """One command of a mix of every NVM opcode on a 32-block region of its own."""
        lba = region + 32 * index
        kind = index % 6
        if kind == 0:
            return self.read_cmd(sqid, 1, lba, 1 + index % 16)
        if kind == 1:
            return self.write_cmd(sqid, 1, lba, 8)
        if kind == 2:
            return Sqe(OP_FLUSH, self.cid(sqid), nsid=1), ()
        if kind == 3:
            return rw_sqe(OP_WRITE_ZEROES, self.cid(sqid), 1, lba, 1 + index % 8), ()
        # A Verify of deallocated blocks ends without a slot, so Compare stands in for it here
        if kind == 4:
            return self.read_cmd(sqid, 1, lba, 1 + index % 16, opcode=OP_COMPARE)
        return self.dsm_cmd(sqid, 1, [(0, 8, lba)]), ()

    async def all_tags(self, queues, label):
        """Fetch 4,096 flushes with the back end held, then one more SQE must wait for a tag."""
        self.info("%s: 4,096 flushes on %d SQs with the back end held", label, len(queues))
        per_queue = TAGS // len(queues)
        self.p.ftl.hold(True)
        heads = {qid: await self.sq_head(qid) for qid in queues}
        exps = []
        for qid in queues:
            exps += [self.issue(qid, Sqe(OP_FLUSH, self.cid(qid), nsid=1)) for _ in range(per_queue)]
        for qid in queues:
            await self.ring(qid)
        latest = {}
        while True:
            await self.cycles(1500)
            now = {qid: await self.sq_head(qid) for qid in queues}
            if now == latest:
                break
            latest = now
        fetched = sum((latest[q] - heads[q]) % self.host.sqs[q].depth for q in queues)
        done = sum(e.completed is not None for e in exps)
        self.info("%s: %d flushes fetched, %d completed, %d slots in use", label, fetched, done,
                  await self.slots_in_use())
        self.check(fetched - done == TAGS, f"{label}: {fetched - done} commands in flight with every tag "
                   f"offered, {TAGS} expected")
        extra = self.issue(queues[0], Sqe(OP_FLUSH, self.cid(queues[0]), nsid=1))
        await self.ring(queues[0])
        await self.cycles(1500)
        self.check(await self.sq_head(queues[0]) == latest[queues[0]] and extra.completed is None,
                   f"{label}: an SQE was fetched with every tag in use")
        self.p.ftl.hold(False)
        await self.wait_done(100_000, exps + [extra])


# Completion engine rate
@pyuvm.test()
class CplRateTest(HazardTest):
    config = dict(watchdog=200_000)

    async def queue_end_burst(self, label, sqids):
        """Queue commands of the given SQs behind full scheduler contexts, delete the SQs, free one context."""
        self.info("%s: %d flushes queued behind full contexts, their SQs deleted", label, len(sqids))
        holders = await self.hold_slots(1, SLOTS)

        # Fill the other 128 scheduler contexts and the dispatch output register
        waiting = [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(SLOTS + 1)]
        await self.ring(1)
        await self.wait_head(1, self.host.sqs[1].tail)
        exps = [self.issue(sqid, Sqe(OP_FLUSH, self.cid(sqid), nsid=1)) for sqid in sqids]
        qids = sorted(set(sqids))
        for qid in qids:
            await self.ring(qid)
        # Let the front end hand every SQE to the dispatch queue, at one every second cycle
        await self.wait_arrived(exps)
        await self.cycles(2 * len(exps) + 200)
        for qid in qids:
            self.model.delete_sq(qid)
        start = self.now
        before = len(self.fw.deletions)
        deletion = cocotb.start_soon(self.fw.delete_sqs(qids))
        while len(self.fw.deletions) < before + len(qids):
            await self.cycles(8)

        # One back-end answer frees one context, so that the waiting flush of SQ 1 can move on
        await self.p.ftl.answer_burst(self.p.ftl.held()[:1])
        await self.wait_done(20_000, exps)
        self.judge(label, start, qids, len(exps))
        self.check(all(e.cqe.status == ABORT_SQ_DELETED for e in exps if e.completed is not None),
                   f"{label}: a queued flush of a deleted SQ did not end with 08h")
        await deletion
        self.p.ftl.hold(False)
        await self.wait_done(40_000, holders + waiting)
        for qid in qids:
            self.model.deleting.discard(qid)

    def judge(self, label, start, qids, count):
        """Every AW cycle from the first to the last CQE of the burst must carry a posted write."""
        cqs = [self.host.cqs[q] for q in qids]
        vectors = {MSIX_BASE + 16 * cq.vector for cq in cqs}
        cqe = [(c, in_cq(cqs, addr)) for c, addr, beats in self.ports.aw if c >= start and in_cq(cqs, addr)]
        self.check(len(cqe) == count, f"{label}: {len(cqe)} CQE writes for {count} completions")
        if not cqe:
            return
        first, last = cqe[0][0], cqe[-1][0]
        writes = [(c, addr) for c, addr, beats in self.ports.aw if first <= c <= last]
        messages = sum(addr in vectors for _, addr in writes)
        others = len(writes) - len(cqe) - messages
        same = sum(a[1] == b[1] for a, b in zip(cqe, cqe[1:]))
        idle = (last - first + 1) - len(writes)
        self.info("%s: %d CQEs over %d cycles (%.3f a cycle) with %d messages and %d other writes between them, "
                  "%d of %d neighbours on one CQ, %d idle AW cycles", label, len(cqe), last - first + 1,
                  (len(cqe) - 1) / max(1, last - first), messages, others, same, len(cqe) - 1, idle)
        self.check(idle == 0, f"{label}: {idle} AW cycles without a posted write while CQEs of the burst were "
                   f"waiting, against {CPL_RATE} a cycle")

    async def backend_burst(self, count):
        """Command ends of Write Zeroes answered by the back end one a cycle, a figure without a bound."""
        self.p.ftl.hold(True)
        exps = [self.issue(2, rw_sqe(OP_WRITE_ZEROES, self.cid(2), 1, 8 * k, 1)) for k in range(count)]
        await self.ring(2)
        held = await self.wait_held(count, BE_WRITE)
        start = self.now
        await self.p.ftl.answer_burst(self.rng.sample(held, len(held)))
        self.p.ftl.hold(False)
        await self.wait_done(20_000, exps)
        rsp = [t[0] for t in self.rsp_port.since(start)]
        cqe = [c for c, addr, beats in self.ports.aw if c >= start and self.host.cqs[2].contains(addr)]
        if len(cqe) == count and len(rsp) == count:
            self.info("back-end burst: %d responses in %d cycles, their CQEs over %d cycles (%.3f a cycle), "
                      "first %d cycles after the first response", count, rsp[-1] - rsp[0] + 1,
                      cqe[-1] - cqe[0] + 1, (count - 1) / max(1, cqe[-1] - cqe[0]), cqe[0] - rsp[0])
        self.check(len(cqe) == count, f"{len(cqe)} CQE writes for {count} Write Zeroes")

    async def body(self):
        await self.bring_up(queues=(1,), depth=1024, vectors=16)
        await self.queue_pairs(range(2, 7), 256, ien=False)
        await self.queue_pairs(range(7, 11), 256, ien=True)
        self.start_monitors()
        await self.clear_error_log()
        await self.queue_end_burst("one CQ", [2] * 200)
        sqids = []
        for burst in range(8):
            sqids += [3 + burst % 4] * 25
        await self.queue_end_burst("four CQs", sqids)
        await self.fw.write(R.COAL, 3)
        await self.queue_end_burst("four CQs with messages, THR 3", [7 + k % 4 for k in range(200)])
        await self.check_error_log("deleted SQs")

        self.info("SQ 2 created again for 64 Write Zeroes answered by the back end one a cycle")
        self.host.sqs[2] = SubmissionQueue(2, IO_SQ_BASE + (2 << 23) + (1 << 22), 256, 2)
        cqe = await self.host.admin(ADMIN_CREATE_SQ, 255 << 16 | 2, 2 << 16 | 1, self.host.sqs[2].base)
        self.check(cqe is not None and cqe.status == SUCCESS, "SQ 2 not created again")
        await self.backend_burst(64)
        self.sb.final_check()


# Aborts of queued, just fetched, completed and already cancelled commands
@pyuvm.test()
class AbortStormTest(HazardTest):
    config = dict(watchdog=400_000)

    def expect_answers(self, label, targets, cqes, predicted):
        for (sqid, cid), cqe, want in zip(targets, cqes, predicted):
            if not self.check(cqe is not None, f"{label}: no CQE for the Abort of SQ {sqid} CID {cid:#x}"):
                continue
            self.check(cqe.status == SUCCESS, f"{label}: Abort of SQ {sqid} CID {cid:#x} ended with "
                       f"{status_name(cqe.status)}")
            if want is not None:
                self.check(cqe.dw0 & 1 == int(want), f"{label}: Abort of SQ {sqid} CID {cid:#x} gave NOT_ABORTED "
                           f"{cqe.dw0 & 1}, expected {int(want)}")

    async def body(self):
        await self.bring_up(queues=(1, 2, 3, 4), depth=2048)
        self.start_monitors()
        await self.clear_error_log()

        self.info("eight reads on SQ 4 run to completion")
        done = await self.run_commands(4, [self.read_cmd(4, 1, 64 * k, 8)[0] for k in range(8)])
        holders = await self.hold_slots(1, SLOTS)

        self.info("300 commands of every opcode queued on SQ 2 behind the held slots")
        queued = [self.issue_cancellable(2, *self.mixed(2, index, 1 << 16)) for index in range(300)]
        await self.ring(2)
        await self.wait_head(2, 300)
        await self.cycles(200)

        # Targets in the scheduler's contexts, around the dispatch queue head and deep in its RAM
        picks = [0, 1, 2, 5, 60, 125, 126, 127, 128, 129, 130, 131, 132, 200, 298, 299]
        targets = [(2, queued[k].cid) for k in picks[:1] * 3 + picks[1:]]
        targets += [(1, holders[0].cid), (4, done[0].cid), (0, 0), (129, 1), (2, 0xBEEF), (2, queued[0].cid)]
        predicted = [self.model.abort_request(sqid, cid, started=sqid == 1) for sqid, cid in targets]
        self.info("batch of %d admin Aborts, %d of them expected to abort", len(targets), predicted.count(False))
        cqes = await self.host.admin_batch([(ADMIN_ABORT, sqid | cid << 16, 0) for sqid, cid in targets])
        self.expect_answers("queued", targets, cqes, predicted)
        self.check(all(h.completed is None for h in holders), "a held flush completed while the back end was held")

        self.info("64 commands on SQ 3 fetched in eight reads with staggered host delays, aborted as they arrive")
        sq3 = self.host.sqs[3]
        delays = self.rng.sample(range(0, 1800, 100), 8)
        self.p.host_mem.read_delay = (lambda addr, length: delays[(addr - sq3.base) // 512 % 8]
                                      if sq3.base <= addr < sq3.base + 64 * sq3.depth else 0)
        fresh = []
        for group in range(8):
            fresh += [self.issue_cancellable(3, *self.mixed(3, 8 * group + k, 1 << 18)) for k in range(8)]
            await self.ring(3)
        picks = sorted(self.rng.sample(range(64), 15))
        picks.insert(1, picks[0])
        targets = [(3, fresh[k].cid) for k in picks]
        for k in picks:
            fresh[k].alt_status.add(ABORT_REQUESTED)
        cqes = await self.host.admin_batch([(ADMIN_ABORT, sqid | cid << 16, 0) for sqid, cid in targets])
        self.p.host_mem.read_delay = lambda addr, length: 0
        self.expect_answers("arriving", targets, cqes, [None] * len(targets))
        await self.wait_head(3, 64)
        answers = {}
        requests = [a for a in self.fw.aborts if a["sqid"] == 3]
        for k, answer in zip(picks, requests[-len(picks):]):
            exp = fresh[k]
            not_aborted = answer["not_aborted"]
            if exp.cancelled:
                self.check(not_aborted, f"SQ 3 CID {exp.cid}: an Abort after the command's own Abort answered 0")
                continue
            beats = [self.ports.arrival(e.sqe_addr) + self.ports.arrival(e.sqe_addr + 32) for e in fresh[:k + 1]]
            first = min(self.ports.arrival(exp.sqe_addr), default=None)
            ready = max((max(b) for b in beats if b), default=None)
            written = answer["written"]
            self.info("SQ 3 CID %d: SQE beats from cycle %s, SQ in order by %s, ABORT written at %d, NOT_ABORTED %d",
                      exp.cid, first, ready, written, not_aborted)
            if first is not None and first > written + ABORT_WINDOW:
                self.check(not_aborted, f"SQ 3 CID {exp.cid}: aborted although its SQE arrived "
                           f"{first - written} cycles after the ABORT write")
            if ready is not None and ready + INSERT_MARGIN < written:
                self.check(not not_aborted, f"SQ 3 CID {exp.cid}: not aborted although its SQE was in "
                           f"{written - ready} cycles before the ABORT write and no slot was free")
            answers[k] = not_aborted
            if not not_aborted:
                self.model.cancel(exp, ABORT_REQUESTED)
        self.info("%d of %d arriving commands aborted", sum(not v for v in answers.values()), len(answers))

        self.info("releasing the back end, which now answers after 200 cycles")
        self.p.ftl.latency = 200
        self.p.ftl.hold(False)
        await self.wait_done(60_000)
        for k, not_aborted in answers.items():
            exp = fresh[k]
            if exp.completed is not None:
                self.check((exp.cqe.status == ABORT_REQUESTED) == (not not_aborted),
                           f"SQ 3 CID {exp.cid}: NOT_ABORTED {int(not_aborted)} but CQE {status_name(exp.cqe.status)}")
        for exp in queued + fresh:
            self.check(self.cqe_count(exp.sqid, exp.cid) == 1, f"SQ {exp.sqid} CID {exp.cid}: "
                       f"{self.cqe_count(exp.sqid, exp.cid)} CQEs")
        others = [e for e in self.sb.completed if e.cqe.status == ABORT_REQUESTED and e.cancelled != ABORT_REQUESTED]
        self.check(not others, f"{len(others)} commands ended with 07h without an Abort that answered 0")

        await self.check_error_log("Abort storm")

        self.info("Aborts of completed commands, aborted ones among them")
        targets = [(2, queued[picks[0]].cid), (3, fresh[picks[0]].cid), (2, queued[3].cid), (1, holders[5].cid)]
        predicted = [self.model.abort_request(sqid, cid) for sqid, cid in targets]
        before = sum(len(cq.entries) for qid, cq in self.host.cqs.items() if qid)
        cqes = await self.host.admin_batch([(ADMIN_ABORT, sqid | cid << 16, 0) for sqid, cid in targets])
        self.expect_answers("completed", targets, cqes, predicted)
        await self.cycles(300)
        after = sum(len(cq.entries) for qid, cq in self.host.cqs.items() if qid)
        self.check(after == before, f"{after - before} I/O CQEs after Aborts of completed commands")
        self.sb.final_check()
        await self.all_tags((1, 2, 3, 4), "after the Aborts")
        self.sb.final_check()


# SQ deletions with commands queued, arriving and started
@pyuvm.test()
class SqDeleteStormTest(HazardTest):
    config = dict(watchdog=500_000, be_latency=600)

    async def recreate_rounds(self, qid, rounds):
        """Create, fill and delete one SQ again and again while every slot is held.

        A command of the new queue must neither end before the deletion nor survive it, so
        no cancel of an earlier use of the SQ number reaches a later one.
        """
        self.info("SQ %d created, rung with 16 flushes and deleted %d times with every slot held", qid, rounds)
        holders = await self.hold_slots(1, SLOTS)
        for round_ in range(rounds):
            base = IO_SQ_BASE + (qid << 23) + (round_ % 4 << 20)
            entry = R.SQ_TABLE + 16 * qid
            await self.fw.write64(entry, base)
            await self.fw.write(entry + 8, 63 | qid << 16)
            await self.fw.write(entry + 12, 1)
            self.host.sqs[qid] = SubmissionQueue(qid, base, 64, qid)
            self.model.deleting.discard(qid)
            exps = [self.issue(qid, Sqe(OP_FLUSH, self.cid(qid), nsid=1)) for _ in range(16)]
            await self.ring(qid)
            await self.wait_arrived(exps)
            await self.cycles(100)
            early = [e for e in exps if e.completed is not None]
            self.check(not early, f"round {round_}: {len(early)} flushes of the new SQ {qid} ended before its "
                       "deletion")
            self.model.delete_sq(qid)
            record = (await self.fw.delete_sqs([qid]))[0]
            self.check(record["idle"] is not None, f"round {round_}: SQ {qid} still busy after its deletion")
            await self.wait_done(2000, exps)
        self.p.ftl.hold(False)
        await self.wait_done(20_000, holders)

    async def body(self):
        queues = tuple(range(1, 9))
        await self.bring_up(queues=queues, depth=1024, parallel=4)
        self.start_monitors()
        await self.clear_error_log()
        await self.fw.read_events()
        self.fw.batch_deletes = True

        self.info("eight writes each on SQs 2 and 3 started and held, the other slots held by flushes of SQ 1")
        self.p.ftl.hold(True)
        started = []
        for sqid in (2, 3):
            for index in range(8):
                sqe, lists = self.write_cmd(sqid, 1, (sqid << 20) + 64 * index, 8)
                started.append(self.issue(sqid, sqe, lists))
            await self.ring(sqid)
        await self.wait_held(len(started), BE_WRITE)
        holders = await self.hold_slots(1, SLOTS - len(started))

        self.info("200 commands each on SQs 4 and 5 (to be deleted) and 6 (live), all fetched")
        doomed = {qid: [] for qid in (2, 3, 4, 5)}
        live = []

        def queue(qid, count):
            for index in range(count):
                sqe, lists = self.mixed(qid, index, (qid << 20) + (1 << 16))
                if qid in doomed:
                    doomed[qid].append(self.issue_cancellable(qid, sqe, lists))
                else:
                    live.append(self.issue(qid, sqe, lists))

        for qid in (4, 5, 6):
            queue(qid, 200)
            await self.ring(qid)
        for qid in (4, 5, 6):
            await self.wait_head(qid, 200)

        self.info("an Abort each of a queued command of SQs 4 and 5")
        targets = [(4, doomed[4][150].cid), (5, doomed[5][10].cid)]
        predicted = [self.model.abort_request(sqid, cid) for sqid, cid in targets]
        cqes = await self.host.admin_batch([(ADMIN_ABORT, sqid | cid << 16, 0) for sqid, cid in targets])
        for (sqid, cid), cqe, want in zip(targets, cqes, predicted):
            self.check(cqe is not None and cqe.status == SUCCESS and cqe.dw0 & 1 == int(want),
                       f"Abort of SQ {sqid} CID {cid}: NOT_ABORTED expected {int(want)}")

        self.info("200 commands each on SQs 2, 3 and 7, then Delete I/O SQ of SQs 4, 5, 2 and 3 in one doorbell")
        for qid in (2, 3, 7):
            queue(qid, 200)
        since = self.now
        for qid in (2, 3, 7):
            await self.ring(qid)
        deleted = (4, 5, 2, 3)
        for qid in deleted:
            self.model.delete_sq(qid, started=lambda exp: exp in started)
        before = len(self.fw.deletions)
        admin = cocotb.start_soon(self.host.admin_batch([(ADMIN_DELETE_SQ, qid, 0) for qid in deleted],
                                                        timeout=100_000))

        # Wait for the ENABLE clears, then Abort a command of a deleted SQ and ring it again
        while len(self.fw.deletions) < before + len(deleted) and self.now - since < 20_000:
            await self.cycles(8)
        records = {r["qid"]: r for r in self.fw.deletions[before:]}
        cleared = {qid: r["cleared"] - since for qid, r in records.items()}
        self.info("ENABLE cleared %s cycles after the doorbells of SQs 2, 3 and 7", cleared)
        self.check(sorted(records) == sorted(deleted), f"ENABLE cleared for SQs {sorted(records)} only while the "
                   "back end was held")
        # Abort queued commands of live SQ 6 while the contexts freed by the deletions let the
        # dispatch queue move, so that marks meet entries being read out of its RAM. Every slot
        # is still held, so each is in flight and not started wherever the Abort finds it
        for exp in live[10:200:19]:
            predicted = self.model.abort_request(6, exp.cid)
            answer = await self.abort(6, exp.cid, "SQ 6 while the queue moves")
            self.check(answer is None or answer == predicted, f"Abort of SQ 6 CID {exp.cid} while the queue moves: "
                       f"NOT_ABORTED {int(bool(answer))}, expected {int(predicted)}")
        answer = await self.abort(2, doomed[2][3].cid, "SQ 2 being deleted")
        self.check(answer is None or answer, "Abort of a command of a deleted SQ: NOT_ABORTED 0, expected 1")
        late = []
        for _ in range(4):
            sqe, lists = self.read_cmd(2, 1, 5 << 20, 8)
            late.append(self.issue(2, sqe, lists))
        await self.ring(2)
        taken = {qid: len(self.fetched(doomed[qid])[0]) for qid in (2, 3)}
        self.info("SQEs of SQs 2 and 3 fetched by then: %s", taken)

        self.info("releasing the back end 3,000 cycles later")
        await self.cycles(3000)
        self.p.ftl.hold(False)
        cqes = await admin
        for qid, cqe in zip(deleted, cqes):
            self.check(cqe is not None and cqe.status == SUCCESS, f"Delete I/O SQ {qid} not completed")
        await self.wait_done(60_000, started + holders + live)

        # Every SQE a host read took gets one CQE ahead of the Delete I/O SQ CQE, started ones with
        # their own status and the others with 08h, or 07h for the Abort targets
        for qid, cqe in zip(deleted, cqes):
            exps = doomed[qid]
            taken, left = self.fetched(exps)
            await self.wait_done(20_000, taken)
            statuses = {}
            for exp in taken:
                if exp.completed is not None:
                    name = status_name(exp.cqe.status)
                    statuses[name] = statuses.get(name, 0) + 1
                self.check(self.cqe_count(qid, exp.cid) == 1, f"SQ {qid} CID {exp.cid}: "
                           f"{self.cqe_count(qid, exp.cid)} CQEs")
            self.info("SQ %d: %d of %d commands fetched, %s", qid, len(taken), len(exps), statuses)
            self.check(all(e.completed is None for e in left), f"SQ {qid}: a command never fetched has a CQE")
            ends = [e.completed for e in taken if e.completed is not None]
            if cqe is not None and ends:
                self.check(max(ends) < cqe.cycle, f"SQ {qid}: a CQE written {max(ends) - cqe.cycle} cycles after "
                           "the Delete I/O SQ CQE")
            for exp in left:
                self.sb.expected.pop((exp.sqid, exp.cid), None)
                self.model.retire(exp)
        self.check(len(self.fetched(doomed[4])[0]) == 200 and len(self.fetched(doomed[5])[0]) == 200,
                   "SQs 4 and 5 were not fully fetched before their deletion")
        never = self.fetched(late)[0]
        self.check(not never, f"{len(never)} SQEs rung after the deletion of SQ 2 were fetched")
        for exp in late:
            self.sb.expected.pop((exp.sqid, exp.cid), None)
            self.model.retire(exp)
        events = await self.fw.read_events()
        self.check("inv_sq_db" in events, "the doorbell of a deleted SQ raised no invalid-doorbell event")
        await self.check_error_log("SQ deletions")
        self.sb.final_check()

        await self.recreate_rounds(2, 17)

        self.info("SQs 2 to 5 created again, then every tag used")
        for qid in (2, 3, 4, 5):
            base = IO_SQ_BASE + (qid << 23) + (1 << 22)
            self.host.sqs[qid] = SubmissionQueue(qid, base, 1024, qid)
            self.model.deleting.discard(qid)
            cqe = await self.host.admin(ADMIN_CREATE_SQ, 1023 << 16 | qid, qid << 16 | 1, base)
            self.check(cqe is not None and cqe.status == SUCCESS, f"SQ {qid} not created again")
        self.p.ftl.latency = 100
        await self.all_tags(queues, "after the deletions")
        self.sb.final_check()


# Many commands finishing together
@pyuvm.test()
class FinishBurstTest(HazardTest):
    config = dict(watchdog=400_000)

    # One queue's commands: opcode, first block within a 4 KiB group, blocks
    SHAPES = [(OP_READ, 0, 1)] * 8 + [(OP_READ, 7, 2)] * 4 + [(OP_READ, 7, 10)] * 2 + [(OP_VERIFY, 7, 18)] * 2

    # Long Verify commands: namespace, first LBA, units, the units whose blocks are written
    LONG = [(1, 1 << 20, 160, (0, 1, 50, 100, 158, 159)), (1, (1 << 20) + 2048, 160, (3, 80, 81, 82)),
            (1, (1 << 20) + 4096, 140, (0, 139)), (1, (1 << 20) + 6144, 150, (10, 20, 30, 40, 149)),
            (4, 4096, 40, (0, 39)), (4, 8192, 24, (5,))]

    # First LBA of the 64 SGL reads
    SGL_BASE = 1 << 21

    def pattern_for(self, lba):
        return (lba * 0x9E3779B1 & 0xFFFFFFFF).to_bytes(4, "little") * 128

    async def answer_in_bursts(self, exps, owner, status):
        """Answer the held reads in bursts until every command has its CQE; returns the burst sizes."""
        sizes = []
        modes = ("shuffled", "reversed", "by command", "interleaved")
        stalled = 0
        while any(e.completed is None for e in exps) and stalled < 100:
            # Let the held requests gather while more keep arriving
            count = len(self.p.ftl.held(BE_READ))
            await self.cycles(60)
            held = self.p.ftl.held(BE_READ)
            if len(held) > count and len(held) < 48:
                continue
            if not held:
                stalled += 1
                continue
            stalled = 0
            reqs = self.rng.sample(held, min(len(held), self.rng.randrange(8, 48)))
            mode = self.rng.choice(modes)
            if mode == "shuffled":
                order = self.rng.sample(reqs, len(reqs))
            elif mode == "reversed":
                order = reqs[::-1]
            else:
                groups = {}
                for req in reqs:
                    groups.setdefault(id(owner[req.glba]), []).append(req)
                lists = list(groups.values())
                self.rng.shuffle(lists)
                if mode == "by command":
                    order = [req for group in lists for req in group]
                else:
                    order = [group[k] for k in range(max(map(len, lists))) for group in lists if k < len(group)]
            await self.p.ftl.answer_burst(reqs, order, status)
            sizes.append(len(reqs))
            await self.cycles(self.rng.randrange(0, 40))
        return sizes

    async def body(self):
        queues = tuple(range(1, 17))
        layout = []
        for position in range(len(queues)):
            for index, (opcode, offset, blocks) in enumerate(self.SHAPES):
                layout.append((queues[position], opcode, 32 * (len(self.SHAPES) * position + index) + offset, blocks))
        self.preformat(1, sorted({lba + k for _, _, lba, n in layout for k in range(n)}), self.pattern_for)
        for nsid, first, _, written in self.LONG:
            self.preformat(nsid, [first + 8 * unit + k for unit in written for k in range(8)], self.pattern_for)
        self.preformat(1, range(self.SGL_BASE, self.SGL_BASE + 8 * 64), self.pattern_for)
        await self.bring_up(queues=queues, depth=64, reload=True, parallel=8)
        self.start_monitors()
        await self.clear_error_log()
        units_before = await self.fw.read(R.UNITS_ISSUED)

        self.info("%d commands on %d queues, the back end held and answered in bursts", len(layout), len(queues))
        self.p.ftl.hold(True)
        exps = []
        owner = {}
        for qid, opcode, lba, count in layout:
            sqe, lists = self.read_cmd(qid, 1, lba, count, opcode=opcode)
            exp = self.issue(qid, sqe, lists)
            exps.append(exp)
            for k in range(count):
                owner[self.namespaces[1].base + lba + k] = exp
        failing = self.rng.sample([e for e in exps if e.sqe.nlb >= 9], 6)
        for exp in failing:
            exp.status = UNRECOVERED_READ
            exp.checks = []
            exp.error_log = True
        failed = set()
        for qid in queues:
            await self.ring(qid)

        def status(req):
            exp = owner[req.glba]
            if exp in failing and exp not in failed:
                failed.add(exp)
                return BE_ST_MEDIA
            return BE_ST_OK

        sizes = await self.answer_in_bursts(exps, owner, status)
        self.p.ftl.hold(False)
        await self.wait_done(20_000, exps)
        self.info("%d bursts of %d to %d responses, %d responses in all, %d failing commands", len(sizes),
                  min(sizes, default=0), max(sizes, default=0), sum(sizes), len(failed))
        self.check(len(failed) == len(failing), f"{len(failed)} of {len(failing)} chosen commands got a media error")

        # Units over deallocated blocks end without a slot while their command is still being split,
        # and units with written blocks end later from the held back end
        self.info("six long Verify commands whose written units are held, one with a media error")
        self.p.ftl.hold(True)
        long = []
        for index, (nsid, first, units, written) in enumerate(self.LONG):
            sqe, lists = self.read_cmd(1 + index, nsid, first, 8 * units, opcode=OP_VERIFY)
            exp = self.issue(1 + index, sqe, lists)
            long.append(exp)
            for unit in written:
                owner[self.namespaces[nsid].base + first + 8 * unit] = exp
        failing = [long[1]]
        long[1].status = UNRECOVERED_READ
        long[1].error_log = True
        failed = set()
        for index in range(len(self.LONG)):
            await self.ring(1 + index)
        sizes = await self.answer_in_bursts(long, owner, status)
        self.p.ftl.hold(False)
        await self.wait_done(20_000, long)
        self.info("long Verify commands: %d bursts, ended with %s", len(sizes),
                  [status_name(e.cqe.status) for e in long if e.completed is not None])

        # The back end answers in 20 cycles, long before the walker has read a segment list from
        # the host, so the segments of each slot arrive while its data is already being sent
        if self.cfg.sgl_en:
            self.info("64 SGL reads of 4 KiB in 3 to 12 data blocks and bit buckets, the back end fast")
            self.p.ftl.latency = 20
            scattered = []
            for index in range(64):
                cuts = sorted(self.rng.sample(range(1, 4096), self.rng.randrange(2, 12)))
                lengths = [b - a for a, b in zip([0] + cuts, cuts + [4096])]
                pieces = [(n, self.rng.random() < 0.2) for n in lengths]
                dptr1, dptr2, _ = self.host.build_sgl(pieces)
                qid = 1 + index % 8
                sqe = rw_sqe(OP_READ, self.cid(qid), 1, self.SGL_BASE + 8 * index, 8, dptr1, dptr2, psdt=1)
                scattered.append(self.issue(qid, sqe))
            for qid in range(1, 9):
                await self.ring(qid)
            await self.wait_done(40_000, scattered)

        # Every unit sent to the back end was bound to a slot, and every slot is free again
        requests = [r for r in self.p.ftl.stream if r.op in (BE_READ, BE_WRITE, BE_FLUSH)]
        units = (await self.fw.read(R.UNITS_ISSUED) - units_before) & 0xFFFFFFFF
        self.info("%d units bound, %d back-end requests", units, len(requests))
        self.check(units == len(requests), f"{units} units bound for {len(requests)} back-end requests")
        slots = await self.slots_in_use()
        self.check(slots == 0, f"{slots} slots still in use after every command completed")
        await self.check_error_log("media errors and DULBE")
        self.sb.final_check()


# Abort marks and an SQ deletion cut by a controller reset and by a hard reset
@pyuvm.test()
class AbortResetTest(HazardTest):
    config = dict(watchdog=400_000, be_latency=600)

    async def marked(self, label):
        """Queue flushes behind held slots, abort every third through the firmware port and delete SQ 3."""
        self.info("%s: 300 flushes queued on SQs 2 to 4 behind held slots", label)
        await self.hold_slots(1, SLOTS)
        queued = []
        for qid in (2, 3, 4):
            queued += [self.issue(qid, Sqe(OP_FLUSH, self.cid(qid), nsid=1)) for _ in range(100)]
            await self.ring(qid)
        await self.wait_arrived(queued)
        await self.cycles(2 * len(queued) + 200)
        for exp in queued:
            exp.alt_status |= {ABORT_REQUESTED, ABORT_SQ_DELETED}
        for exp in queued[::3]:
            predicted = self.model.abort_request(exp.sqid, exp.cid)
            answer = await self.abort(exp.sqid, exp.cid, f"{label}, queued flush")
            self.check(answer is None or answer == predicted, f"{label}: Abort of queued SQ {exp.sqid} CID {exp.cid} "
                       f"answered NOT_ABORTED {int(bool(answer))}, expected {int(predicted)}")
        self.model.delete_sq(3)
        await self.fw.write(R.SQ_TABLE + 16 * 3 + 12, 0)
        await self.cycles(100)
        self.info("%s: %d of the flushes ended before the reset", label, sum(e.completed is not None for e in queued))

    async def body(self):
        queues = (1, 2, 3, 4)
        await self.bring_up(queues=queues, depth=2048)
        self.start_monitors()

        await self.marked("controller reset")
        self.info("clearing CC.EN with the back end held, then releasing it")
        await self.host.disable()
        await self.cycles(500)
        self.p.ftl.hold(False)
        cleared = await self.host.wait_ready(False, 30_000)
        self.check(cleared is not None, "RDY not cleared within 30,000 cycles of clearing CC.EN")
        self.check(not self.p.ftl.outstanding, "back-end requests outstanding after RDY cleared")
        self.info("%d commands dropped by the controller reset", len(self.sb.drop_outstanding()))
        self.host.forget_queues()
        self.model.deleting.clear()
        await self.bring_up(queues=queues, depth=2048, program_tables=False)
        self.p.ftl.latency = 100
        await self.all_tags(queues, "after the controller reset")
        self.sb.final_check()

        self.p.ftl.latency = 600
        await self.marked("hard reset")
        self.info("hard reset with the partner models")
        self.sb.drop_outstanding()
        self.p.ftl.hold(False)
        ready_high = await self.hard_reset()
        self.check(not ready_high, f"ready asserted while rst_n was low: {sorted(ready_high)}")
        self.host.forget_queues()
        self.model.deleting.clear()
        self.next_cid = {}
        await self.bring_up(queues=queues, depth=2048, reload=True)
        self.p.ftl.latency = 100
        await self.all_tags(queues, "after the hard reset")
        self.sb.final_check()
