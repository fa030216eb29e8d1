"""Block outcomes of commands in flight together"""

import struct

from .nvme_model import (COMPARE_FAILURE, DEALLOCATED, OP_COMPARE, OP_DSM, OP_FLUSH, OP_READ,
                         OP_VERIFY, OP_WRITE, OP_WRITE_ZEROES, SUCCESS, Expectation, CID_CONFLICT,
                         make_pi, status_name)


class BlockState:
    """One state of one block and the command that put it there."""

    __slots__ = ("owner", "data", "meta", "deallocated", "label")

    def __init__(self, owner, data, meta, deallocated, label):
        self.owner = owner
        self.data = data
        self.meta = meta
        self.deallocated = deallocated
        self.label = label

    @property
    def start(self):
        return -1 if self.owner is None else self.owner.doorbell

    @property
    def end(self):
        return -1 if self.owner is None else self.owner.completed

    @property
    def failed(self):
        cqe = getattr(self.owner, "cqe", None)
        return cqe is not None and cqe.status != SUCCESS


class OverlapModel:
    """Per-block state histories over a tracked span of each namespace.

    Commands that overlap in time may take effect in either order. The
    specification makes the back-end request stream the one order of block
    contents, and it places each command's effect somewhere between its doorbell
    and its CQE. This model therefore keeps, for every tracked block, every state
    that a command put on it, with the owner's doorbell and CQE cycles, and at the
    CQE of a Read, Compare or Verify it works out which states the block may have
    held at the moment the read took its data.

    A state V is allowed for a read R when both hold:

    * V's command was rung before R's CQE (it may have taken effect before R).
    * No other state W of the block is known to lie between V and R. W lies
      between them when V's CQE came before W's doorbell and W's CQE came before
      R's doorbell, because V then took effect before W, and W before R.

    The state a block held before the tracked commands (written or deallocated)
    has doorbell and CQE at cycle -1, so it is allowed only until the first
    command on the block completes before a read is rung. A deallocated state
    reads as the namespace's fill, and under DULBE it ends the command with 87h.
    Two reads that see the same deallocated state read the same fill, and a
    write completed before a read is rung can be followed only by later states,
    so the walker can never bring back a deallocation that a write superseded.

    Monotonic reads: once a read has returned state V of a block, a read rung
    after that read's CQE may not return a state that is known to precede V.
    """

    def __init__(self, model):
        self.model = model
        self.spans = {}
        self.history = {}
        self.seen = {}
        self.judged = 0
        self.choices = 0

    def track(self, ns, first, count):
        self.spans[ns.nsid] = (first, first + count)

    def tracked(self, ns, lba):
        span = self.spans.get(ns.nsid)
        return span is not None and span[0] <= lba < span[1]

    # Block contents
    def fill(self, ns, glba):
        pattern = self.model.fill_pattern(ns, glba)
        data = bytes([pattern]) * ns.block_bytes
        return data, self.model.fill_meta(ns, glba)

    def states(self, ns, lba):
        glba = ns.base + lba
        states = self.history.get(glba)
        if states is None:
            content = self.model.block(ns, lba)
            if content is None:
                data, meta = self.fill(ns, glba)
                states = [BlockState(None, data, meta, True, "initial deallocated")]
            else:
                states = [BlockState(None, content[0], content[1], False, "initial written")]
            self.history[glba] = states
        return states

    def push(self, exp, ns, lba, data, meta, deallocated, label):
        if self.tracked(ns, lba):
            self.states(ns, lba).append(BlockState(exp, data, meta, deallocated, label))

    def allowed(self, ns, lba, start, end):
        """States of one block that a read rung at start and completed at end may return."""
        states = self.states(ns, lba)
        out = []
        for state in states:
            if state.start is None or state.start >= end:
                continue
            if state.end is not None and any(
                    other is not state and other.start is not None and other.end is not None
                    and state.end < other.start and other.end < start for other in states):
                continue
            out.append(state)
        floor = self.seen.get(ns.base + lba)
        if floor is not None and floor[1] < start:
            seen_state = floor[0]
            out = [s for s in out if s is seen_state or not (
                s.end is not None and seen_state.start is not None and s.end < seen_state.start)]
        return out

    def observe(self, ns, lba, state, cycle):
        glba = ns.base + lba
        floor = self.seen.get(glba)
        if floor is None or floor[1] < cycle:
            self.seen[glba] = (state, cycle)

    # Submission
    def submit(self, sqid, sqe, mem, cycle=None):
        """Expectation whose outcome is judged at its CQE."""
        model = self.model
        exp = Expectation(sqid, sqe)
        exp.submitted = cycle
        key = (sqid, sqe.cid)
        if key in model.inflight:
            exp.status = CID_CONFLICT
            exp.error_log = True
            return exp
        model.inflight[key] = exp
        exp.status = model._validate(sqe)
        exp.ns = sqe.nsid
        exp.lba = sqe.slba
        if exp.status != SUCCESS:
            exp.error_log = True
            return exp
        ns = model.namespaces.get(sqe.nsid)
        if sqe.opcode in (OP_READ, OP_COMPARE, OP_VERIFY):
            self._submit_read(exp, ns, sqe, mem)
        elif sqe.opcode == OP_WRITE:
            self._submit_write(exp, ns, sqe, mem)
        elif sqe.opcode == OP_WRITE_ZEROES:
            self._submit_zeroes(exp, ns, sqe)
        elif sqe.opcode == OP_DSM:
            self._submit_dsm(exp, ns, sqe, mem)
        elif sqe.opcode == OP_FLUSH:
            exp.judge = self._judge_plain
        return exp

    def _submit_read(self, exp, ns, sqe, mem):
        model = self.model
        blocks = None
        if sqe.opcode != OP_VERIFY:
            blocks = model._transfer_pieces(exp, ns, sqe, mem)
            if exp.status != SUCCESS:
                return
        exp.blocks = blocks
        exp.host_content = None
        if sqe.opcode == OP_COMPARE:
            exp.host_content = [(model._gather(mem, d), model._gather(mem, m) if m else None) for d, m in blocks]
        exp.judge = lambda cqe, read: self._judge_read(exp, ns, sqe, cqe, read)

    def _submit_write(self, exp, ns, sqe, mem):
        model = self.model
        blocks = model._transfer_pieces(exp, ns, sqe, mem)
        if exp.status != SUCCESS:
            return
        pi = model.pi_en and ns.pi_type and ns.meta8
        for k, (dpieces, mpieces) in enumerate(blocks):
            data = model._gather(mem, dpieces)
            if pi and sqe.pract:
                meta = make_pi(data, sqe.cdw[15] & 0xFFFF, model._reftag(ns, sqe, k))
            else:
                meta = model._gather(mem, mpieces) if ns.meta8 else bytes(8)
            self.push(exp, ns, sqe.slba + k, data, meta, False, f"write CID {exp.cid} SQ {exp.sqid}")
        exp.judge = self._judge_plain

    def _submit_zeroes(self, exp, ns, sqe):
        model = self.model
        deac = bool(sqe.cdw[12] >> 25 & 1)
        pi = model.pi_en and ns.pi_type and ns.meta8 and sqe.pract
        for k in range(sqe.nlb + 1):
            zeros = bytes(ns.block_bytes)
            meta = make_pi(zeros, sqe.cdw[15] & 0xFFFF, model._reftag(ns, sqe, k)) if pi else bytes(8)
            self.push(exp, ns, sqe.slba + k, zeros, meta, False,
                      f"zeroes{' DEAC' if deac else ''} CID {exp.cid} SQ {exp.sqid}")
        exp.judge = self._judge_plain

    def _submit_dsm(self, exp, ns, sqe, mem):
        model = self.model
        nranges = (sqe.cdw[10] & 0xFF) + 1
        status, pieces = model._host_map(sqe, nranges * 16, mem)
        if status != SUCCESS:
            exp.status = status
            return
        raw = model._gather(mem, pieces)
        exp.buffers += [(a, n) for a, n, _ in pieces]
        ranges = [struct.unpack_from("<IIQ", raw, 16 * i) for i in range(nranges)]
        processed, excluded = model.clip_ranges(ranges)
        assert not excluded, "overlapping traffic runs without DSM limits"
        if sqe.cdw[11] >> 2 & 1:
            span = self.spans.get(ns.nsid)
            for _, _, slba, length in processed:
                if span is None:
                    continue
                for lba in range(max(slba, span[0]), min(slba + length, span[1])):
                    data, meta = self.fill(ns, ns.base + lba)
                    self.push(exp, ns, lba, data, meta, True, f"deallocate CID {exp.cid} SQ {exp.sqid}")
        exp.judge = self._judge_plain

    # Judgement at the CQE
    def _judge_plain(self, cqe, read):
        self.judged += 1
        if cqe.status != SUCCESS:
            return [f"SQ {cqe.sqid} CID {cqe.cid}: status {status_name(cqe.status)}, expected success"]
        return []

    @staticmethod
    def _units(ns, sqe):
        per_unit = 1 if ns.lbads4k else 8
        units = {}
        for k in range(sqe.nlb + 1):
            units.setdefault((sqe.slba + k) // per_unit, []).append(k)
        return list(units.values())

    def _judge_read(self, exp, ns, sqe, cqe, read):
        self.judged += 1
        start, end = exp.doorbell, cqe.cycle
        nblocks = sqe.nlb + 1
        per_block = [self.allowed(ns, sqe.slba + k, start, end) for k in range(nblocks)]
        unknown = [any(s.failed for s in states) for states in per_block]
        self.choices += sum(1 for states in per_block if len(states) > 1)
        if ns.dulbe:
            usable = [[s for s in states if not s.deallocated] for states in per_block]
        else:
            usable = per_block

        # Protection checks of each state, never of a deallocated one
        def pi_status(k, state):
            if state.deallocated or not sqe.prchk:
                return SUCCESS
            return self.model._pi_check(ns, sqe, k, state.data, state.meta)

        # Statuses the block states allow
        allowed = set()
        for k, states in enumerate(usable):
            allowed |= {pi_status(k, state) for state in states} - {SUCCESS}
        usable_all = usable
        usable = [[s for s in states if pi_status(k, s) == SUCCESS] for k, states in enumerate(usable_all)]
        if ns.dulbe and any(s.deallocated for states in per_block for s in states):
            allowed.add(DEALLOCATED)
        if sqe.opcode == OP_COMPARE:
            for unit in self._units(ns, sqe):
                if not all(usable_all[k] for k in unit):
                    continue
                if any(self._differs(exp, k, s) for k in unit for s in usable_all[k]):
                    allowed.add(COMPARE_FAILURE)
            if all(any(not self._differs(exp, k, s) for s in usable[k]) or unknown[k] for k in range(nblocks)):
                allowed.add(SUCCESS)
        elif all(usable[k] or unknown[k] for k in range(nblocks)):
            allowed.add(SUCCESS)
        if any(unknown):
            allowed |= {SUCCESS, COMPARE_FAILURE, DEALLOCATED}

        errors = []
        name = f"SQ {cqe.sqid} CID {cqe.cid} opcode {sqe.opcode:#04x} LBA {sqe.slba}+{nblocks}"
        if cqe.status not in allowed:
            errors.append(f"{name}: status {status_name(cqe.status)}, allowed "
                          f"{sorted(status_name(s) for s in allowed)}")
            return errors
        if sqe.opcode != OP_READ or cqe.status != SUCCESS:
            return errors

        # Data of a successful read
        for k in range(nblocks):
            if unknown[k]:
                continue
            dpieces, mpieces = exp.blocks[k]
            host_data = b"".join(read(a, n) for a, n, bucket in dpieces if not bucket)
            host_meta = b"".join(read(a, n) for a, n, bucket in mpieces if not bucket)
            match = None
            for state in usable[k]:
                if host_data == self._visible(state.data, dpieces) and \
                        (not mpieces or host_meta == self._visible(state.meta, mpieces)):
                    match = state
                    break
            if match is None:
                labels = ", ".join(s.label for s in usable[k]) or "none"
                errors.append(f"{name}: block {sqe.slba + k} reads {host_data[:8].hex()} "
                              f"(meta {host_meta.hex() or '-'}), which is none of the allowed states ({labels})")
            else:
                self.observe(ns, sqe.slba + k, match, end)
        return errors

    def _differs(self, exp, k, state):
        host_data, host_meta = exp.host_content[k]
        if host_data != state.data:
            return True
        return host_meta is not None and host_meta != state.meta

    @staticmethod
    def _visible(data, pieces):
        out = b""
        pos = 0
        for _, n, bucket in pieces:
            if not bucket:
                out += data[pos:pos + n]
            pos += n
        return out
