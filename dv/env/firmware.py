"""Firmware model on the AXI4-Lite port"""

import cocotb
from cocotb.triggers import ClockCycles, First, RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

from . import regmap as R

ADMIN_DELETE_SQ = 0x00
ADMIN_CREATE_SQ = 0x01
ADMIN_DELETE_CQ = 0x04
ADMIN_CREATE_CQ = 0x05
ADMIN_ABORT = 0x08


class Namespace:
    """Namespace attributes as firmware programs them."""

    def __init__(self, nsid, nsze, base, lbads4k=False, meta8=False, ext_lba=False,
                 pi_type=0, pi_first=False, drb=1, dulbe=False, active=True):
        self.nsid = nsid
        self.nsze = nsze
        self.base = base
        self.lbads4k = lbads4k
        self.meta8 = meta8
        self.ext_lba = ext_lba
        self.pi_type = pi_type
        self.pi_first = pi_first
        self.drb = drb
        self.dulbe = dulbe
        self.active = active

    @property
    def block_bytes(self):
        return 4096 if self.lbads4k else 512

    def format_word(self):
        return (int(self.lbads4k) | int(self.meta8) << 1 | int(self.ext_lba) << 2
                | self.pi_type << 4 | int(self.pi_first) << 6 | self.drb << 8
                | int(self.dulbe) << 12 | int(self.active) << 31)


class FirmwareModel:
    """Programs the tables, serves the mailbox and sets RDY after CC.EN."""

    def __init__(self, dut, clock, reset, cycles, log):
        self.dut = dut
        self.clock = clock
        self.cycles = cycles
        self.log = log
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "fw_axil"), clock, reset, False)
        self.admin_log = []
        self.io_cq = {}
        self.io_sq = {}
        self.auto_ready = True
        self.reload_before_ready = False
        self.enable_events = 0
        self.aborts = []
        self.deletions = []
        self.delete_timeout = 64000
        self.batch_deletes = False
        self.serving = False
        self._task = None

    # Register access
    async def read(self, addr):
        return await self.axil.read_dword(addr)

    async def write(self, addr, value):
        await self.axil.write_dword(addr, value & 0xFFFFFFFF)

    async def write64(self, addr, value):
        await self.write(addr, value)
        await self.write(addr + 4, value >> 32)

    # Configuration
    async def program_namespace(self, ns):
        base = R.NS_TABLE + 32 * (ns.nsid - 1)
        await self.write(base + 0x0, ns.nsze)
        await self.write(base + 0x4, (ns.nsze >> 32) & 0xFF)
        await self.write(base + 0x8, ns.base)
        await self.write(base + 0xC, (ns.base >> 32) & 0xF)
        await self.write(base + 0x10, ns.format_word())

    async def program_dsm(self, dmrl=0, dmrsl=0, dmsl=0, variants=False, rules=(), ro_ranges=()):
        await self.write(R.DMRL, dmrl)
        await self.write(R.DMRSL, dmrsl)
        await self.write64(R.DMSL_LO, dmsl)
        await self.write(R.DSM_CTRL, int(variants))
        rules = list(rules) + [(0, 0)] * (16 - len(rules))
        for index, (mask, value) in enumerate(rules):
            await self.write(R.RULE80_BASE + 8 * index, mask)
            await self.write(R.RULE80_BASE + 8 * index + 4, value)
        ro_ranges = list(ro_ranges) + [(0, 0)] * (8 - len(ro_ranges))
        for index, (start, end) in enumerate(ro_ranges):
            await self.write64(R.RO82_BASE + 16 * index, start)
            await self.write64(R.RO82_BASE + 16 * index + 8, end)

    async def configure(self, namespaces, bitmap_base, mdts=5, wd_timeout=None):
        self.log.info("firmware: programming %d namespaces, bitmap base %#x", len(namespaces), bitmap_base)
        await self.write64(R.BITMAP_BASE_LO, bitmap_base)
        await self.write(R.MDTS, mdts)
        if wd_timeout is not None:
            await self.write(R.WD_TIMEOUT, wd_timeout)
        for ns in namespaces:
            await self.program_namespace(ns)
        await self.write(R.EVENT_ENABLE, 0)
        await self.write(R.IRQ_ENABLE, R.IRQ_ADMIN_SQE | R.IRQ_ENABLE_CHANGED)

    async def reload_bitmap(self, timeout=20000):
        await self.write(R.TRK_CTRL, 1)
        for _ in range(timeout // 16):
            status = await self.read(R.TRK_STATUS)
            if not status & R.TRK_RELOAD_BUSY:
                # A reload refused in the fatal state never shows busy
                return not status & R.TRK_RELOAD_REFUSED
            await ClockCycles(self.clock, 16)
        return False

    async def format_namespace(self, nsid, start=0, count=None, hint=False, flush=False, timeout=100000):
        """Deallocate [start, start + count) of a namespace through the tracker.

        count None formats to the end of the namespace. Returns the ERROR code,
        or None on a time-out. With flush set, also waits for a clean bitmap.
        """
        count = count or 0
        self.log.info("firmware: format NSID %d from LBA %d, %s blocks", nsid, start,
                      count if count else "all")
        await self.write64(R.FMT_SLBA_LO, start)
        await self.write64(R.FMT_NLB_LO, count)
        await self.write(R.FMT_CTRL, (nsid & 0x3F) | (R.FMT_HINT if hint else 0) | R.FMT_START)
        begin = self.cycles.now
        error = None
        while self.cycles.now - begin < timeout:
            status = await self.read(R.FMT_STATUS)
            if status & R.FMT_DONE and not status & R.FMT_BUSY:
                error = (status >> R.FMT_ERROR_SHIFT) & 3
                break
            await ClockCycles(self.clock, 8)
        if error is None:
            self.log.error("firmware: format of NSID %d not done after %d cycles", nsid, timeout)
            return None
        self.log.info("firmware: format of NSID %d done after %d cycles, error %d", nsid,
                      self.cycles.now - begin, error)
        if flush and error == 0:
            if not await self.flush_bitmap(timeout):
                return None
        return error

    async def flush_bitmap(self, timeout=100000):
        """Retire every pending entry and write back every dirty bitmap line."""
        await self.write(R.TRK_CTRL, 2)
        begin = self.cycles.now
        while self.cycles.now - begin < timeout:
            if not (await self.read(R.TRK_STATUS)) & R.TRK_FLUSH_BUSY:
                self.log.info("firmware: bitmap clean after %d cycles", self.cycles.now - begin)
                return True
            await ClockCycles(self.clock, 16)
        self.log.error("firmware: tracker flush still busy after %d cycles", timeout)
        return False

    # Events and error log
    async def read_events(self, clear=True):
        status = await self.read(R.EVENT_STATUS)
        if clear and status:
            await self.write(R.EVENT_STATUS, status)
        return {name for name, bit in R.EVENT.items() if status & bit}

    async def read_error_log(self):
        records = []
        count = (await self.read(R.ERRLOG_COUNT)) & 0xFFFF
        for _ in range(count):
            w0 = await self.read(R.ERRLOG_W0)
            w1 = await self.read(R.ERRLOG_W1)
            lba = await self.read(R.ERRLOG_LBA_LO) | (await self.read(R.ERRLOG_LBA_HI)) << 32
            await self.write(R.ERRLOG_POP, 1)
            records.append(dict(sqid=w0 & 0xFF, cid=w0 >> 16, sc=w1 & 0xFF, sct=(w1 >> 8) & 7,
                                ns=(w1 >> 16) & 0x1F, lba=lba, kind=(w1 >> 24) & 3,
                                index=(w0 >> 8) & 0xFF))
        return records

    # Mailbox service
    def start(self):
        self.serving = True
        self._task = cocotb.start_soon(self._serve())

    def stop(self):
        self.serving = False
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def _serve(self):
        while self.serving:
            try:
                await self._serve_once()
            except Exception:
                # A transfer cut by a hard reset gets no answer. Give up the command in service, as
                # firmware would, and serve again once the reset has ended
                if int(self.dut.rst_n.value):
                    raise
                self.log.info("firmware: mailbox service cut by a hard reset")
                await RisingEdge(self.dut.rst_n)

    async def _serve_once(self):
        if not int(self.dut.fw_irq.value):
            await First(RisingEdge(self.dut.fw_irq), ClockCycles(self.clock, 256))
        status = await self.read(R.IRQ_STATUS)
        if status & (R.IRQ_ADMIN_SQE | R.IRQ_ENABLE_CHANGED | R.IRQ_SHUTDOWN):
            await self.write(R.IRQ_STATUS, status & 0x7)
        if status & R.IRQ_ENABLE_CHANGED:
            await self._enable_changed()
        # With batch_deletes, Delete I/O SQ commands that follow each other are held back and
        # their ENABLE bits cleared together once the mailbox has no further command
        deferred = []
        while True:
            count = (await self.read(R.MBOX_SQ_COUNT)) & 0xFF
            for _ in range(count):
                deferred = await self._admin_command(deferred)
            if not count or not self.batch_deletes:
                break
        await self._finish_deletions(deferred)

    async def _enable_changed(self):
        state = await self.read(R.FW_STATUS)
        self.enable_events += 1
        self.log.info("firmware: CC.EN change seen, FW_STATUS %#x", state)
        if state & 1 and not state & 2 and self.auto_ready:
            if self.reload_before_ready:
                ok = await self.reload_bitmap()
                self.log.info("firmware: level 3 reload %s", "done" if ok else "timed out")
                self.reload_before_ready = False
            await self.write(R.FW_CTRL, 1)
            self.log.info("firmware: RDY set")

    async def _admin_command(self, deferred=()):
        """Serve one mailbox command; returns the Delete I/O SQ commands still held back."""
        deferred = list(deferred)
        dwords = [await self.read(R.MBOX_SQ_DATA + 4 * i) for i in range(16)]
        await self.write(R.MBOX_SQ_POP, 1)
        opcode = dwords[0] & 0xFF
        cid = dwords[0] >> 16
        prp1 = dwords[6] | dwords[7] << 32
        qid = dwords[10] & 0xFFFF
        qsize = dwords[10] >> 16
        sct, sc = 0, 0
        dw0 = 0
        self.admin_log.append(dict(opcode=opcode, cid=cid, dwords=dwords, cycle=self.cycles.now))
        if opcode == ADMIN_DELETE_SQ and self.batch_deletes:
            deferred.append((qid, cid))
            return deferred
        await self._finish_deletions(deferred)
        deferred = []
        if opcode == ADMIN_CREATE_CQ:
            iv = dwords[11] >> 16
            ien = (dwords[11] >> 1) & 1
            base = R.CQ_TABLE + 16 * qid
            await self.write64(base, prp1)
            await self.write(base + 8, qsize | iv << 16 | ien << 24)
            await self.write(base + 12, 1)
            self.io_cq[qid] = dict(base=prp1, size=qsize, iv=iv, ien=ien)
        elif opcode == ADMIN_CREATE_SQ:
            cqid = dwords[11] >> 16
            prio = (dwords[11] >> 1) & 3
            base = R.SQ_TABLE + 16 * qid
            await self.write64(base, prp1)
            await self.write(base + 8, qsize | cqid << 16 | prio << 24)
            await self.write(base + 12, 1)
            self.io_sq[qid] = dict(base=prp1, size=qsize, cqid=cqid)
        elif opcode == ADMIN_DELETE_SQ:
            self.io_sq.pop(qid, None)

            # Report the deletion once the queue's started commands have completed
            if not await self.delete_sq(qid):
                sct, sc = 0, 0x06
        elif opcode == ADMIN_ABORT:
            answer = await self.abort(dwords[10] & 0xFFFF, dwords[10] >> 16)
            dw0 = 1 if answer is None else int(answer["not_aborted"])
        elif opcode == ADMIN_DELETE_CQ:
            await self.write(R.CQ_TABLE + 16 * qid + 12, 0)
            self.io_cq.pop(qid, None)
        else:
            sct, sc = 0, 0x01
        await self._push_admin(opcode, cid, sct, sc, dw0)
        return deferred

    async def _push_admin(self, opcode, cid, sct, sc, dw0):
        await self.write(R.MBOX_CQ_DW0, dw0)
        await self.write(R.MBOX_CQ_DW1, 0)
        await self.write(R.MBOX_CQ_DW3, cid | sc << 17 | sct << 25)
        await self.write(R.MBOX_CQ_PUSH, 1)
        self.log.info("firmware: admin opcode %#04x cid %d completed (sct %d sc %#x)", opcode, cid, sct, sc)

    async def _finish_deletions(self, deferred):
        """Delete the held-back SQs together and complete their commands in mailbox order."""
        if not deferred:
            return
        records = await self.delete_sqs([qid for qid, _ in deferred])
        for (qid, cid), record in zip(deferred, records):
            await self._push_admin(ADMIN_DELETE_SQ, cid, 0, 0 if record["idle"] is not None else 0x06, 0)

    # Abort and SQ deletion
    async def abort(self, sqid, cid, timeout=400):
        """Request an Abort of (SQID, CID) and poll its answer; None when DONE never rises."""
        await self.write(R.ABORT, (sqid & 0xFF) | (cid & 0xFFFF) << 16)
        start = self.cycles.now
        answer = None
        missed = None
        while self.cycles.now - start < timeout:
            polled = self.cycles.now
            status = await self.read(R.ABORT_STATUS)
            if status & R.ABORT_DONE and not status & R.ABORT_BUSY:
                answer = dict(sqid=sqid, cid=cid, not_aborted=bool(status & R.ABORT_NOT_ABORTED),
                              written=start, missed=missed, answered=self.cycles.now)
                break
            missed = polled
        self.aborts.append(answer or dict(sqid=sqid, cid=cid, not_aborted=None, written=start, answered=None))
        self.log.info("firmware: Abort SQ %d CID %d answered %s", sqid, cid,
                      "never" if answer is None else f"NOT_ABORTED {int(answer['not_aborted'])} after "
                      f"{answer['answered'] - start} cycles")
        return answer

    async def delete_sqs(self, qids, timeout=None):
        """Clear ENABLE of several SQs in back-to-back writes, then poll each BUSY; returns the records."""
        timeout = timeout or self.delete_timeout
        records = []
        for qid in qids:
            await self.write(R.SQ_TABLE + 16 * qid + 12, 0)
            records.append(dict(qid=qid, cleared=self.cycles.now, idle=None))
            self.io_sq.pop(qid, None)
        self.deletions += records
        for record in records:
            entry = R.SQ_TABLE + 16 * record["qid"] + 12
            while self.cycles.now - record["cleared"] < timeout:
                if not (await self.read(entry)) & R.SQ_BUSY:
                    record["idle"] = self.cycles.now
                    break
                await ClockCycles(self.clock, 8)
            else:
                self.log.error("firmware: SQ %d still busy %d cycles after deletion", record["qid"], timeout)
        return records

    async def delete_sq(self, qid, timeout=None):
        """Clear ENABLE and poll BUSY clear; records the cycles and returns False on a time-out."""
        timeout = timeout or self.delete_timeout
        entry = R.SQ_TABLE + 16 * qid + 12
        await self.write(entry, 0)
        record = dict(qid=qid, cleared=self.cycles.now, idle=None)
        self.deletions.append(record)
        while self.cycles.now - record["cleared"] < timeout:
            if not (await self.read(entry)) & R.SQ_BUSY:
                record["idle"] = self.cycles.now
                return True
            await ClockCycles(self.clock, 8)
        self.log.error("firmware: SQ %d still busy %d cycles after deletion", qid, timeout)
        return False
