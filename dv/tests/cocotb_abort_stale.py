"""Abort of commands already cancelled in the dispatch queue"""

import os
import warnings

import cocotb
import pyuvm

from cocotb_errors import ErrorsTest
from env.env import FULL_SIZES
from model import ABORT_REQUESTED, ABORT_SQ_DELETED, status_name

warnings.filterwarnings("ignore", category=DeprecationWarning)

# Reads beyond the scheduler's contexts, so that the last of them wait in the dispatch queue RAM
QUEUED_BEYOND = 80
# Written blocks that the reads cycle over, so that every read goes to the back end
READ_BLOCKS = 64
ADMIN_DELETE_SQ = 0x00


def sched_contexts():
    """Command contexts of the scheduler in this build."""
    return int(os.environ.get("BNV_SCHED_CONTEXTS", FULL_SIZES["SCHED_CONTEXTS"]))


# A second Abort of a command that an earlier Abort or an SQ deletion has cancelled while it waits
# in the dispatch queue
@pyuvm.test()
class AbortAgainTest(ErrorsTest):
    config = dict(watchdog=200_000)

    async def abort_twice(self, exp, where):
        """Abort the command twice and compare both answers with the model."""
        answers = []
        for attempt in ("first", "second"):
            want = self.model.abort_request(1, exp.cid, started=False)
            answer = await self.abort(1, exp.cid, f"{attempt} Abort of CID {exp.cid} ({where})")
            self.info("%s Abort of CID %d (%s): NOT_ABORTED %s, expected %d", attempt, exp.cid, where,
                      "none" if answer is None else int(answer), int(want))
            self.check(answer is None or answer == want,
                       f"{attempt} Abort of CID {exp.cid} ({where}): NOT_ABORTED {int(bool(answer))}, "
                       f"expected {int(want)}")
            answers.append(answer)
        return answers

    async def body(self):
        self.preformat_units(2, range(READ_BLOCKS))
        await self.bring_up(queues=(1,), depth=512, reload=True)
        await self.fw.read_error_log()
        slots = self.cfg.slots
        contexts = sched_contexts()
        total = contexts + QUEUED_BEYOND

        self.info("back end held, %d reads of written blocks: %d hold the slots and %d wait beyond the "
                  "%d scheduler contexts", total, slots, QUEUED_BEYOND, contexts)
        self.p.ftl.hold(True)
        reads = []
        for index in range(total):
            sqe, lists = self.read_cmd(1, 2, index % READ_BLOCKS, 1)
            reads.append(self.issue(1, sqe, lists))
        await self.ring(1)
        await self.wait_head(1, total)
        start = self.now
        used = 0
        while self.now - start < 20_000:
            used = await self.slots_in_use()
            if used == slots:
                break
            await self.cycles(64)
        self.check(used == slots, f"{used} slots in use with {total} reads held by the back end")
        await self.cycles(200)

        self.info("aborting waiting reads twice each, in the queue RAM, near the queue head and in the scheduler")
        aborted = []
        for exp, where in ((reads[-1], "last in the queue RAM"), (reads[-2], "queue RAM"),
                           (reads[-QUEUED_BEYOND // 2], "middle of the queue RAM"),
                           (reads[contexts + 2], "third beyond the scheduler's contexts"),
                           (reads[contexts + 1], "second beyond the scheduler's contexts"),
                           (reads[contexts], "first beyond the scheduler's contexts"),
                           (reads[contexts - 1], "last held by the scheduler")):
            await self.abort_twice(exp, where)
            aborted.append(exp)

        self.info("SQ 1 deleted while its reads wait, then aborts of a queued read and of an aborted one")
        started = {id(exp) for exp in reads[:slots]}
        self.model.delete_sq(1, started=lambda exp: id(exp) in started)
        deletions = len(self.fw.deletions)
        delete = cocotb.start_soon(self.host.admin(ADMIN_DELETE_SQ, 1, timeout=60_000))
        start = self.now
        while len(self.fw.deletions) == deletions and self.now - start < 5000:
            await self.cycles(16)
        self.check(len(self.fw.deletions) > deletions, "firmware never cleared ENABLE of SQ 1")
        await self.abort_twice(reads[-3], "queue RAM, SQ deleted")
        await self.abort_twice(reads[-1], "aborted earlier, SQ deleted")

        self.info("releasing the back end")
        self.p.ftl.hold(False)
        cqe = await delete
        self.check(cqe is not None, "Delete I/O SQ not completed")
        await self.wait_done(60_000, reads)
        await self.cycles(200)
        for exp in aborted:
            self.check(self.cqe_count(1, exp.cid) == 1, f"CID {exp.cid}: {self.cqe_count(1, exp.cid)} CQEs")
            if exp.completed is not None:
                self.check(exp.cqe.status == ABORT_REQUESTED,
                           f"aborted CID {exp.cid} ended with {status_name(exp.cqe.status)}, expected 07h")
        deleted = [exp for exp in reads if exp.completed is not None and exp.cqe.status == ABORT_SQ_DELETED]
        self.info("%d reads ended with 08h, %d with 07h", len(deleted),
                  sum(1 for exp in reads if exp.completed is not None and exp.cqe.status == ABORT_REQUESTED))
        self.sb.final_check()
