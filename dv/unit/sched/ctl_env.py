"""Command splitter partners: dispatch source, done sink, lookahead and slot side"""

import random
from collections import deque
from dataclasses import dataclass

from cocotb.triggers import FallingEdge, Timer

from ctl_model import CheckError, SplitterModel
from sched_types import (CANCEL_REQ, CLS_COMPARE, CLS_DSM, CLS_READ, CLS_VERIFY, CTRL, DISP,
                         DONE, DSM_JOB, FIN, NUM_QUEUES, SLOT, ST_COMPARE_FAILURE,
                         ST_DATA_XFER_ERROR, ST_DEALLOCATED, ST_DSM_CONFLICT, ST_DSM_READ_ONLY,
                         ST_DSM_SIZE_LIMIT, ST_GUARD_ERROR, ST_INTERNAL_ERROR, ST_SUCCESS,
                         ST_UNRECOVERED_READ, ST_WRITE_FAULT, UNIT, pack_disp, unpack_unit)

UNIT_ERRORS = [ST_UNRECOVERED_READ, ST_WRITE_FAULT, ST_INTERNAL_ERROR, ST_DATA_XFER_ERROR,
               ST_GUARD_ERROR, ST_COMPARE_FAILURE]
DSM_ERRORS = [ST_DSM_CONFLICT, ST_DSM_READ_ONLY, ST_DSM_SIZE_LIMIT]
LOOKUP_CLASSES = (CLS_READ, CLS_VERIFY, CLS_COMPARE)


@dataclass
class Knobs:
    """Partner behaviour, rates in percent"""

    ring_depth: int = 8
    slots: int = 8
    lookup_max: int = 6
    unit_ready: int = 70
    bind: int = 60
    noslot: int = 5
    fin_min: int = 1
    fin_max: int = 30
    fin_error: int = 3
    dsm_fail: int = 10
    dsm_ready: int = 60
    done_ready: int = 70
    # Longest low stretch of i_done_ready and i_unit_ready, 0 for none
    done_hold: int = 0
    unit_hold: int = 0


class SplitterEnv:
    """Drives every input of tb_sched_ctl once a cycle and feeds the model."""

    def __init__(self, dut, contexts, queues, knobs, seed):
        self.dut = dut
        self.contexts = contexts

        # Check the packed layouts against the port widths
        for name, kind in (("i_disp", DISP), ("o_unit", UNIT), ("o_done", DONE),
                           ("i_fin_slot", FIN), ("i_cancel", CANCEL_REQ), ("o_dsm", DSM_JOB),
                           ("i_dsm_req", SLOT), ("i_ctrl", CTRL)):
            width = len(getattr(dut, name))
            if width != kind.width:
                raise CheckError(f"{name} is {width} bits, the bench packs {kind.width}")
        self.queues = queues
        self.knobs = knobs
        self.rng = random.Random(seed)
        self.model = SplitterModel(contexts, log=dut._log.info)
        self.cycle = 0
        self.source = None
        self.controller = None
        self.done_ready_force = None
        self.unit_ready_force = None
        self.sq_bits = [1 if q < queues else 0 for q in range(NUM_QUEUES)]
        self.pending_enable = []
        self.cancel_queue = deque()
        self.done_hold_left = 0
        self.unit_hold_left = 0
        self.offer = None
        self.ring = deque()
        self.free_slots = list(range(knobs.slots))
        self.generation = [0] * 128
        self.fin_slot_pending = []
        self.fin_none_pending = []
        self.fin_slot_offer = None
        self.fin_none_offer = None
        self.dsm_pending = []
        self.dsm_offer = None
        self.dsm_waiting = {}
        self.unit_prev = None
        self.done_prev = None
        self.dsm_prev = None
        self.request_now = None
        self.stats = dict(unit_offer_cycles=0, done_hold_cycles=0, unit_drops=0)

    def chance(self, percent):
        return self.rng.randrange(100) < percent

    # Stimulus from the tests
    def cancel(self, request):
        self.cancel_queue.append(request)

    def abort(self, tag, status):
        self.cancel(dict(by_sq=0, tag=tag, sqid=0, status=status))

    def delete_sq(self, sqid, status):
        self.sq_bits[sqid] = 0
        self.cancel(dict(by_sq=1, tag=0, sqid=sqid, status=status))

    def disable_sq(self, sqid):
        self.sq_bits[sqid] = 0

    def enable_sq(self, sqid):
        self.pending_enable.append(sqid)

    def idle(self):
        """Nothing in flight on any port of the bench."""
        return (not self.model.live and self.offer is None and not self.ring
                and not self.fin_slot_pending and not self.fin_none_pending
                and self.fin_slot_offer is None and self.fin_none_offer is None
                and not self.dsm_pending and self.dsm_offer is None and not self.dsm_waiting
                and not self.cancel_queue and not self.model.requests
                and not self.model.deletions)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        if not condition():
            live = list(self.model.live.values())[:6]
            raise CheckError(f"cycle {self.cycle}: {what} not reached in {limit} cycles; live "
                             f"{live}, ring {len(self.ring)}, on disp {self.offer}")

    async def reset(self, cycles=4):
        dut = self.dut
        dut.i_ctrl.value = CTRL.pack(enable=1, ready=1)
        for index in range(cycles):
            await FallingEdge(dut.clk)
            self.cycle += 1
            dut.rst_n.value = 0
            for name in ("i_disp_valid", "i_fin_slot_valid", "i_fin_none_valid",
                         "i_cancel_valid", "i_bind_valid", "i_dsm_req_valid"):
                getattr(dut, name).value = 0
            for name in ("i_done_ready", "i_unit_ready", "i_dsm_ready"):
                getattr(dut, name).value = self.rng.randrange(2)
            dut.i_sq_enabled.value = sum(bit << q for q, bit in enumerate(self.sq_bits))
            await Timer(1, unit="ns")
            # The first reset cycle can still show a registered valid from before. The
            # scheduler's ports carry the ready rule, and o_disp_ready reaches them gated
            if index == 0:
                continue
            for name in ("o_fin_slot_ready", "o_fin_none_ready",
                         "o_dsm_req_ready", "o_unit_valid", "o_done_valid", "o_dsm_valid",
                         "o_cancel_rsp_valid"):
                if int(getattr(dut, name).value):
                    raise CheckError(f"cycle {self.cycle}: {name} high in reset cycle {index + 1}")

    # One bench cycle
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.cycle += 1
        cycle = self.cycle
        dut.rst_n.value = 1
        if self.controller is not None:
            self.controller(cycle)
        self.drive_sources(cycle)
        await Timer(1, unit="ns")
        self.drive_head(cycle)
        await Timer(1, unit="ns")
        self.sample(cycle)

    def drive_sources(self, cycle):
        dut = self.dut
        knobs = self.knobs

        # Offer a command
        if self.offer is None and self.source is not None:
            self.offer = self.source(cycle)
            if self.offer is not None:
                self.model.offer(self.offer, cycle)
        dut.i_disp_valid.value = int(self.offer is not None)
        if self.offer is not None:
            dut.i_disp.value = pack_disp(self.offer.cmd, self.offer.nsi)

        # Pick the done and unit readies
        if self.done_hold_left:
            self.done_hold_left -= 1
            done_ready = 0
        else:
            if knobs.done_hold and self.chance(1):
                self.done_hold_left = self.rng.randrange(knobs.done_hold // 4, knobs.done_hold)
            done_ready = int(self.chance(knobs.done_ready))
        if self.done_ready_force is not None:
            done_ready = self.done_ready_force
        dut.i_done_ready.value = done_ready
        if self.unit_hold_left:
            self.unit_hold_left -= 1
            unit_ready = 0
        else:
            if knobs.unit_hold and self.chance(1):
                self.unit_hold_left = self.rng.randrange(knobs.unit_hold // 4, knobs.unit_hold)
            unit_ready = int(self.chance(knobs.unit_ready))
        if len(self.ring) >= knobs.ring_depth:
            unit_ready = 0
        if self.unit_ready_force is not None:
            unit_ready = self.unit_ready_force
        dut.i_unit_ready.value = unit_ready

        # Offer finishes, in any order once due
        self.fin_slot_offer = self.pick_fin(self.fin_slot_pending, self.fin_slot_offer, cycle)
        self.fin_none_offer = self.pick_fin(self.fin_none_pending, self.fin_none_offer, cycle)
        for name, offer in (("fin_slot", self.fin_slot_offer), ("fin_none", self.fin_none_offer)):
            getattr(dut, f"i_{name}_valid").value = int(offer is not None)
            if offer is not None:
                getattr(dut, f"i_{name}").value = FIN.pack(ctx=offer["rec"]["ctx"],
                                                           status=offer["status"])

        # Send a cancel request with the SQ enables of this cycle
        for sqid in self.pending_enable:
            self.sq_bits[sqid] = 1
            self.model.sq_enabled(sqid)
        self.pending_enable = []
        request = self.cancel_queue.popleft() if self.cancel_queue else None
        dut.i_cancel_valid.value = int(request is not None)
        if request is not None:
            dut.i_cancel.value = CANCEL_REQ.pack(request)
        self.request_now = request
        dut.i_sq_enabled.value = sum(bit << q for q, bit in enumerate(self.sq_bits))
        self.sq_now = list(self.sq_bits)

        # Offer Dataset Management requests
        if self.dsm_offer is None:
            due = [item for item in self.dsm_pending if item["due"] <= cycle]
            if due:
                self.dsm_offer = due[0]
                self.dsm_pending.remove(due[0])
        dut.i_dsm_req_valid.value = int(self.dsm_offer is not None)
        if self.dsm_offer is not None:
            dut.i_dsm_req.value = SLOT.pack(slot=self.dsm_offer["slot"], gen=self.dsm_offer["gen"])
            dut.i_dsm_req_ctx.value = self.dsm_offer["rec"]["ctx"]
        dut.i_dsm_ready.value = int(self.chance(knobs.dsm_ready))

        # Show the ring head
        dut.i_bind_valid.value = 0
        head = self.ring[0] if self.ring else None
        dut.i_head_ctx.value = head["ctx"] if head else 0
        dut.i_head_sqid.value = head["sqid"] if head else 0
        dut.i_head_epoch.value = head["epoch"] if head else 0

    def pick_fin(self, pending, offer, cycle):
        if offer is not None:
            return offer
        due = [item for item in pending if item["due"] <= cycle]
        if not due:
            return None
        item = self.rng.choice(due)
        pending.remove(item)
        command = item["rec"]["command"]
        self.model.fin_offered(command, item["status"], cycle)
        return item

    def schedule_fin(self, pending, rec, status, cycle):
        delay = self.rng.randint(self.knobs.fin_min, self.knobs.fin_max)
        pending.append(dict(rec=rec, status=status, due=cycle + delay))

    def drive_head(self, cycle):
        if not self.ring:
            return
        dut = self.dut
        knobs = self.knobs
        rec = self.ring[0]
        command = rec["command"]
        cancel = int(dut.o_head_cancel.value)
        self.model.head_check(command, rec["index"], cancel, cycle)
        if rec["due"] > cycle:
            return

        # Drop a cancelled head unit without a slot
        if cancel:
            self.ring.popleft()
            self.schedule_fin(self.fin_none_pending, rec, ST_SUCCESS, cycle)
            return
        if not self.chance(knobs.bind):
            return

        # End a lookup unit without a slot: all blocks deallocated, or DULBE
        if command.cls in LOOKUP_CLASSES and self.chance(knobs.noslot):
            if command.nsi["dulbe"]:
                status = ST_DEALLOCATED
            elif command.cls == CLS_VERIFY:
                status = ST_SUCCESS
            else:
                status = None
            if status is not None:
                self.ring.popleft()
                self.schedule_fin(self.fin_none_pending, rec, status, cycle)
                return
        if not self.free_slots:
            return

        # Bind the head unit to a slot
        dut.i_bind_valid.value = 1
        dut.i_bind_ctx.value = rec["ctx"]
        self.ring.popleft()
        self.model.bound(command, rec["index"], cycle)
        slot = self.free_slots.pop(self.rng.randrange(len(self.free_slots)))
        rec["slot"] = slot
        rec["gen"] = self.generation[slot]
        if command.cls == CLS_DSM and not self.chance(knobs.dsm_fail):
            self.dsm_pending.append(dict(rec=rec, slot=slot, gen=rec["gen"],
                                         due=cycle + self.rng.randint(1, 10)))
        elif command.cls == CLS_DSM:
            self.schedule_fin(self.fin_slot_pending, rec, ST_DATA_XFER_ERROR, cycle)
        else:
            self.schedule_fin(self.fin_slot_pending, rec, self.unit_status(UNIT_ERRORS), cycle)

    def unit_status(self, errors):
        if self.chance(self.knobs.fin_error):
            return self.rng.choice(errors)
        return ST_SUCCESS

    def free_slot(self, rec):
        slot = rec["slot"]
        self.generation[slot] = (self.generation[slot] + 1) % 16
        self.free_slots.append(slot)

    def sample(self, cycle):
        dut = self.dut
        model = self.model
        disp_ready = int(dut.o_disp_ready.value)
        done_valid = int(dut.o_done_valid.value)
        done_ready = int(dut.i_done_ready.value)
        unit_valid = int(dut.o_unit_valid.value)
        unit_ready = int(dut.i_unit_ready.value)
        dsm_valid = int(dut.o_dsm_valid.value)
        dsm_ready = int(dut.i_dsm_ready.value)
        done_word = int(dut.o_done.value) if done_valid else None
        unit_word = int(dut.o_unit.value) if unit_valid else None
        dsm_word = int(dut.o_dsm.value) if dsm_valid else None

        # Apply this cycle's cancel request after its binds
        if self.request_now is not None:
            model.cancel_request(self.request_now, cycle)

        # Check that offers hold until taken
        if self.done_prev is not None and done_word != self.done_prev:
            raise CheckError(f"cycle {cycle}: o_done offer {DONE.unpack(self.done_prev)} dropped "
                             f"or changed before it was taken")
        if self.dsm_prev is not None and dsm_word != self.dsm_prev:
            raise CheckError(f"cycle {cycle}: o_dsm offer {DSM_JOB.unpack(self.dsm_prev)} "
                             f"dropped or changed before it was taken")
        if self.unit_prev is not None and unit_word != self.unit_prev[0]:
            command = self.unit_prev[1]
            if not model.unit_drop_allowed(command, cycle):
                seen = "dropped" if unit_word is None else "changed"
                raise CheckError(f"cycle {cycle}: o_unit offer of cycle {cycle - 1} "
                                 f"({command}, first block "
                                 f"{unpack_unit(self.unit_prev[0])['first_block']}) {seen} "
                                 f"before it was taken, with no cancel or error")
            self.stats["unit_drops"] += 1
        if done_valid and self.done_prev is None:
            model.end_offered(DONE.unpack(done_word), cycle)
        self.done_prev = done_word if done_valid and not done_ready else None
        self.dsm_prev = dsm_word if dsm_valid and not dsm_ready else None
        self.unit_prev = None
        if unit_valid:
            self.stats["unit_offer_cycles"] += 1
        if unit_valid and not unit_ready:
            unit = unpack_unit(unit_word)
            self.unit_prev = (unit_word, model.live.get(unit["tag"]))
        if done_valid and not done_ready:
            self.stats["done_hold_cycles"] += 1

        # Check o_idle while a command is held
        if any(c.take_cycle < cycle for c in model.live.values()) and int(dut.o_idle.value):
            raise CheckError(f"cycle {cycle}: o_idle high with {list(model.live.values())[0]} "
                             f"in progress")

        # Take a command end
        if done_valid and done_ready:
            model.done(DONE.unpack(done_word), cycle)

        # Take a command
        if self.offer is not None and disp_ready:
            model.disp_taken(self.offer, cycle, self.sq_now[self.offer.sqid])
            self.offer = None

        # Take a unit into the ring
        if unit_valid and unit_ready:
            unit = unpack_unit(unit_word)
            command, index = model.unit_taken(unit, cycle)
            due = cycle + 1 + self.rng.randrange(self.knobs.lookup_max + 1)
            self.ring.append(dict(command=command, index=index, ctx=unit["ctx"],
                                  sqid=unit["sqid"], epoch=unit["epoch"], due=due))

        # Hand over finishes
        if self.fin_slot_offer is not None and int(dut.o_fin_slot_ready.value):
            rec = self.fin_slot_offer["rec"]
            model.finished(rec["command"], rec["index"], self.fin_slot_offer["status"], cycle)
            self.free_slot(rec)
            self.fin_slot_offer = None
        if self.fin_none_offer is not None and int(dut.o_fin_none_ready.value):
            rec = self.fin_none_offer["rec"]
            model.finished(rec["command"], rec["index"], self.fin_none_offer["status"], cycle)
            self.fin_none_offer = None

        # Hand over DSM requests and take jobs
        if self.dsm_offer is not None and int(dut.o_dsm_req_ready.value):
            rec = self.dsm_offer["rec"]
            model.dsm_requested(rec["command"], rec["slot"], rec["gen"], cycle)
            self.dsm_waiting[(rec["slot"], rec["gen"])] = rec
            self.dsm_offer = None
        if dsm_valid and dsm_ready:
            job = DSM_JOB.unpack(dsm_word)
            model.dsm_job(job, cycle)
            rec = self.dsm_waiting.pop((job["slot"], job["gen"]))
            self.schedule_fin(self.fin_slot_pending, rec, self.unit_status(DSM_ERRORS), cycle)

        # Decide the cancel requests registered in this cycle
        model.decide_requests(cycle)

        # Match Abort answers
        if int(dut.o_cancel_rsp_valid.value):
            model.cancel_answer(int(dut.o_cancel_rsp.value), cycle)
        model.missed_answers(cycle)
