"""Controller reset under loaded reads with a streaming back end"""

import time
import warnings

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from cocotb_top import NvmeTest
from env import regmap as R
from env.firmware import Namespace
from env.host import DATA_BASE, IO_CQ_BASE, LIST_BASE, MSIX_BASE
from env.ports import AxiPortMonitor
from env.streams import BE_READ

warnings.filterwarnings("ignore", category=DeprecationWarning)

QUEUES = 128
READS_PER_QUEUE = 32
SPAN = 1 << 24
TARGET = 5000
PAGE = 4096

# Clear CC.EN once this many slots hold data without a back-end read outstanding, so that their host
# writes (6,144 cycles at one beat a cycle) would take longer than the target, or at the limit. With
# the host write channel at the back end's rate the slots may never queue that much data
HELD_SLOTS = 48
CLEAR_LIMIT = 120_000
POLL = 1000

RDY_TIMEOUT = 60_000

# The specification gives no depth for the write path between the slot read and the W channel, so
# beats read from a slot before stop rose may still carry strobes this many beats after the CC write
STROBE_GRACE = 64


class WriteChannelTail:
    """Records the host W beats from one cycle on and sorts them by the kind of their burst."""

    def __init__(self, dut, cycles, monitor):
        self.dut = dut
        self.cycles = cycles
        self.monitor = monitor
        self.beats = []
        self.first = None
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    @staticmethod
    def kind(addr):
        if DATA_BASE <= addr < LIST_BASE:
            return "data"
        if IO_CQ_BASE <= addr < DATA_BASE:
            return "cqe"
        if MSIX_BASE <= addr < MSIX_BASE + PAGE:
            return "msix"
        return "other"

    async def _run(self):
        dut = self.dut
        edge = RisingEdge(dut.clk)
        while True:
            await edge
            if self.first is None:
                self.first = self.cycles.now
            if int(dut.host_axi_wvalid.value) and int(dut.host_axi_wready.value):
                self.beats.append((self.cycles.now, bool(int(dut.host_axi_wstrb.value)),
                                   bool(int(dut.host_axi_wlast.value))))

    def sorted_beats(self):
        """(cycle, kind, strobed) of every beat, its burst found from the port monitor's AW order."""
        if self.first is None:
            return []
        burst = sum(1 for cycle in self.monitor.w_last if cycle < self.first)
        out = []
        for cycle, strobed, last in self.beats:
            aw = self.monitor.aw
            out.append((cycle, self.kind(aw[burst][1]) if burst < len(aw) else "other", strobed))
            burst += last
        return out


# 128 queues of 32 random 4 KiB reads on a streaming back end, CC.EN cleared while slots queue for the host
@pyuvm.test()
class ResetStreamLoadTest(NvmeTest):
    config = dict(watchdog=900_000, be_stream=True, host_write_delay=(2, 12))

    def build_phase(self):
        super().build_phase()
        self.namespaces = {1: Namespace(1, nsze=SPAN, base=0, lbads4k=True, drb=1)}
        self.started_wall = time.monotonic()
        self.started_cpu = time.process_time()

    def check_phase(self):
        self.info("%s: %d cycles simulated, %.1f s wall time, %.1f s CPU time", type(self).__name__, self.now,
                  time.monotonic() - self.started_wall, time.process_time() - self.started_cpu)
        super().check_phase()

    def backend_reads_outstanding(self):
        return sum(1 for r in self.p.ftl.stream if r.op == BE_READ and r.answered is None)

    def on_host_write(self, written, cycle, awid):
        for addr, data in written:
            if DATA_BASE <= addr < LIST_BASE and data:
                page = addr // PAGE
                self.data_written[page] = max(cycle, self.data_written.get(page, 0))

    def last_data_write(self, exp):
        addr, length = exp.buffers[0]
        return max(self.data_written.get(page, 0) for page in range(addr // PAGE, (addr + length - 1) // PAGE + 1))

    async def body(self):
        queues = tuple(range(1, QUEUES + 1))

        # Place the blocks as written at format time, so that every read goes to the back end
        lbas = self.rng.sample(range(SPAN), QUEUES * READS_PER_QUEUE)
        self.info("format: %d written 4 KiB blocks at random over %d in the back end and the DRAM bitmap",
                  len(lbas), SPAN)
        self.preformat(1, lbas, lambda lba: lba.to_bytes(4, "little") * 1024)
        await self.bring_up(queues=queues, depth=64, vectors=QUEUES + 2, reload=True, parallel=8)
        await self.cycles(2000)

        host = AxiPortMonitor(self.dut, self.dut.clk, self.p.cycles, "host_axi")
        dram = AxiPortMonitor(self.dut, self.dut.clk, self.p.cycles, "dram_axi")
        host.start()
        dram.start()
        self.data_written = {}
        self.p.host_mem.write_hooks.append(self.on_host_write)

        # Ring 32 reads on every queue
        self.rng.shuffle(lbas)
        exps = []
        for qid in queues:
            for _ in range(READS_PER_QUEUE):
                sqe, lists = self.read_cmd(qid, 1, lbas.pop(), 1)
                exps.append(self.issue(qid, sqe, lists))
        self.info("%d queues x %d random 4 KiB reads", QUEUES, READS_PER_QUEUE)
        rings = [cocotb.start_soon(self.ring(qid)) for qid in queues]
        for ring in rings:
            await ring
        rung = max(e.doorbell for e in exps)
        self.info("doorbells written over %d cycles", rung - min(e.doorbell for e in exps))

        # Wait for slots to queue with data for the host write channel
        slots = held = 0
        report = self.now + 20_000
        while self.now - rung < CLEAR_LIMIT:
            await self.cycles(POLL)
            slots = await self.fw.read(R.SLOTS_IN_USE)
            held = slots - self.backend_reads_outstanding()
            if held >= HELD_SLOTS:
                break
            if self.now >= report:
                report += 20_000
                self.info("%d cycles after the doorbells: %d Reads done, %d slots in use, %d back-end reads "
                          "outstanding", self.now - rung, sum(e.completed is not None for e in exps), slots,
                          slots - held)

        # Clear CC.EN and record the state
        done = sum(e.completed is not None for e in exps)
        outstanding = self.backend_reads_outstanding()
        self.info("CC write %d cycles after the doorbells: %d Reads done, %d in flight, %d slots in use, %d back-end "
                  "reads outstanding, %d slots without one", self.now - rung, done, len(exps) - done, slots,
                  outstanding, slots - outstanding)
        if slots - outstanding < HELD_SLOTS:
            self.info("fewer than %d slots hold data for the host at the limit", HELD_SLOTS)
        self.check(outstanding > 0, "no back-end read outstanding at the CC write")
        tail = WriteChannelTail(self.dut, self.p.cycles, host)
        tail.start()
        clear = self.now
        await self.host.disable()
        answered_at = self.now
        self.info("CC.EN cleared at cycle %d, the write answered %d cycles later", clear, answered_at - clear)

        # Wait for RDY
        rdy_clear = None
        report = clear + 2000
        while self.now - clear < RDY_TIMEOUT:
            if not (await self.host.read32(R.CSTS)) & 1:
                rdy_clear = self.now
                break
            await self.cycles(16)
            if self.now >= report:
                report += 2000
                self.info("RDY still set %d cycles after the CC write, %d back-end reads outstanding, %d host W beats "
                          "since the CC write", self.now - clear, self.backend_reads_outstanding(), len(tail.beats))
        if not self.check(rdy_clear is not None, f"RDY still set {RDY_TIMEOUT} cycles after the CC write"):
            tail.stop()
            return

        # RDY within the target of the later of the CC write and the last back-end response
        responses = [r.answered for r in self.p.ftl.answered if r.answered is not None]
        last_rsp = max(responses, default=clear)
        start = max(clear, last_rsp)
        self.info("RDY clear %d cycles after the CC write, %d after the last back-end response (%d cycles after the "
                  "CC write), target %d from the later of the two", rdy_clear - clear, rdy_clear - last_rsp,
                  last_rsp - clear, TARGET)
        beats = tail.sorted_beats()
        kinds = {kind: sum(1 for _, k, _ in beats if k == kind) for kind in ("data", "cqe", "msix", "other")}
        strobed = [(index, cycle) for index, (cycle, kind, strobe) in enumerate(beats) if kind == "data" and strobe]
        self.info("host W beats after the CC write: %d (data %d, CQE %d, MSI-X %d, other %d), %d data beats with a "
                  "strobe", len(beats), kinds["data"], kinds["cqe"], kinds["msix"], kinds["other"], len(strobed))
        self.check(rdy_clear - start <= TARGET, f"RDY clear {rdy_clear - start} cycles after the later of the CC "
                   f"write and the last back-end response, target {TARGET}")

        # Nothing may be outstanding at any port once RDY reads clear
        for name, port in (("host", host), ("DRAM", dram)):
            self.check(port.reads_outstanding == 0 and port.writes_outstanding == 0,
                       f"{name} port: {port.reads_outstanding} reads and {port.writes_outstanding} writes outstanding "
                       "when RDY read clear")
        self.check(not self.p.ftl.outstanding, f"{len(self.p.ftl.outstanding)} back-end requests outstanding when RDY "
                   "read clear")

        # Beats formed after CC.EN clears carry no strobe
        late_strobes = [cycle for index, cycle in strobed if index >= STROBE_GRACE]
        self.check(not late_strobes, f"{len(late_strobes)} host data beats with strobes later than the first "
                   f"{STROBE_GRACE} W beats after the CC write, the last {late_strobes[-1] - clear if late_strobes else 0} "
                   "cycles after it")

        # A CQE after the CC write belongs to a Read whose data was all written before it
        after = [e for e in exps if e.completed is not None and e.completed > answered_at]
        ended_late = [e for e in after if self.last_data_write(e) > answered_at]
        self.info("%d CQEs after the CC write, %d of them of Reads whose data was written after it", len(after),
                  len(ended_late))
        if ended_late:
            first = ended_late[0]
            self.check(False, f"{len(ended_late)} Reads completed after the CC write with data written after it, "
                       f"first SQ {first.sqid} CID {first.cid}, data at cycle {self.last_data_write(first)}, CQE at "
                       f"cycle {first.completed}")

        # The block stays quiet
        await self.cycles(2000)
        tail.stop()
        late = [item for port in (host, dram) for item in port.ar + port.aw if item[0] > rdy_clear]
        self.check(not late, f"{len(late)} AXI requests after RDY read clear, first at cycle {late[0][0] if late else 0}")
        dropped = self.sb.drop_outstanding()
        self.info("%d Reads completed, %d dropped without a CQE", len(exps) - len(dropped), len(dropped))
        self.sb.final_check()
