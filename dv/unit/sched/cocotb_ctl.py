"""Command splitter tests"""

import os
import random
import time

import cocotb
import pyuvm
from cocotb.clock import Clock
from pyuvm import uvm_test

from ctl_env import Knobs, SplitterEnv
from ctl_model import APPLY_CYCLES, Command, CheckError
from sched_types import (NS_INFO, OPC_COMPARE, OPC_DSM, OPC_FLUSH, OPC_READ, OPC_VERIFY,
                         OPC_WRITE, OPC_WRITE_ZEROES, ST_ABORT_REQ, ST_ABORT_SQ_DEL, ST_SUCCESS,
                         status_name)

# Sizes of the build, set by test_sched.py
QUEUES = int(os.environ.get("BNV_SCHED_QUEUES", "4"))
CONTEXTS = int(os.environ.get("BNV_SCHED_CONTEXTS", "8"))
SEED = int(os.environ.get("BNV_SEED", "1"))
RANDOM_SEEDS = int(os.environ.get("BNV_SCHED_SEEDS", "64"))
# Go on with the next seed after a mismatch, to count the seeds that fail
KEEP_GOING = os.environ.get("BNV_SCHED_KEEP_GOING") == "1"
RANDOM_COMMANDS = int(os.environ.get("BNV_SCHED_COMMANDS", "160"))
TAGS = 48
OPCODES = [OPC_READ, OPC_WRITE, OPC_COMPARE, OPC_VERIFY, OPC_WRITE_ZEROES, OPC_FLUSH, OPC_DSM]
OPCODE_WEIGHTS = [5, 5, 2, 3, 2, 2, 2]


def namespace(base, lbads4k=0, meta8=0, pi_type=0, drb=0, dulbe=0):
    return dict(nsze=1 << 32, base=base, lbads4k=lbads4k, meta8=meta8, ext_lba=0,
                pi_type=pi_type, pi_first=0, drb=drb, dulbe=dulbe)


def random_namespaces(rng):
    spaces = []
    for _ in range(4):
        spaces.append(dict(nsze=rng.randrange(1, 1 << 40), base=rng.randrange(1 << 33) * 8,
                           lbads4k=rng.randrange(2), meta8=rng.randrange(2),
                           ext_lba=rng.randrange(2), pi_type=rng.randrange(4),
                           pi_first=rng.randrange(2), drb=rng.randrange(3),
                           dulbe=int(rng.random() < 0.3)))
    return spaces


def make_command(tag, sqid, opcode, nsi, ns=0, slba=0, nlb=0, ns_all=0, **fields):
    cmd = dict(tag=tag, sqid=sqid, opcode=opcode, ns=ns, ns_all=ns_all, ns_epoch=0, slba=slba,
               nlb=nlb, fua=0, deac=0, pract=0, prchk=0, eilbrt=0, elbat=0, elbatm=0, dsm_nr=0,
               dsm_ad=0, dsm_idw=0, dsm_idr=0)
    cmd.update(fields)
    return Command(cmd, dict(nsi))


def random_command(rng, tag, sqid, spaces):
    opcode = rng.choices(OPCODES, OPCODE_WEIGHTS)[0]
    ns = rng.randrange(len(spaces))
    nsi = spaces[ns]
    if opcode == OPC_FLUSH:
        if rng.random() < 0.3:
            return make_command(tag, sqid, opcode, NS_INFO.unpack(0), ns_all=1,
                                ns_epoch=rng.randrange(1 << 13))
        return make_command(tag, sqid, opcode, nsi, ns=ns, ns_epoch=rng.randrange(1 << 13))
    if opcode == OPC_DSM:
        return make_command(tag, sqid, opcode, nsi, ns=ns, ns_epoch=rng.randrange(1 << 13),
                            dsm_nr=rng.randrange(256), dsm_ad=rng.randrange(2),
                            dsm_idw=rng.randrange(2), dsm_idr=rng.randrange(2))
    limit = rng.choice([7, 7, 24, 64, 200]) if not nsi["lbads4k"] else rng.choice([0, 3, 9, 20])
    return make_command(tag, sqid, opcode, nsi, ns=ns, slba=rng.randrange(1 << 30),
                        nlb=rng.randrange(limit + 1), ns_epoch=rng.randrange(1 << 13),
                        fua=rng.randrange(2), deac=rng.randrange(2) if opcode == OPC_WRITE_ZEROES
                        else 0, pract=rng.randrange(2), prchk=rng.randrange(8),
                        eilbrt=rng.getrandbits(32), elbat=rng.getrandbits(16),
                        elbatm=rng.getrandbits(16))


class CtlTest(uvm_test):
    """Clock, reset, the body and the final drain checks."""

    def build_phase(self):
        self.failure = None

    async def run_phase(self):
        self.raise_objection()
        try:
            dut = cocotb.top
            # Hold reset from the first edge, so that the assertions see no random state
            dut.rst_n.value = 0
            cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
            await self.body(dut)
        except Exception as error:
            self.failure = error
            self.logger.exception("test body failed")
        finally:
            self.drop_objection()

    def check_phase(self):
        if self.failure is not None:
            raise self.failure

    async def body(self, dut):
        raise NotImplementedError

    def new_env(self, dut, knobs, seed):
        return SplitterEnv(dut, CONTEXTS, QUEUES, knobs, seed)

    async def drain(self, env, limit=20000, commands=()):
        env.controller = None
        env.done_ready_force = None
        env.unit_ready_force = None
        env.knobs.done_hold = 0
        env.knobs.unit_hold = 0
        await env.run_until(lambda: env.idle() and all(c.end_cycle is not None for c in commands),
                            limit, "drain of every command")
        assert not env.model.dsm_jobs, f"DSM requests without a job: {env.model.dsm_jobs}"
        await env.run_until(lambda: int(env.dut.o_idle.value), 50, "o_idle after the drain")


def scripted_source(commands):
    """Offer the listed commands in order, each from its cycle on."""
    queue = list(commands)

    def source(cycle):
        if queue and queue[0][0] <= cycle:
            return queue.pop(0)[1]
        return None
    return source


def one_unit(tag, sqid, opcode, glba_offset=0):
    nsi = namespace(base=0x1000)
    return make_command(tag, sqid, opcode, nsi, ns=1, slba=glba_offset, nlb=3)


async def last_unit_end_full(test, dut, cancel_with_deletion):
    """Two cancelled ends and a held end wait while a one-unit command is split."""
    log = test.logger.info
    knobs = Knobs(unit_ready=100, bind=100, lookup_max=1, fin_min=2, fin_max=4, fin_error=0,
                  noslot=0, done_ready=100)
    env = test.new_env(dut, knobs, SEED)
    await env.reset()
    env.done_ready_force = 0

    # End a Write and hold its end on o_done
    first = one_unit(1, 2, OPC_WRITE)
    env.source = scripted_source([(0, first)])
    await env.run_until(lambda: first.end_seen is not None, 200, "the first command's end")
    log(f"cycle {env.cycle}: end of {first} held on o_done")

    # Hold the unit port, so that the next command's unit waits unsplit
    env.unit_ready_force = 0
    second = one_unit(2, 1, OPC_VERIFY, 8)
    third = one_unit(3, 1, OPC_READ, 16)
    env.source = scripted_source([(0, second), (0, third)])
    await env.run_until(lambda: second.take_cycle is not None and env.unit_prev is not None,
                        100, "the second command's unit on o_unit")
    await env.run_until(lambda: third.offer_cycle is not None, 20, "the third command on disp")
    await env.run(3)
    if cancel_with_deletion:
        log(f"cycle {env.cycle + 1}: SQ 1 deleted with a unit of {second} offered and {third} "
            f"on disp")
        env.delete_sq(1, ST_ABORT_SQ_DEL)
        await env.run_until(lambda: third.take_cycle is not None, 20, "the third command's take")
    else:
        log(f"cycle {env.cycle + 1}: Abort of tag 2 with its unit offered")
        env.abort(2, ST_ABORT_REQ)
        await env.run(4)
        await env.run_until(lambda: third.take_cycle is not None and env.unit_prev is not None,
                            50, "the third command's unit on o_unit")
        log(f"cycle {env.cycle + 1}: Abort of tag 3 with its unit offered")
        env.abort(3, ST_ABORT_REQ)
    await env.run(6)
    assert not second.unit_takes and not third.unit_takes, "a cancelled command's unit was taken"

    # Split a one-unit Verify with the unit port open while the ends wait
    last = one_unit(4, 2, OPC_VERIFY, 24)
    env.unit_ready_force = 1
    env.source = scripted_source([(0, last)])
    await env.run_until(lambda: last.take_cycle is not None, 50, "the Verify's dispatch")
    log(f"cycle {last.take_cycle}: {last} taken, o_done held")
    await env.run(60)
    taken = list(last.unit_takes)
    log(f"cycle {env.cycle}: unit taken in cycles {taken} while o_done was held")

    # Release the done port and let every command end
    release = env.cycle + 1
    env.done_ready_force = None
    await test.drain(env, 2000, [first, second, third, last])
    assert len(last.unit_takes) == 1, f"Verify unit taken {len(last.unit_takes)} times"
    assert last.end_seen > max(release, last.fins[0]), \
        f"Verify ended in cycle {last.end_seen}, done port released in cycle {release}"
    for command, status in ((first, ST_SUCCESS), (second, None), (third, None),
                            (last, ST_SUCCESS)):
        assert command.end_cycle is not None, f"{command} did not end"
        if status is not None:
            assert command.end_status == status, \
                f"{command} ended with {status_name(command.end_status)}"
    cancel_status = ST_ABORT_SQ_DEL if cancel_with_deletion else ST_ABORT_REQ
    for command in (second, third):
        assert command.end_status == cancel_status, \
            f"{command} ended with {status_name(command.end_status)}"
    ends = [c.tag for c in env.model.ended]
    assert sorted(ends) == [1, 2, 3, 4], f"command ends {ends}"
    log(f"Verify unit taken once in cycle {last.unit_takes[0]}, finished in cycle "
        f"{last.fins[0]}, ended in cycle {last.end_cycle}; ends in order {ends}")


@pyuvm.test()
class LastUnitEndFullDeletionTest(CtlTest):
    """A one-unit command's last unit while two SQ-deletion ends and a held end wait."""

    async def body(self, dut):
        await last_unit_end_full(self, dut, cancel_with_deletion=True)


@pyuvm.test()
class LastUnitEndFullAbortTest(CtlTest):
    """The same with two Aborts filling the ends."""

    async def body(self, dut):
        await last_unit_end_full(self, dut, cancel_with_deletion=False)


@pyuvm.test()
class SplitTest(CtlTest):
    """Unit boundaries of hand-worked commands."""

    async def body(self, dut):
        small = namespace(base=0x2000)
        large = namespace(base=0x300, lbads4k=1, meta8=1, pi_type=1)
        cases = [
            (make_command(1, 1, OPC_READ, small, slba=5, nlb=19), [3, 8, 8, 1]),
            (make_command(2, 2, OPC_WRITE, small, slba=8, nlb=7), [8]),
            (make_command(3, 3, OPC_WRITE_ZEROES, small, slba=15, nlb=1, deac=1), [1, 1]),
            (make_command(4, 1, OPC_VERIFY, large, slba=7, nlb=3, eilbrt=100), [1, 1, 1, 1]),
            (make_command(5, 2, OPC_COMPARE, small, slba=0, nlb=0), [1]),
            (make_command(6, 3, OPC_FLUSH, NS_INFO.unpack(0), ns_all=1), [None]),
            (make_command(7, 1, OPC_DSM, small, dsm_nr=4, dsm_ad=1), [0]),
        ]
        knobs = Knobs(fin_error=0, noslot=0)
        env = self.new_env(dut, knobs, SEED)
        await env.reset()
        env.source = scripted_source([(0, command) for command, _ in cases])
        await self.drain(env, 5000, [command for command, _ in cases])
        for command, blocks in cases:
            assert [u.get("nblocks") for u in command.units] == blocks, \
                f"model splits {command} into {[u.get('nblocks') for u in command.units]}"
            assert len(command.unit_takes) == len(blocks) and command.end_status == ST_SUCCESS, \
                f"{command} ended with {status_name(command.end_status)}"
        reftags = [u["reftag"] for u in cases[3][0].units]
        assert reftags == [100, 101, 102, 103], f"reference tags {reftags}"
        self.logger.info(f"{len(cases)} commands split as worked out, "
                         f"{env.model.counts['units']} units")


async def head_cancel_timing(test, dut, by_sq):
    """Watch o_head_cancel around a cancel of a command whose unit waits at the ring head."""
    log = test.logger.info
    knobs = Knobs(unit_ready=100, bind=0, lookup_max=0, fin_error=0, noslot=0, done_ready=100)
    env = test.new_env(dut, knobs, SEED)
    await env.reset()
    command = make_command(5, 2, OPC_READ, namespace(base=0x4000), ns=1, slba=0, nlb=31)
    env.source = scripted_source([(0, command)])
    await env.run_until(lambda: env.ring and env.ring[0]["due"] < env.cycle, 100,
                        "a unit at the ring head")
    await env.run(2)
    start = env.cycle + 1
    if by_sq:
        env.delete_sq(2, ST_ABORT_SQ_DEL)
    else:
        env.abort(5, ST_ABORT_REQ)
    seen = []
    for _ in range(4):
        await env.step()
        seen.append(int(dut.o_head_cancel.value))
    kind = "SQ deletion" if by_sq else "Abort"
    log(f"{kind} in cycle {start}: o_head_cancel in cycles {start} to {start + 3} is {seen}")
    assert seen[APPLY_CYCLES:] == [1, 1], f"o_head_cancel {seen} after the {kind}"
    env.knobs.bind = 100
    await test.drain(env, 2000, [command])
    assert command.end_status == (ST_ABORT_SQ_DEL if by_sq else ST_ABORT_REQ), \
        f"{command} ended with {status_name(command.end_status)}"
    assert not command.binds, f"{command} bound a unit after the {kind}"


@pyuvm.test()
class HeadCancelAbortTest(CtlTest):
    """o_head_cancel rises in the cycle an Abort is applied."""

    async def body(self, dut):
        await head_cancel_timing(self, dut, by_sq=False)


@pyuvm.test()
class HeadCancelDeletionTest(CtlTest):
    """o_head_cancel rises in the cycle an SQ deletion is applied."""

    async def body(self, dut):
        await head_cancel_timing(self, dut, by_sq=True)


class RandomTraffic:
    """Random dispatch, Aborts and SQ deletions for one seed."""

    def __init__(self, env, rng, commands):
        self.env = env
        self.rng = rng
        self.spaces = random_namespaces(rng)
        self.left = commands
        self.commands = []
        self.disp_rate = rng.choice([30, 60, 100])
        self.abort_rate = rng.choice([0, 1, 3, 6])
        self.delete_rate = rng.choice([0, 0.3, 1, 2])
        self.drain_until = {}
        self.enable_at = {}
        self.delayed = []

    def free_tags(self):
        used = {c.tag for c in self.env.model.live.values()}
        used |= {r["tag"] for r in self.env.model.requests}
        used |= {r["tag"] for r in self.env.cancel_queue if not r["by_sq"]}
        if self.env.offer is not None:
            used.add(self.env.offer.tag)
        return [t for t in range(TAGS) if t not in used]

    def source(self, cycle):
        if not self.left or self.rng.randrange(100) >= self.disp_rate:
            return None
        tags = self.free_tags()
        queues = [q for q in range(1, QUEUES)
                  if self.env.sq_bits[q] or self.drain_until.get(q, 0) >= cycle]
        if not tags or not queues:
            return None
        self.left -= 1
        command = random_command(self.rng, self.rng.choice(tags), self.rng.choice(queues),
                                 self.spaces)
        self.commands.append(command)
        return command

    def controller(self, cycle):
        env = self.env
        model = env.model
        rng = self.rng

        # Send deletion requests that follow their enable drop
        for entry in list(self.delayed):
            if entry[0] <= cycle:
                self.delayed.remove(entry)
                env.cancel(dict(by_sq=1, tag=0, sqid=entry[1], status=ST_ABORT_SQ_DEL))

        # Abort one command at a time, only of an enabled SQ
        quiet = not model.requests and not env.cancel_queue
        if quiet and rng.random() * 100 < self.abort_rate:
            live = [c for c in model.live.values() if env.sq_bits[c.sqid]]
            pick = rng.random()
            target = None
            if pick < 0.5 and live:
                target = rng.choice(live).tag
            elif pick < 0.75 and env.offer is not None and env.sq_bits[env.offer.sqid]:
                target = env.offer.tag
            elif pick >= 0.75:
                target = rng.randrange(TAGS)
                if any(c.tag == target and not env.sq_bits[c.sqid] for c in model.live.values()):
                    target = None
                if env.offer is not None and env.offer.tag == target and \
                        not env.sq_bits[env.offer.sqid]:
                    target = None
            if target is not None:
                env.abort(target, ST_ABORT_REQ)
                return

        # Delete an SQ, sometimes dropping its enable a few cycles ahead of the request
        if quiet and not self.delayed and rng.random() * 100 < self.delete_rate:
            queues = [q for q in range(1, QUEUES) if env.sq_bits[q]]
            if queues:
                sqid = rng.choice(queues)
                lead = rng.choice([0, 0, 1, 2, 3])
                if lead:
                    env.disable_sq(sqid)
                    self.delayed.append((cycle + lead, sqid))
                else:
                    env.delete_sq(sqid, ST_ABORT_SQ_DEL)
                self.drain_until[sqid] = cycle + rng.randrange(40)
                self.enable_at.pop(sqid, None)
                return

        # Repeat a deletion now and then while the SQ stays disabled
        disabled = [q for q in range(1, QUEUES) if not env.sq_bits[q]]
        if quiet and disabled and rng.random() < 0.005:
            env.cancel(dict(by_sq=1, tag=0, sqid=rng.choice(disabled), status=ST_ABORT_SQ_DEL))
            return

        # Enable an SQ again once every command of it has ended
        for sqid in disabled:
            if self.drain_until.get(sqid, 0) >= cycle or any(e[1] == sqid for e in self.delayed):
                continue
            busy = any(c.sqid == sqid for c in model.live.values()) or \
                (env.offer is not None and env.offer.sqid == sqid)
            if busy:
                self.enable_at.pop(sqid, None)
                continue
            due = self.enable_at.setdefault(sqid, cycle + rng.randrange(1, 20))
            if due <= cycle:
                del self.enable_at[sqid]
                env.enable_sq(sqid)


def random_knobs(rng):
    return Knobs(ring_depth=rng.choice([1, 2, 4, 8, 16]), slots=rng.choice([2, 4, 8, 16]),
                 lookup_max=rng.choice([0, 2, 8]), unit_ready=rng.choice([30, 60, 90, 100]),
                 bind=rng.choice([20, 50, 90]), noslot=rng.choice([0, 5, 20]),
                 fin_min=1, fin_max=rng.choice([2, 10, 40]), fin_error=rng.choice([0, 2, 8]),
                 dsm_fail=10, dsm_ready=rng.choice([30, 100]),
                 done_ready=rng.choice([20, 60, 100]), done_hold=rng.choice([0, 0, 80, 400]),
                 unit_hold=rng.choice([0, 40]))


@pyuvm.test()
class RandomTest(CtlTest):
    """Random traffic from many seeds, each from a reset, against the model."""

    async def body(self, dut):
        totals = {}
        failures = []
        cycles = 0
        start = time.monotonic()
        listed = os.environ.get("BNV_SCHED_SEED_LIST")
        seeds = [int(x) for x in listed.split(",")] if listed else \
            [SEED * 1000 + index for index in range(RANDOM_SEEDS)]
        for seed in seeds:
            rng = random.Random(seed)
            knobs = random_knobs(rng)
            env = self.new_env(dut, knobs, seed)
            traffic = RandomTraffic(env, rng, RANDOM_COMMANDS)
            env.source = traffic.source
            env.controller = traffic.controller
            try:
                await env.reset()
                await env.run_until(lambda: not traffic.left, 200 * RANDOM_COMMANDS,
                                    "dispatch of every command")
                await self.drain(env)
                ended = len(env.model.ended)
                assert ended == len(traffic.commands), \
                    f"{len(traffic.commands)} commands dispatched, {ended} ended"
            except CheckError as error:
                if not KEEP_GOING:
                    raise CheckError(f"seed {seed}: {error}") from None
                self.logger.error(f"seed {seed}: {error}")
                failures.append(seed)
                continue
            counts = env.model.counts
            for key, value in list(counts.items()) + list(env.stats.items()):
                totals[key] = totals.get(key, 0) + value
            cycles += env.cycle
            self.logger.info(f"seed {seed}: {counts['commands']} commands, {counts['units']} "
                             f"units, {env.cycle} cycles, aborts {counts['aborts']} "
                             f"(done {counts['aborts_done']}), deletions {counts['deletions']}, "
                             f"head drops {counts['drops']}, errors {counts['errors']}, "
                             f"o_done held {env.stats['done_hold_cycles']} cycles")
        self.logger.info(f"{len(seeds)} seeds, {cycles} cycles in "
                         f"{time.monotonic() - start:.1f} s: {totals}")

        assert not failures, f"{len(failures)} of {len(seeds)} seeds failed: {failures}"

        # Check that the traffic reached every kind of event
        for key in ("aborts_done", "aborts_started", "aborts_absent", "deletions", "sq_cancels",
                    "take_cancels", "drops", "errors", "dsm", "unit_drops"):
            assert totals.get(key, 0) > 0, f"no {key} in the random traffic: {totals}"
