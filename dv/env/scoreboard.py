"""Completion scoreboard"""

from pyuvm import uvm_component

from model import SUCCESS, status_name

PAGE = 4096


class Scoreboard(uvm_component):
    """Checks every CQE and every host byte a command returns against the model."""

    def build_phase(self):
        self.expected = {}
        self.completed = []
        self.errors = []
        self.warnings = []
        self.buffer_pages = {}
        self.unexpected = []
        self.allowed_drop = False

    def connect(self, host, model):
        self.host = host
        self.model = model
        host.cqe_handlers.append(self.on_cqe)
        host.mem.write_hooks.append(self.on_host_write)

    def error(self, text):
        self.errors.append(text)
        self.logger.error(text)

    # Expectations
    def expect(self, exp):
        self.expected.setdefault((exp.sqid, exp.cid), []).append(exp)

    def outstanding(self):
        return [e for lst in self.expected.values() for e in lst]

    def drop_outstanding(self):
        """Forget commands the controller may drop without a CQE (disable, reset)."""
        dropped = self.outstanding()
        for exp in dropped:
            self.model.retire(exp)
        self.expected.clear()
        return dropped

    # CQE check
    def on_cqe(self, cqe):
        if cqe.cqid == 0:
            return
        candidates = self.expected.get((cqe.sqid, cqe.cid))
        if not candidates:
            self.error(f"CQE on CQ {cqe.cqid} for SQ {cqe.sqid} CID {cqe.cid} with no command outstanding "
                       f"(status {status_name(cqe.status)})")
            self.unexpected.append(cqe)
            return
        exp = next((e for e in candidates if e.status == cqe.status), candidates[0])
        candidates.remove(exp)
        if not candidates:
            del self.expected[(cqe.sqid, cqe.cid)]
        exp.completed = cqe.cycle
        exp.cqe = cqe
        self.model.retire(exp)
        sq = self.host.sqs.get(cqe.sqid)
        if sq is not None and sq.cqid != cqe.cqid:
            self.error(f"CQE for SQ {cqe.sqid} CID {cqe.cid} posted on CQ {cqe.cqid}, expected CQ {sq.cqid}")
        if cqe.status != exp.status and cqe.status not in exp.alt_status:
            self.error(f"SQ {cqe.sqid} CID {cqe.cid} opcode {exp.sqe.opcode:#04x}: status "
                       f"{status_name(cqe.status)}, expected {status_name(exp.status)}")
        elif cqe.status == exp.status == SUCCESS:
            self._check_data(exp)
        self.completed.append(exp)
        for addr, length in exp.buffers:
            for page in range(addr // PAGE, (addr + length - 1) // PAGE + 1):
                self.buffer_pages.setdefault(page, []).append((addr, addr + length, exp))

    def _check_data(self, exp):
        read = self.host.read
        for check in exp.checks:
            host_data = b"".join(read(a, n) for a, n, bucket in check["data_pieces"] if not bucket)
            host_meta = b"".join(read(a, n) for a, n, bucket in check["meta_pieces"] if not bucket)
            data = check["data"]
            expect_data = self._visible(data, check["data_pieces"])
            if host_data != expect_data:
                offset = next((i for i in range(min(len(host_data), len(expect_data)))
                               if host_data[i] != expect_data[i]), min(len(host_data), len(expect_data)))
                self.error(f"SQ {exp.sqid} CID {exp.cid}: block {check['glba']:#x} data differs at byte "
                           f"{offset}: {host_data[offset:offset + 8].hex()} expected "
                           f"{expect_data[offset:offset + 8].hex()}")
            if check["meta_pieces"]:
                expect_meta = self._visible(check["meta"], check["meta_pieces"])
                if host_meta != expect_meta:
                    self.error(f"SQ {exp.sqid} CID {exp.cid}: block {check['glba']:#x} metadata "
                               f"{host_meta.hex()} expected {expect_meta.hex()}")

    @staticmethod
    def _visible(data, pieces):
        out = b""
        pos = 0
        for _, n, bucket in pieces:
            if not bucket:
                out += data[pos:pos + n]
            pos += n
        return out

    # Data written after its CQE
    def on_host_write(self, written, cycle, awid):
        for addr, data in written:
            end = addr + len(data)
            for page in range(addr // PAGE, (end - 1) // PAGE + 1):
                for start, stop, exp in self.buffer_pages.get(page, ()):
                    if start < end and addr < stop and exp.completed is not None and cycle > exp.completed:
                        self.error(f"host data write at {addr:#x} (cycle {cycle}) for SQ {exp.sqid} CID "
                                   f"{exp.cid} after its CQE (cycle {exp.completed})")

    def final_check(self, allow_outstanding=False):
        if not allow_outstanding:
            for exp in self.outstanding():
                self.error(f"no CQE for {exp!r}")
        return self.errors
