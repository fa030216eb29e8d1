# Babaco-NVMe

Babaco-NVMe is the NVMe I/O command and data path of a PCIe Gen5 x4
enterprise SSD controller, in hand-written SystemVerilog. It runs every I/O
command from the SQ tail doorbell to the MSI-X message: 129 queue pairs,
4,096 commands in flight, a 256-bit host DMA path, a 512 KiB data buffer and
Dataset Management with deferred deallocation. It targets 575 MHz on ASAP7
with one clock. Firmware on the embedded cores keeps the admin queue, the
FTL and NAND management, and reaches the block through a mailbox.

```
                 PCIe controller AXI bridge
          BAR0 AXI4 (64b)              host AXI4 (256b)
               |                          ^   |
        +------v------+   SQEs    +-------+---v--------+
        | 1 registers |---------->| 2 SQ arbiter and   |
        |  doorbells  |           |   fetcher          |
        | fw mailbox  |<--admin---+---------+----------+
        +--+-------^--+                     | I/O SQEs
  firmware |       |              +---------v----------+
 AXI4-Lite |       |              | 3 command table    |
           |       |              |   and validator    |
           |       |              +---------+----------+
           |  +----+---------+              | dispatch
           |  | 10 completion|<--+ +--------v----------+     +----------------+
           |  |    engine    |   | | 7 back-end        |<--->| 4 PRP and SGL  |
           |  |  MSI-X, CQs  |   | |   scheduler       |     |   walker       |
           |  +------+-------+   | | fill, compare,    |     +-------+--------+
           |         | CQEs      | | 9 protection      |             | segments
           |  +------v-------+   | +--+------+------+--+     +-------v--------+
           |  | 5 host DMA   |<--+----|------|------|------>| 6 data buffer  |
           |  |   engine     |<-------|------|------|------>| 128 x 4 KiB    |
           |  +--------------+        |      |      |       +----------------+
           |                   +------v------+      |
           |                   | 8 allocation|      | back-end data and responses
           |                   |   tracker   |      |
           |                   +--+-------+--+      |
  +--------v-------+    DRAM AXI4 |       | requests, hints
  | 11 exception   |     (bitmap) v       v         v
  |    path        |          controller DRAM     FTL back end
  +----------------+
```

## Features

The list below says what is built. The results section says what has been
measured, and the known-issues list in `doc/known_issues.rst` says what does
not work yet.

- Register file with CAP, CC, CSTS, AQA, ASQ and ACQ, SQ tail and CQ head
  doorbells for 129 queue pairs with invalid-doorbell detection, doorbells
  discarded around a controller reset, CC.EN and shutdown sequencing with
  firmware, mailbox both ways, firmware port with configuration tables for
  queues, namespaces and Dataset Management.
- Admin-first round robin and optional weighted round robin with an urgent
  class (selected by CC.AMS or by firmware), a pipelined fetch control that
  starts a fetch of up to eight SQEs every second cycle, CQ entries and
  mailbox space reserved before each fetch, SQE fetch data taken as each
  read returns with fetch order kept within each SQ, and SQ deletion under
  traffic with a per-SQ busy bit.
- 4,096 command tags and 4,096 commands in flight through a dispatch queue,
  (SQID, CID) conflict detection, opcode, namespace, LBA range, MDTS, FUSE,
  PSDT and PRP offset checks, Abort by (SQID, CID) with 07h, and 08h for
  the unstarted commands of a deleted SQ. A command whose namespace entry
  is written while it waits ends with 0Bh, however many times the entry is
  written.
- PRP walker with list chaining and SGL walker with data blocks, bit buckets
  and segments, any number of descriptors per unit, metadata in
  extended-LBA and separate (MPTR) formats. A walk that fails part way
  through a unit (a failed descriptor read, an invalid descriptor, a list
  that runs out) ends the unit with its status and frees its lane and slot. Eight lanes park units that
  wait for list or descriptor reads, so the reads of many commands overlap.
  SGL descriptors are read in blocks of up to 512 bytes, up to four blocks
  ahead of each lane's walk, and a unit's extents stream to the segmenter as
  its descriptors are taken.
- Host DMA engine with 128 read tags, completion reordering for in-order
  clients, direct placement into slots through a partial-word merge buffer,
  and one posted-write path that sends read units in the order in which
  their data arrives.
- Data buffer of 128 slots of 4 KiB plus metadata on 65 single-port
  256 x 256 RAMs, with slot words staggered across the 64 data banks so
  that four streams run at one beat a cycle each, including cut-through
  from the back end to the host.
- Back-end scheduler with 4 KiB units, lookup before slot grant, slot
  generations, Write Zeroes, Flush, Compare, Verify, deallocated-block fill,
  back-end timeout fencing, a slot trace port, and a shutdown drain that
  sets SHST to 10b only once the back end has answered its flush and the
  tracker has written the bitmap back to DRAM.
- Allocation tracker with a 256-entry pending-deallocate table, a
  hierarchical bitmap behind a pipelined 256-line cache with 48 misses
  outstanding, a walker, a Dataset Management engine with DMRL, DMRSL and
  DMSL clipping, 80h, 82h and 83h, hint records, a firmware command that
  formats a namespace or a block range of one through the pending table,
  and error records for bitmap DRAM errors. The walker clears no range
  before the back end has accepted the deallocates that it comes from, so a
  hard reset never leaves a range cleared in DRAM that the back end still
  holds, and it steps other ranges meanwhile. The
  cache's decide stage makes every decision from registers of the cycle
  before. A failed bitmap line
  write is kept and sent again a bounded number of times, and when it is
  given up the tracker enters its fatal state (CSTS.CFS), refuses the stale
  DRAM copy of the line and shows the line to firmware.
- T10 protection information: 16-bit guard CRC at one beat per cycle,
  reference and application tags for types 1 to 3, insert, check and strip.
- Completion engine with phase tags, CQ heads in RAM, SQ heads that read 0
  until an SQ's first fetch after its enable, CQ reservation, interrupt
  coalescing by count and time, MSI-X table and PBA with pending-on-unmask.
- Exception path with error log records (including posted-write errors,
  which name the failed write's kind and source),
  asynchronous events, a per-slot back-end watchdog and CSTS.CFS.
- Build options `PI_EN`, `SGL_EN` and `WRR_EN`, each linted, elaborated and
  tested cleared.
- Size parameters on the top and the eight largest units (queue pairs,
  tags, namespaces, vectors, slots, read tags, walker lanes, scheduler
  contexts, pending-table entries, cache sets, and the depths that follow
  none of these). The full sizes are the defaults of every build and test.
  The reduced sizes of `syn/sizes.mk` are the ones the layout uses, and the
  `layout` build of the top-level tests runs six tests at them.

## Running

You need Verilator 5.036 or newer, Yosys with `read_slang`, slang and
Python 3.11. `make test` makes its own Python environment in `build/venv`
from `dv/requirements.txt`.

The test command, which CI runs through `.ci/run`:

```
make formal
make top-build
make test coverage        # beside: make -j2 lint elab, make mutants
```

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each of the five builds (default, the three options cleared, and the reduced layout sizes) |
| `make elab` | slang driver analysis and Yosys elaboration of each build: no latch, loop, undriven or multiply driven net |
| `make top-build` | Builds the default top-level testbench once, with every core, for the tests and the mutant builds |
| `make test` | Unit testbenches (DMA engine, data buffer, walker and protection engine, tracker, scheduler splitter) and the top-level tests, with coverage collected |
| `make coverage` | Line, branch and test-plan cover point coverage of the top-level tests of the last `make test` |
| `make formal` | SymbiYosys proofs of tag uniqueness, the data buffer's slot allocator, split-versus-walker ordering, the walker's error handshake in reset and the scheduler splitter's unit handshake |
| `make mutants` | The 30 mutants, each on a copy of `rtl/` against the one test that catches it (`mutants-unit` and `mutants-top` run each half); the summary counts survivors by kind and fails on an open or unlisted one |
| `make model` | The three Murphi models of the tracker protocol (needs `rumur`, not run in CI) |
| `make synth` | ASAP7 synthesis bottom up, unit by unit, and timing of the linked top at both corners (not run in CI) |
| `make pnr` | ASAP7 place and route of each unit, one after another, a unit of more than 40,000 cells at the reduced sizes of `syn/sizes.mk`, the DMA engine as its four parts, the tracker as its 16 parts, the scheduler's three protection-dependent modules again with the engine and its splitter alone, with a check of every report; fails by name for a unit still past 40,000 cells (not run in CI) |
| `make gls` | Icarus simulation of the synthesized netlists from unknown values: every control output of `bnv_top` known after reset, then an idle 4 KiB write and read; fails by name on a missing netlist (not run in CI) |

## Results

Each figure names the make target and the test that measured it. Targets
are the requirements' figures, measured with host reads answered after 400
cycles, the back end after 2,000 cycles and DRAM after 60 cycles.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Idle 4 KiB read, in-controller, cold bitmap cache | at most 150 cycles | 141 cycles | `make test`, `ReadWriteTest` |
| Idle 4 KiB write, in-controller | at most 200 cycles | 84 cycles | `make test`, `ReadWriteTest` |
| 256-range deallocate, CQE beyond the range-list read | at most 800 cycles | 563 cycles | `make test`, `DsmTest` |
| Two 256-range deallocates rung together, each CQE beyond its range-list read | at most 800 cycles | 563 and 3,963 cycles (missed) | `make test`, `DsmPairTest` |
| 128 queues of 32 random 4 KiB reads, all 4,096 rung at once, p99.9 in-controller, with slot waits on the host or back end counted as host or back-end waits (`dv/README.rst`, Slot waits) | at most 600 cycles | 418 cycles (met) | `make test`, `LoadedReadTest` |
| Same case, host-write utilization | at least 90 % | 95.8 % (met) | `make test`, `LoadedReadTest` |
| Same case with a back end that serves due reads back to back at one beat a cycle, DRAM returning one line read every 3.3 to 3.5 cycles, p99.9 in-controller | at most 600 cycles | 775 cycles (missed), median 179 | `make test`, `LoadedReadStreamTest` |
| Same case and back end, host-write utilization | at least 90 % | 98.0 % (met) | `make test`, `LoadedReadStreamTest` |
| 128 KiB reads and writes on 8 queues at depth 4, PRP: host-write and host-read utilization | at least 90 % | reads 94.5 %, writes 96.9 % | `make test`, `LargeTransferTest` |
| Same with SGLs of 4 KiB data blocks | at least 90 % | reads 94.5 %, writes 96.8 % | `make test`, `LargeTransferTest` |
| CC.EN cleared with 4,096 reads queued, RDY clear after the last back-end response | at most 5,000 cycles | 42 cycles | `make test`, `DisableTest` |
| CC.EN cleared with every slot held by a Read of never-written blocks, no back-end request sent, RDY clear after the CC write | at most 5,000 cycles | 848 cycles | `make test`, `ResetFilledReadsTest` |
| CC.EN cleared under the loaded reads with the streaming back end, RDY clear after the last back-end response | at most 5,000 cycles | 19 cycles | `make test`, `ResetStreamLoadTest` |
| 128 cold reads from 16 SQs, first back-end requests | one command per 2 cycles | 4.04 cycles a command (missed) | `make test`, `SqeBurstTest` |
| Line and branch coverage of the default top-level build, test-plan cover points | 90 %, 90 %, all | 96.5 %, 96.7 %, 46 of 46 | `make test coverage` |
| Tracker alone: random cold lookups with 60-cycle DRAM reads | none | 0.503 lookups a cycle | `make test`, `test_trk.py` (`CacheRateTest`) |
| Tracker alone: 128 lookups on distinct cold level 0 lines | 0.5 lookups a cycle | 0.518 (247 cycles) | `make test`, `test_trk.py` (`ColdLineBurstTest`) |
| Tracker alone: a cold lookup and a read of each of 128 commands | 1 operation a cycle | 1.0 (256 in 256 cycles) | `make test`, `test_trk.py` (`ColdMixBurstTest`) |
| Tracker alone: burst of 128 cold lookups drained | none | 482 cycles | `make test`, `test_trk.py` (`LookupBurstTest`) |
| DMA engine alone: host-to-slot and slot-to-host rate | one beat a cycle | 0.991 and 0.992 beats a cycle | `make test`, `test_dma.py` (`ThroughputTest`) |
| DMA engine alone: write channel busy with units ready in random order, landed and streamed | none | 0.993 and 0.993 | `make test`, `test_dma.py` (`C2hDataOrderRateTest`) |
| Data buffer alone: four streams at once, each | none | at least 0.9916 beats a requesting cycle | `make test`, `test_buf.py` (`RateTest`) |
| Walker alone: 16 commands of 128 KiB (PRP and SGL) with 400-cycle list reads | none | 25.2 cycles a unit, 29 reads outstanding | `make test`, `test_walk.py` (`list_read_rate`) |
| Walker alone: 128 SGL units of 4 KiB over 64 data blocks each | 128 cycles a unit | 114.8 cycles a unit | `make test`, `test_walk.py` (`sgl_small_descriptor_rate`) |
| Linked top, WC setup WNS at 575 MHz (1,739 ps), whole design | not negative | +14.7 ps, TNS 0 | `make synth` |
| Every unit alone, same figure | not negative | at least +15.5 ps (scheduler), tracker +226.6 ps | `make synth` |
| Register file layout: setup WNS at WC, hold WNS at BC, routed nets, DRC | not negative, all, 0 | +254.5 ps, +26.4 ps, all 18,545, 0 | `BNV_TOP=bnv_regs make pnr` |
| Protection engine read side layout, same figures | not negative, all, 0 | +331.3 ps, +31.0 ps, all 12,180, 0 | `BNV_TOP=bnv_pi_rd make pnr` |
| Protection engine write side layout, same figures | not negative, all, 0 | +372.9 ps, +32.4 ps, all 12,100, 0 | `BNV_TOP=bnv_pi_wr make pnr` |
| Exception path layout, same figures | not negative, all, 0 | +406.9 ps, +4.6 ps, all 13,437, 0 | `BNV_TOP=bnv_exc make pnr` |
| Completion engine layout at 9 queues and 9 vectors, same figures | not negative, all, 0 | +138.9 ps, +26.9 ps, all 27,822, 0 | `BNV_TOP=bnv_cpl_engine make pnr` |
| SQ arbiter layout at 9 queues, 256 tags and 8 fetch entries, same figures | not negative, all, 0 | +119.8 ps, +27.8 ps, all 27,481, 0 | `BNV_TOP=bnv_sq_arb make pnr` |
| Walker layout at one lane and 256 tags, same figures | not negative, all, 0 | +43.2 ps, +17.2 ps, all 29,454, 0 | `BNV_TOP=bnv_walker make pnr` |
| Scheduler read path with the protection engine, same figures | not negative, all, 0 | +56.2 ps, +1.5 ps, all 19,744, 0 | `BNV_TOP=bnv_be_rd_path make pnr` |
| Scheduler write path with the protection engine, same figures | not negative, all, 0 | +294.3 ps, +1.2 ps, all 18,119, 0 | `BNV_TOP=bnv_be_wr_path make pnr` |
| Scheduler look-ahead with the protection engine, same figures | not negative, all, 0 | +167.1 ps, +6.5 ps, all 4,882, 0 | `BNV_TOP=bnv_sched_lookahead make pnr` |
| Scheduler splitter and contexts at 9 queues and 32 contexts, same figures | not negative, all, 0 | +125.2 ps, +11.3 ps, all 10,483, 0 | `BNV_TOP=bnv_sched_ctl make pnr` |
| Tracker DRAM master layout, same figures | not negative, all, 0 | +12.0 ps, +2.3 ps, all 14,141, 0 | `BNV_TOP=bnv_trk_dram make pnr` |
| Tracker pipeline layout at 8 entries, same figures | not negative, all, 0 | +184.0 ps, +25.1 ps, all 20,401, 0 | `BNV_TOP=bnv_trk_pipe make pnr` |
| DMA park layout at 16 slots and 64 entries, same figures | not negative, all, 0 | +281.0 ps, +17.0 ps, all 12,148, 0 | `BNV_TOP=bnv_dma_park make pnr` |

The loaded case meets both its targets with the default back-end model,
which serves one read at a time. With a back end that streams read data at
its full rate it misses the p99.9 target, because the first wave of cold
bitmap lookups waits for the DRAM model's line reads. That case, the burst
of cold reads and the pair of 256-range deallocates miss their targets, and
`doc/known_issues.rst` gives the measured causes. Synthesis and layout results are in
`doc/synthesis.rst`. `make synth` of this tree times the whole design and
every unit with positive setup slack at the slow corner. Hold fails before
placement only where a flop drives a macro pin directly (at worst -12.0 ps
at BC), which the layouts repair after the clock tree. The scheduler's splitter, the tracker's DRAM
master and pipeline and the DMA engine's park, whose RTL this tree
changes, were laid out with it. With the exception path, the register file, both sides of the protection
engine, the completion engine, the SQ arbiter, the walker and the
scheduler's read path, write path and look-ahead, whose RTL this tree does
not change, they pass `make pnr`: every net routed, no DRC violation, setup
at least +12.0 ps at WC and hold at least +1.2 ps at BC. The park's layout
ran beside CI, with the load up to 20.2, so its figures are to be confirmed
on a quiet machine. The command table and the data buffer failed their global routes twice with
congestion, and the rest of the scheduler, the DMA engine's other parts
and 14 of the tracker's 16 parts have no layout of this tree's RTL
(`doc/synthesis.rst`, Not laid out). No unit that was signed off before
changed, so no ECO was made and the tree holds no ECO scripts. `make gls`
has not been run on the whole netlist of this tree. No release is stated
(`doc/known_issues.rst`, Release state).

## Continuous integration

CI runs `bash .ci/run` on a fresh clone. The script installs the tools that
are missing and runs the proofs (`make formal`) on their own first, because
their time-outs count wall-clock time. It then builds the default testbench
once with every core (`make top-build`) and runs three jobs side by side:

| Job | Priority | Commands |
| --- | --- | --- |
| Tests | normal | `make test coverage`, one pytest worker a core, the long tests first |
| Static checks | `nice -n 5` | `make -j2 lint elab` |
| Mutants | `nice -n 5` | `make mutants`, each row against the one test that catches it |

The run fails when any job fails. Its last line gives the wall time and the
CPU time (user and system) of every process that it waited for. The budget
is 30 minutes of wall time on eight cores and 150 minutes of CPU time, so
that a two-core machine also finishes within two hours.

`.ci/run` in a fresh clone with an empty HOME, on eight cores, took 18
minutes 33 seconds of wall time and 116.2 minutes of CPU time, with at
most one probe simulation beside it. The
jobs took these CPU times in that run:

| Job | CPU time | Reported by |
| --- | --- | --- |
| Tests, `make test coverage` (165 tests) | 79.7 min | `make test` (`build/test_cpu.tsv`) |
| Mutants, `make mutants` (30 rows) | 25.2 min | `make mutants` |
| Proofs, Python environment, default testbench build, lint and elaboration, coverage | 11.3 min | the rest of the run |
| Whole run | 116.2 min | the last `ci:` line |

The testbenches are built without the `--public-flat-rw` option that the
cocotb runner passes, which halved the CPU time of most tests, and a
mutant's testbench is built without coverage at `-O0` with ccache reusing
the objects of an unchanged build (`dv/README.rst`, `doc/mutants.rst`).

To measure a run yourself, use a quiet machine:

```
/usr/bin/time -v -o ci-time.txt bash .ci/run 2>&1 | tee ci.log
```

The last `ci:` line of `ci.log` gives both figures. `make test` ends with
the CPU time of every test (also in `build/test_cpu.tsv`), and `make
mutants` prints the CPU time of every row and its total.

## Documents

- `doc/interface.rst`: ports, registers and rules, enough to verify from
- `doc/microarchitecture.rst`: units and the streams between them
- `doc/tracker_protocol.rst`: the tracker protocol models
- `doc/design_review.rst`: review findings and their tests
- `doc/known_issues.rst`: what does not work yet
- `doc/formal.rst`, `doc/mutants.rst`, `doc/synthesis.rst`: proofs, mutants,
  synthesis and timing
- `dv/README.rst`: the verification environment and the tests
- `sw/bnv_regs.h`: register header for BAR0 and the firmware port
