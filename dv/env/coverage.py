"""Functional cover points of the test plan"""

import json
import os
from collections import Counter

from model import status_name

# Opcodes of the NVM command set
OPCODES = {
    0x00: "flush",
    0x01: "write",
    0x02: "read",
    0x05: "compare",
    0x08: "write_zeroes",
    0x09: "dsm",
    0x0C: "verify",
}

# Cover points of the test plan. Each one is sampled by the environment from
# what it sees at the ports, after the scoreboard has matched the command.
PLAN = {
    # Commands that completed with success
    "ok.read": "Read completed with success",
    "ok.write": "Write completed with success",
    "ok.write_zeroes": "Write Zeroes completed with success",
    "ok.compare": "Compare completed with success",
    "ok.verify": "Verify completed with success",
    "ok.flush": "Flush completed with success",
    "ok.dsm": "Dataset Management completed with success",
    # Error completions
    "status.invalid_opcode": "Invalid Opcode (0h/01h)",
    "status.invalid_field": "Invalid Field in Command (0h/02h)",
    "status.cid_conflict": "Command ID Conflict (0h/03h)",
    "status.data_transfer_error": "Data Transfer Error (0h/04h)",
    "status.internal_error": "Internal Error (0h/06h), back-end timeout",
    "status.invalid_namespace": "Invalid Namespace or Format (0h/0Bh)",
    "status.invalid_prp_offset": "Invalid PRP Offset (0h/13h)",
    "status.lba_out_of_range": "LBA Out of Range (0h/80h)",
    "status.dsm_conflicting_attributes": "DSM rule table match (1h/80h)",
    "status.dsm_read_only": "DSM physically read-only range (1h/82h)",
    "status.dsm_limit": "DSM limits exceeded with the variants bit clear (1h/83h)",
    "status.write_fault": "Write Fault (2h/80h)",
    "status.unrecovered_read": "Unrecovered Read Error (2h/81h)",
    "status.guard_check": "End-to-end Guard Check Error (2h/82h)",
    "status.apptag_check": "End-to-end Application Tag Check Error (2h/83h)",
    "status.reftag_check": "End-to-end Reference Tag Check Error (2h/84h)",
    "status.compare_failure": "Compare Failure (2h/85h)",
    "status.deallocated": "Deallocated or Unwritten Logical Block (2h/87h)",
    # Data path shapes
    "path.prp1_offset": "Data transfer with a nonzero PRP1 offset",
    "path.prp1_offset_unaligned32": "PRP1 offset that is not a multiple of 32 bytes",
    "path.prp_list": "Transfer that needs a PRP list",
    "path.prp_list_offset": "PRP list with a nonzero PRP1 offset (list crossing a page)",
    "path.multi_unit": "Command of more than one 4 KiB unit",
    "path.mdts": "Transfer of the MDTS limit",
    "path.sgl": "Data transfer described by an SGL",
    "sgl.walk_fail_deep": "SGL walk of 64 descriptors failing in a later descriptor segment",
    "path.meta_separate": "Metadata through MPTR (separate metadata)",
    "path.meta_extended": "Extended-LBA metadata",
    "path.pi_pract": "PI inserted or stripped by the block (PRACT set)",
    "path.pi_check": "PI checked with PRACT clear",
    "path.lba_512": "512-byte blocks",
    "path.lba_4k": "4 KiB blocks",
    # Queues and interrupts
    "queue.cq_wrap": "CQ wrapped and its phase tag flipped",
    "queue.cq_full": "CQ held full by the host while completions were due",
    "queue.sq_wrap": "SQ tail doorbell wrapped past the end of the queue",
    "msix.message": "MSI-X message written",
    "msix.pending_on_unmask": "MSI-X message sent on unmask for a vector masked while its CQE was written",
    # Arbitration and format
    "arb.round_robin_order": "Fetch reads of one doorbell sequence compared with round robin order",
    "fmt.entry_write_busy": "Firmware write to the namespace entry of a namespace under format",
}

STATUS_POINTS = {
    (0, 0x01): "status.invalid_opcode",
    (0, 0x02): "status.invalid_field",
    (0, 0x03): "status.cid_conflict",
    (0, 0x04): "status.data_transfer_error",
    (0, 0x06): "status.internal_error",
    (0, 0x0B): "status.invalid_namespace",
    (0, 0x13): "status.invalid_prp_offset",
    (0, 0x80): "status.lba_out_of_range",
    (1, 0x80): "status.dsm_conflicting_attributes",
    (1, 0x82): "status.dsm_read_only",
    (1, 0x83): "status.dsm_limit",
    (2, 0x80): "status.write_fault",
    (2, 0x81): "status.unrecovered_read",
    (2, 0x82): "status.guard_check",
    (2, 0x83): "status.apptag_check",
    (2, 0x84): "status.reftag_check",
    (2, 0x85): "status.compare_failure",
    (2, 0x87): "status.deallocated",
}

DATA_OPCODES = (0x01, 0x02, 0x05)


class Coverage:
    """Counts cover point hits of one test and writes them to BNV_COVER_FILE."""

    def __init__(self):
        self.hits = Counter()
        self.extra = Counter()

    def hit(self, name):
        if name in PLAN:
            self.hits[name] += 1
        else:
            self.extra[name] += 1

    # Sample a command that the scoreboard matched with its expectation
    def sample_command(self, exp, cqe, model):
        sqe = exp.sqe
        name = OPCODES.get(sqe.opcode)
        if cqe.status == (0, 0) and name:
            self.hit(f"ok.{name}")
        point = STATUS_POINTS.get(cqe.status)
        if point:
            self.hit(point)
        elif cqe.status != (0, 0):
            self.hit(f"other.{status_name(cqe.status)}")
        if sqe.opcode not in DATA_OPCODES or cqe.status == (0, 1):
            return
        ns = model.namespaces.get(sqe.nsid)
        if ns is None:
            return
        self._sample_layout(sqe, ns, model)

    def _sample_layout(self, sqe, ns, model):
        block = 4096 if ns.lbads4k else 512
        nblocks = sqe.nlb + 1
        self.hit("path.lba_4k" if ns.lbads4k else "path.lba_512")
        if ns.meta8:
            self.hit("path.meta_extended" if ns.ext_lba else "path.meta_separate")
        if ns.pi_type and model.pi_en:
            self.hit("path.pi_pract" if sqe.pract else "path.pi_check")
        first = sqe.slba // (4096 // block)
        last = (sqe.slba + nblocks - 1) // (4096 // block)
        if last > first:
            self.hit("path.multi_unit")
        if nblocks * block == (4096 << model.mdts) and model.mdts:
            self.hit("path.mdts")
        if sqe.psdt:
            self.hit("path.sgl")
            return
        meta = model.meta_transferred(ns, sqe)
        length = nblocks * (block + 8) if meta and ns.ext_lba else nblocks * block
        offset = sqe.prp1 & 0xFFF
        if offset:
            self.hit("path.prp1_offset")
            if offset % 32:
                self.hit("path.prp1_offset_unaligned32")
        if offset + length > 2 * 4096:
            self.hit("path.prp_list")
            if offset:
                self.hit("path.prp_list_offset")

    def save(self, path=None):
        path = path or os.environ.get("BNV_COVER_FILE")
        if not path:
            return
        with open(path, "w") as out:
            json.dump({"hits": dict(self.hits), "extra": dict(self.extra)}, out, indent=1, sort_keys=True)
