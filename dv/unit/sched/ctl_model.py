"""Command splitter reference model"""

from sched_types import (CANCEL_ABSENT, CANCEL_DONE, CANCEL_NAMES, CANCEL_STARTED, CLS_DSM,
                         CLS_FLUSH, OPCODE_CLASS, OPCODE_NAMES, ST_ABORT_SQ_DEL, ST_SUCCESS,
                         status_name)

GLBA_MASK = (1 << 36) - 1
UNIT_BLOCKS = 8

# A request by tag is answered this many cycles after its pulse
CANCEL_RSP_CYCLES = 3

# A request is registered in the cycle after its pulse and applied in the next. A unit bound
# up to the registered cycle starts its command, and one bound from the applied cycle on is not
APPLY_CYCLES = 2


class CheckError(AssertionError):
    pass


def split_units(cmd, nsi):
    """Expected units of a command, each a dict of the unit fields that follow from it."""
    cls = OPCODE_CLASS[cmd["opcode"]]
    common = dict(tag=cmd["tag"], sqid=cmd["sqid"], cls=cls, ns=cmd["ns"])
    if cls == CLS_FLUSH:
        return [common]
    if cls == CLS_DSM:
        return [dict(common, first_block=0, nblocks=0)]
    count = cmd["nlb"] + 1
    start = (nsi["base"] + cmd["slba"]) & GLBA_MASK
    units = []
    offset = 0
    while offset < count:
        glba = (start + offset) & GLBA_MASK
        if nsi["lbads4k"]:
            blocks = 1
        else:
            blocks = min(UNIT_BLOCKS - glba % UNIT_BLOCKS, count - offset)
        units.append(dict(common, glba=glba, first_block=offset, nblocks=blocks,
                          fua=cmd["fua"], deac=cmd["deac"], lbads4k=nsi["lbads4k"],
                          meta8=nsi["meta8"], pi_type=nsi["pi_type"], prchk=cmd["prchk"],
                          pract=cmd["pract"], drb=nsi["drb"], dulbe=nsi["dulbe"],
                          reftag=(cmd["eilbrt"] + offset) & 0xFFFFFFFF, apptag=cmd["elbat"],
                          appmask=cmd["elbatm"]))
        offset += blocks
    return units


class Command:
    """One dispatched command and what the ports showed of it."""

    def __init__(self, cmd, nsi):
        self.cmd = cmd
        self.nsi = nsi
        self.tag = cmd["tag"]
        self.sqid = cmd["sqid"]
        self.cls = OPCODE_CLASS[cmd["opcode"]]
        self.units = split_units(cmd, nsi)
        self.offer_cycle = None
        self.take_cycle = None
        self.ctx = None
        self.epoch = None
        self.unit_takes = []
        self.fins = {}
        self.binds = []
        self.errors = []
        self.error_seen = None
        # Cancel in force from a cycle on, and cancels that may have applied
        self.cancel = None
        self.maybe = []
        self.kept_abort = None
        self.closed = False
        self.end_seen = None
        self.end_cycle = None
        self.end_status = None

    def __repr__(self):
        return (f"{OPCODE_NAMES[self.cmd['opcode']]} tag {self.tag} SQ {self.sqid} ctx {self.ctx} "
                f"({len(self.units)} units, {len(self.unit_takes)} taken, {len(self.fins)} "
                f"finished, {len(self.binds)} bound)")

    def history(self):
        cancel = self.cancel and f"{self.cancel['kind']} from cycle {self.cancel['applied']}"
        maybe = [f"{m['kind']} from cycle {m['applied']}" for m in self.maybe]
        return (f"offered in cycle {self.offer_cycle}, taken in cycle {self.take_cycle}, units "
                f"taken {self.unit_takes}, bound {self.binds}, finished {self.fins}, errors "
                f"{[status_name(e) for e in self.errors]}, cancel {cancel}, possible cancels "
                f"{maybe}, end offered in cycle {self.end_seen}")

    def cancelled_by(self, cycle):
        return self.cancel is not None and self.cancel["applied"] <= cycle

    def may_stop(self, cycle):
        """A cancel or an error lets the command end with units not split."""
        if self.cancelled_by(cycle):
            return True
        if any(m["applied"] <= cycle for m in self.maybe):
            return True
        return self.error_seen is not None and self.error_seen <= cycle

    def settled(self, cycle):
        """Whether the command's end can have been queued by a cycle."""
        if self.end_seen is not None and self.end_seen <= cycle:
            return True
        for index, take in enumerate(self.unit_takes):
            fin = self.fins.get(index)
            if take <= cycle and (fin is None or fin > cycle - 2):
                return False
        return len(self.unit_takes) == len(self.units) or self.may_stop(cycle)

    def started_by(self, cycle):
        return any(b <= cycle for b in self.binds)


class SplitterModel:
    """Scoreboard of commands, units, finishes, cancels and ends."""

    def __init__(self, contexts, log=None):
        self.contexts = contexts
        self.log = log or (lambda text: None)
        self.live = {}
        self.offered = None
        self.ended = []
        self.requests = []
        self.deletions = []
        self.armed = {}
        self.dsm_jobs = {}
        self.counts = dict(commands=0, units=0, ends=0, aborts=0, aborts_done=0,
                           aborts_started=0, aborts_absent=0, deletions=0, sq_cancels=0,
                           take_cancels=0, errors=0, drops=0, dsm=0, unit_drops=0)

    def fail(self, text):
        raise CheckError(text)

    # Dispatch
    def offer(self, command, cycle):
        self.offered = command
        if command.offer_cycle is None:
            command.offer_cycle = cycle

    def disp_taken(self, command, cycle, sq_enabled):
        held = [c for c in self.live.values() if c.end_seen is None]
        if len(held) >= self.contexts:
            self.fail(f"cycle {cycle}: {command} taken while {len(held)} commands hold all "
                      f"{self.contexts} contexts")
        command.take_cycle = cycle
        if command.kept_abort is not None:
            status, request = command.kept_abort
            command.cancel = dict(status=status, applied=max(cycle + 1, request + APPLY_CYCLES),
                                  kind="Abort")
        elif not sq_enabled:
            command.cancel = dict(status=ST_ABORT_SQ_DEL, applied=cycle + 1, kind="take")
            self.counts["take_cancels"] += 1
        self.live[command.tag] = command
        self.offered = None
        self.counts["commands"] += 1

    # Units
    def unit_taken(self, unit, cycle):
        command = self.live.get(unit["tag"])
        if command is None:
            self.fail(f"cycle {cycle}: unit of tag {unit['tag']} (ctx {unit['ctx']}, first block "
                      f"{unit['first_block']}) taken for no live command")
        if command.end_seen is not None:
            self.fail(f"cycle {cycle}: unit of {command} taken after its end was offered in "
                      f"cycle {command.end_seen}")
        if cycle <= command.take_cycle:
            self.fail(f"cycle {cycle}: unit of {command} taken in the cycle of its dispatch")
        index = len(command.unit_takes)
        for earlier, expect in enumerate(command.units[:index]):
            if expect.get("first_block") == unit["first_block"]:
                self.fail(f"cycle {cycle}: unit {earlier} (first block {unit['first_block']}) of "
                          f"{command} taken twice, first in cycle {command.unit_takes[earlier]}")
        if index >= len(command.units):
            self.fail(f"cycle {cycle}: unit {index} taken for {command}, which has "
                      f"{len(command.units)}")
        expect = command.units[index]
        wrong = {key: (unit[key], value) for key, value in expect.items() if unit[key] != value}
        if wrong:
            self.fail(f"cycle {cycle}: unit {index} of {command} has (seen, expected) {wrong}")

        # Check the context and the epoch
        if command.ctx is None:
            if unit["ctx"] >= self.contexts:
                self.fail(f"cycle {cycle}: {command} uses ctx {unit['ctx']} of {self.contexts}")
            for other in self.live.values():
                if other is not command and other.ctx == unit["ctx"] and other.end_seen is None:
                    self.fail(f"cycle {cycle}: {command} takes ctx {unit['ctx']}, which "
                              f"{other} still holds")
            command.ctx = unit["ctx"]
            command.epoch = unit["epoch"]
        elif (unit["ctx"], unit["epoch"]) != (command.ctx, command.epoch):
            self.fail(f"cycle {cycle}: unit {index} of {command} has ctx {unit['ctx']} epoch "
                      f"{unit['epoch']}, its first unit epoch {command.epoch}")

        # Check dispatch order: earlier commands are split out or stopped
        if command.closed:
            self.fail(f"cycle {cycle}: unit {index} of {command} taken after units of a later "
                      f"command")
        for other in self.live.values():
            if other.take_cycle < command.take_cycle and not other.closed and \
                    len(other.unit_takes) < len(other.units):
                if not other.may_stop(cycle):
                    self.fail(f"cycle {cycle}: unit {index} of {command} taken while {other}, "
                              f"dispatched earlier, has units left and no cancel or error")
                other.closed = True
        command.unit_takes.append(cycle)
        self.counts["units"] += 1
        return command, index

    def unit_drop_allowed(self, command, cycle):
        return command is not None and (command.may_stop(cycle) or self.abort_pending(command))

    def abort_pending(self, command):
        """An Abort or SQ deletion of the command is not decided, or its outcome is open."""
        if any(r["target"] is command and (not r["decided"] or r.get("open"))
               for r in self.requests):
            return True
        return any(command in d["commands"] for d in self.deletions)

    # Ring head
    def head_check(self, command, index, cancel, cycle):
        must = command.cancelled_by(cycle)
        may = must or command.may_stop(cycle) or self.abort_pending(command)
        if cancel and not may:
            self.fail(f"cycle {cycle}: o_head_cancel for unit {index} of {command}, which has "
                      f"no cancel and no error")
        if not cancel and must:
            cancel = command.cancel
            self.fail(f"cycle {cycle}: o_head_cancel low for unit {index} of {command}, "
                      f"cancelled ({cancel['kind']}) from cycle {cancel['applied']}")
        if cancel:
            self.counts["drops"] += 1

    def bound(self, command, index, cycle):
        command.binds.append(cycle)

    # Finishes
    def fin_offered(self, command, status, cycle):
        if status != ST_SUCCESS and command.error_seen is None:
            command.error_seen = cycle

    def finished(self, command, index, status, cycle):
        if command.tag not in self.live or index in command.fins:
            self.fail(f"cycle {cycle}: second finish of unit {index} of {command}")
        command.fins[index] = cycle
        if status != ST_SUCCESS:
            command.errors.append(status)
            self.counts["errors"] += 1

    # Dataset Management
    def dsm_requested(self, command, slot, gen, cycle):
        if (slot, gen) in self.dsm_jobs:
            self.fail(f"cycle {cycle}: bench sent two DSM requests for slot {slot} gen {gen}")
        self.dsm_jobs[(slot, gen)] = command

    def dsm_job(self, job, cycle):
        command = self.dsm_jobs.pop((job["slot"], job["gen"]), None)
        if command is None:
            self.fail(f"cycle {cycle}: DSM job for slot {job['slot']} gen {job['gen']}, which "
                      f"was not requested")
        cmd = command.cmd
        expect = dict(tag=cmd["tag"], nr=cmd["dsm_nr"], ad=cmd["dsm_ad"], idr=cmd["dsm_idr"],
                      idw=cmd["dsm_idw"], ns=cmd["ns"], nsi=command.nsi)
        wrong = {key: (job[key], value) for key, value in expect.items() if job[key] != value}
        if wrong:
            self.fail(f"cycle {cycle}: DSM job of {command} has (seen, expected) {wrong}")
        self.counts["dsm"] += 1
        return command

    # Cancel requests
    def sq_enabled(self, sqid):
        self.armed[sqid] = True

    def cancel_request(self, request, cycle):
        """Record a request in its pulse cycle, to be decided once its binds are known."""
        if request["by_sq"]:
            sqid = request["sqid"]
            if not self.armed.get(sqid, True):
                return
            self.armed[sqid] = False
            self.counts["deletions"] += 1
            commands = [c for c in self.live.values() if c.sqid == sqid]
            self.deletions.append(dict(cycle=cycle, sqid=sqid, status=request["status"],
                                       commands=commands))
            return
        self.counts["aborts"] += 1
        tag = request["tag"]
        entry = dict(cycle=cycle, tag=tag, target=None, status=request["status"], decided=False,
                     allowed={CANCEL_ABSENT})
        if self.offered is not None and self.offered.tag == tag:
            # Cancel a command on disp when it is taken, or as a context if taken now
            target = self.offered
            if target.kept_abort is not None:
                # Its end can be queued before this request applies, if it is taken now
                entry.update(target=target, allowed={CANCEL_STARTED, CANCEL_ABSENT},
                             decided=True)
            else:
                entry.update(target=target, allowed={CANCEL_DONE}, decided=True)
                target.kept_abort = (request["status"], cycle)
        elif tag in self.live:
            entry["target"] = self.live[tag]
        else:
            entry["decided"] = True
        self.requests.append(entry)

    def decide_requests(self, cycle):
        """Apply the requests registered in this cycle, after its binds and unit takes."""
        for entry in self.requests:
            if entry["decided"] or entry["cycle"] + APPLY_CYCLES - 1 != cycle:
                continue
            entry["decided"] = True
            command = entry["target"]
            entry["allowed"] = self.abort_answers(command, cycle + 1)
            if entry["allowed"] == {CANCEL_DONE}:
                command.cancel = dict(status=entry["status"], applied=cycle + 1, kind="Abort")
            else:
                entry["open"] = True
        for deletion in [d for d in self.deletions if d["cycle"] + APPLY_CYCLES - 1 == cycle]:
            self.deletions.remove(deletion)
            self.sq_deletion(deletion, cycle + 1)

    def abort_answers(self, command, apply):
        if command.end_seen is not None and command.end_seen <= apply:
            return {CANCEL_ABSENT}
        if command.started_by(apply - 1) or command.cancelled_by(apply):
            allowed = {CANCEL_STARTED}
        elif any(m["applied"] < apply for m in command.maybe):
            allowed = {CANCEL_STARTED, CANCEL_DONE}
        else:
            allowed = {CANCEL_DONE}
        if command.settled(apply):
            allowed.add(CANCEL_ABSENT)
        return allowed

    def sq_deletion(self, deletion, apply):
        for command in deletion["commands"]:
            if command.end_seen is not None and command.end_seen <= apply:
                continue
            if command.started_by(apply - 1) or command.cancelled_by(apply):
                continue
            cancel = dict(status=deletion["status"], applied=apply, kind="SQ deletion")
            if command.settled(apply) or command.maybe:
                command.maybe.append(cancel)
            else:
                command.cancel = cancel
                self.counts["sq_cancels"] += 1

    def cancel_answer(self, answer, cycle):
        due = [r for r in self.requests if r["cycle"] + CANCEL_RSP_CYCLES == cycle]
        if not due:
            self.fail(f"cycle {cycle}: cancel answer {CANCEL_NAMES.get(answer, answer)} with no "
                      f"request {CANCEL_RSP_CYCLES} cycles before")
        request = due[0]
        self.requests.remove(request)
        start = request["cycle"]
        command = request["target"]
        if answer not in request["allowed"]:
            names = " or ".join(sorted(CANCEL_NAMES[a] for a in request["allowed"]))
            self.fail(f"cycle {cycle}: Abort of {command or 'an absent tag'} in cycle {start} "
                      f"answered {CANCEL_NAMES.get(answer, answer)}, expected {names}; "
                      f"{command.history() if command else ''}")
        name = {CANCEL_DONE: "aborts_done", CANCEL_STARTED: "aborts_started",
                CANCEL_ABSENT: "aborts_absent"}[answer]
        self.counts[name] += 1
        if not request.get("open"):
            return
        if answer == CANCEL_DONE:
            apply = start + APPLY_CYCLES
            command.cancel = dict(status=request["status"], applied=apply, kind="Abort")
            command.maybe = [m for m in command.maybe if m["applied"] >= apply]
            late = [b for b in command.binds if b >= apply]
            if late:
                self.fail(f"cycle {cycle}: {command} answered CANCEL_DONE for the Abort of "
                          f"cycle {start} but bound a unit in cycle {late[0]}")
        if command.end_status is not None:
            self.check_status(command, command.end_status, command.end_cycle)

    def missed_answers(self, cycle):
        late = [r for r in self.requests if r["cycle"] + CANCEL_RSP_CYCLES < cycle]
        if late:
            self.fail(f"cycle {cycle}: no answer to the Abort of cycle {late[0]['cycle']}")

    # Command ends
    def allowed_status(self, command):
        if command.cancel is not None:
            return {command.cancel["status"]}
        allowed = set(command.errors) or {ST_SUCCESS}
        allowed |= {m["status"] for m in command.maybe}
        allowed |= {r["status"] for r in self.requests if r["target"] is command}
        allowed |= {d["status"] for d in self.deletions if command in d["commands"]}
        return allowed

    def check_status(self, command, status, cycle):
        allowed = self.allowed_status(command)
        if status not in allowed:
            names = ", ".join(sorted(status_name(s) for s in allowed))
            self.fail(f"cycle {cycle}: {command} ended with {status_name(status)}, expected "
                      f"{names}")

    def end_offered(self, done, cycle):
        """First cycle of an o_done offer."""
        command = self.live.get(done["tag"])
        if command is None or command.end_seen is not None:
            self.fail(f"cycle {cycle}: o_done for tag {done['tag']} "
                      f"({status_name(done['status'])}), which has no live command without an end")
        if done["dw0"] != 0:
            self.fail(f"cycle {cycle}: o_done of {command} has dw0 {done['dw0']:#x}")
        open_units = [i for i in range(len(command.unit_takes))
                      if command.fins.get(i) is None or command.fins[i] >= cycle]
        if open_units:
            self.fail(f"cycle {cycle}: o_done of {command} while units {open_units} are "
                      f"not finished")
        if len(command.unit_takes) < len(command.units) and not command.may_stop(cycle):
            self.fail(f"cycle {cycle}: o_done of {command} before all its units were split, "
                      f"with no cancel or error")
        self.check_status(command, done["status"], cycle)
        command.end_seen = cycle

    def done(self, done, cycle):
        command = self.live.pop(done["tag"])
        command.end_cycle = cycle
        command.end_status = done["status"]
        self.ended.append(command)
        self.counts["ends"] += 1
        return command
