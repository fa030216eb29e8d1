"""SQ head of the first CQEs of an SQ"""

import warnings

import pyuvm

from cocotb_top import NvmeTest
from env import regmap as R
from env.host import SubmissionQueue
from model import INVALID_FIELD, OP_FLUSH, SUCCESS, Sqe

warnings.filterwarnings("ignore", category=DeprecationWarning)

ADMIN_DELETE_SQ = 0x00
ADMIN_CREATE_SQ = 0x01
DEPTH = 64
BURST = 8
HEAD_BEFORE = 50


@pyuvm.test()
class SqHeadTest(NvmeTest):
    """SQHD of the CQEs of eight SQEs rung at once on a fresh SQ 1, whose first SQE fails validation before
    the fetch's head is reported: after a hard reset, after the SQ is deleted and created again at head 50,
    after CC.EN is cleared and set again, and after a hard reset in mid-run."""

    config = dict(watchdog=200_000)

    async def sq_head(self, qid):
        return (await self.fw.read(R.SQ_TABLE + 16 * qid + 12)) >> 16

    async def burst(self, label):
        """Ring a fused SQE and seven flushes on SQ 1 at head 0; every CQE must carry a head from 0 to 8."""
        fused = self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1, fuse=1))
        self.check(fused.status == INVALID_FIELD, f"{label}: the model does not fail the fused SQE")
        exps = [fused] + [self.issue(1, Sqe(OP_FLUSH, self.cid(1), nsid=1)) for _ in range(BURST - 1)]
        await self.ring(1)
        await self.wait_done(20_000, exps)
        heads = [e.cqe.sqhd if e.completed is not None else None for e in exps]
        self.info("%s: SQHD %s (fused SQE first)", label, heads)
        wrong = [h for h in heads if h is not None and not 0 <= h <= BURST]
        self.check(not wrong, f"{label}: SQHD {heads}, expected heads from 0 to {BURST} (fused SQE first)")

    async def advance(self, label):
        """Run flushes until SQ 1 has reached head 50."""
        sq = self.host.sqs[1]
        count = (HEAD_BEFORE - sq.tail) % DEPTH
        await self.run_commands(1, [Sqe(OP_FLUSH, self.cid(1), nsid=1) for _ in range(count)], timeout=30_000)
        head = await self.sq_head(1)
        self.check(head == HEAD_BEFORE, f"{label}: SQ 1 HEAD {head}, expected {HEAD_BEFORE}")

    def check_admin(self, label, rung):
        """Every admin CQE since the enable carries a head from 0 to the admin SQEs rung."""
        heads = [cqe.sqhd for cqe in self.host.cqs[0].entries]
        self.info("%s: admin SQHD %s", label, heads)
        wrong = [h for h in heads if not 0 <= h <= rung]
        self.check(len(heads) == rung and not wrong,
                   f"{label}: admin SQHD {heads}, expected {rung} heads from 0 to {rung}")

    async def body(self):
        self.info("hard reset from random state, then the burst on a new SQ 1")
        await self.bring_up(queues=(1,), depth=DEPTH)
        await self.burst("after the first hard reset")

        self.info("SQ 1 deleted at head %d and created again", HEAD_BEFORE)
        await self.advance("before the deletion")
        cqe = await self.host.admin(ADMIN_DELETE_SQ, 1)
        self.check(cqe is not None and cqe.status == SUCCESS, "SQ 1 not deleted")
        base = self.host.sqs[1].base
        self.host.sqs[1] = SubmissionQueue(1, base, DEPTH, 1)
        cqe = await self.host.admin(ADMIN_CREATE_SQ, (DEPTH - 1) << 16 | 1, 1 << 16 | 1, base)
        self.check(cqe is not None and cqe.status == SUCCESS, "SQ 1 not created again")
        head = await self.sq_head(1)
        self.check(head == 0, f"SQ 1 HEAD {head} after it was enabled again, expected 0")
        await self.burst("after the SQ was enabled again")

        self.info("CC.EN cleared at SQ 1 head %d and set again", HEAD_BEFORE)
        await self.advance("before the controller reset")
        await self.host.disable()
        waited = await self.host.wait_ready(False, 20_000)
        self.check(waited is not None, "RDY not cleared after CC.EN was cleared")
        self.host.forget_queues()
        await self.bring_up(queues=(1,), depth=DEPTH, program_tables=False)
        self.check_admin("after CC.EN was set again", 2)
        await self.burst("after CC.EN was set again")

        self.info("hard reset at SQ 1 head %d", HEAD_BEFORE)
        await self.advance("before the second hard reset")
        ready_high = await self.hard_reset()
        self.check(not ready_high, f"ready asserted while rst_n was low: {sorted(ready_high)}")
        self.host.forget_queues()
        self.fw.stop()
        await self.bring_up(queues=(1,), depth=DEPTH, reload=True)
        self.check_admin("after the second hard reset", 2)
        await self.burst("after the second hard reset")
        self.sb.final_check()
