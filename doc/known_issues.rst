Known issues
============

Each entry is one line of fact and one reason. Failing tests stay in the
suite, marked as expected failures so that CI passes, and are listed here.
A figure names the make target and the test that measured it.

Release state
-------------

No release is stated. A release needs ``make synth`` with no negative setup
slack, which this tree has (+14.7 ps at WC for the linked top), every unit
or part through ``make pnr``, ``make gls`` passing, and no known data
corruption or hang. The list below holds no confirmed data corruption or
hang. A slow SQ deletion and a possible hang found by a probe are not yet
reduced (`Weaknesses found by reasoning or probes`_, first rows).
What still stands between this tree and a release is in `Not built or not
run`_ and in the missed targets.

Every entry below is of one of three classes:

* a missed target, where a figure of the requirements is not reached;
* not built or not run, where a required run or part is missing;
* a weakness, where no wrong data and no hang results, but a cost, a
  limit or a gap in the tests remains.

The defects last found at the top level were fixed, each with a test that
failed before: the scheduler's splitter offered a command's last unit
while its end record had no room, so the look-ahead took the unit again
(``test_sched.py::test_sched_ctl``, ``LastUnitEndFullDeletionTest`` and
``LastUnitEndFullAbortTest``, and the ``sched_ctl`` proof), a DRAM B response with an ID that no write uses retired a
bitmap line write (``StaleDramResponseTest``, ``StaleDramMixTest``,
``test_trk.py::DramForeignBidTest``), fills not yet started were served
during a controller reset (``ResetFilledReadsTest``), the walker waited for
every queued deallocate rather than those of its own entry
(``test_trk.py::DeallocSlowPairTest``, ``DeallocHeldSplitTest``), the host
write channel lost cycles between units and posted writes
(``test_dma.py::C2hBackToBackRateTest``), and the park released segments
with data during a controller reset (``test_dma.py::StopParkTest``).

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status and reason
   * - ``SqeBurstTest`` and ``FrontendBurstTest`` (128 cold reads from 16
       SQs)
     - Miss the rate of one command per two cycles from SQE arrival to the
       first back-end request (``make test``). The SQEs arrive over 284
       cycles and the first back-end requests follow over 513 cycles, 4.04
       cycles a command, 117 of the 128 past the rate-latency bound and the
       worst by 149 cycles
       (``SqeBurstTest``). The limit is the cold lookups' bitmap line reads,
       one every 3.42 cycles, because the testbench's DRAM model leaves two
       idle cycles after each single-beat read. Lookup answers therefore
       leave the tracker at 0.294 a cycle over their span, and slot bind
       runs at 0.360 a cycle while offered
       (``FrontendBurstTest``). The tracker takes 0.911 operations a cycle
       while offered, and 1.0 in its own testbench (``ColdMixBurstTest``).
       The figure depends on the order in which the DRAM model returns
       due reads, which it draws at random: the cold lookups share their
       level 1 and 2 lines, so they replay in the order they parked, one
       late fill holds back every lookup behind it, and the 48-entry park
       fills. Over seeds 1 to 4 the same test took 558, 486, 501 and 498
       cycles, and with reads returned in order (``BNV_REORDER=0``) 381
       cycles (3.00 a command). Each of these runs was outside the suite.
       A lookup that did not park behind another parked lookup on a shared
       line that neither writes would remove the chain. That changes the
       tracker protocol's park rule, so it is not made here.
       On an earlier tree, with the DRAM model returning reads back to
       back, measured with a changed copy of the testbench settings that is
       not in the suite,
       ``SqeBurstTest`` passes (2.97 cycles a command, 4 cycles inside the
       bound) and ``FrontendBurstTest`` fails only at slot bind, 0.339 a
       cycle while offered.
   * - ``DsmPairTest`` (two 256-range deallocates rung together)
     - Misses the 800-cycle target for the second command (``make test``).
       Each command has 256 ranges of 1 to 2\ :sup:`20` blocks at distinct
       2\ :sup:`24`-block steps. The first CQE comes 563 cycles after its
       range-list read and the second 3,963 cycles after its own (3,963 to
       4,070 over six seeds). The second command's job starts only when the
       first is done, and its first ``BE_DEALLOC`` leaves about 770 cycles
       after its range list arrived. The pending table then holds the first
       command's 256 entries, so each further insert waits for the walker
       to retire an entry. Its requests leave 12.4 cycles apart, measured
       at the ports. Even with a free entry for every insert the second CQE
       would come about 1,050 cycles after its range list, estimated from
       the measured parts.
   * - ``LoadedReadStreamTest`` (128 queues of 32 random 4 KiB reads, back
       end streaming at one beat a cycle)
     - Misses the p99.9 target of 600 cycles (``make test``). p99.9 of
       in-controller latency is 775 cycles, the median 179 and host-write
       utilization 98.0 %, and the host write channel carries a data,
       CQE or MSI-X beat in every cycle of the middle half of the run. The
       tail is the first wave of about 128 reads, rung in the first 40
       cycles of the doorbells. Their blocks are random over 2\ :sup:`24`,
       so each cold lookup reads its level 0 line and most also a level 1
       line from DRAM (298 line reads in the first 1,500 cycles). The DRAM
       model returns one line read every 3.3 to 3.5 cycles, so slot grants
       run at 0.14 a cycle while slots are free, and the worst reads are
       charged about 600 cycles between SQE and slot grant. With a DRAM
       model that returns reads back to back, measured with a changed copy
       of the testbench that is not in the suite, p99.9 is 365 cycles. The
       requirements give no DRAM latency or read rate. Fewer
       start-up line reads would need a change of the tracker's park rule
       (see ``SqeBurstTest``), which would still leave about 600 cycles by
       estimate.

Not built or not run
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - ``make pnr`` on every unit
     - Fails. Every unit has a layout size below 40,000 cells, and the DMA
       engine and the tracker are laid out as parts (their glue, 18 and 145
       cells, is in no layout). The scheduler is laid out as its rest at
       ``PI_EN`` 0 and its three modules that change with the protection
       engine at ``PI_EN`` 1. These pass ``BNV_TOP=<unit> make pnr`` (setup
       at least +12.0 ps at WC, hold at least +1.2 ps at BC, every net
       routed, no DRC violation): the exception path, the register file,
       both protection-engine sides, the completion engine, the SQ arbiter,
       the walker, the scheduler's read path, write path and look-ahead,
       the scheduler's splitter and the DMA engine's park, both with a
       20 ps hold margin, and the tracker's DRAM master and pipeline. The park's layout ran with the load up to
       20.2 on eight cores and is to be run again on a quiet machine. The
       command table failed its global route twice with congestion (total
       overflow 10 at 40 % utilization, 2,409 at 30 %), and the data buffer
       twice (63 regions at 40 %, overflow 83 at 25 %), so both are missed
       layouts after two attempts. Later data buffer layouts with a wider
       macro halo passed the global route, and the last was stopped in its
       detailed route at 21.7 GiB. The rest of the scheduler, the DMA
       engine's read, placement and write parts and 14 of the tracker's 16
       parts have no layout of this tree's RTL (``doc/synthesis.rst``, Not
       laid out). The rest of the scheduler includes the splitter, which
       passes alone.
   * - Gate-level test of the whole netlist
     - Not run to the end. A ``make gls`` of this tree's netlists was
       stopped in Icarus's compile, at 11 GB and growing, to leave memory
       for a layout. Each unit's netlist alone left reset with its control
       outputs known on earlier trees (the DMA engine's at both sizes,
       ``BNV_GLS_TOP=bnv_host_dma make gls``), and none was run on the
       units that this tree changes.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Top level, SQ deletion
     - A random probe at the layout sizes, outside the suite and not in the
       tree, deleted SQs with 250 commands in flight, every partner always
       ready and back-end reads answered after 2,000 cycles. Four deletions
       in one run did not end within the firmware model's 64,000 cycles of
       BUSY polling, and their started commands completed 10,000 to
       13,000 cycles after the polling stopped (for one SQ within 300
       cycles). The tree before the splitter's offer change fails the same
       way at the same cycle. It was not reduced, so it is not known
       whether the in-order dispatch queue (next row) explains the time,
       or whether the polling itself holds the commands back.
   * - Testbench, firmware model
     - ``FirmwareModel._push_admin`` pushes an admin completion without
       reading ``MBOX_CQ_SPACE``, so a push into the full four-entry
       mailbox is dropped as the register interface states, and the test
       sees no CQE for that admin command. The probe met it with the host
       W channel busy 85 % of cycles (two Abort completions lost). No test
       of the suite is known to fill the mailbox.
   * - Top level, possible hang
     - Two earlier versions of the same probe left commands without a CQE
       for 150,000 cycles with the host R and W channels stalled 60 to
       85 % of cycles. One of them counted a read of an SQ entry from an
       earlier lap as a fetch and left host R ready in about 0.5 % of
       cycles, and the other cannot be run again. A corrected probe ran
       28 seeds (20.8 million cycles, with Aborts, deletions and controller
       resets) with every command completed, so both are most likely errors
       of the probe, which is not proven.
   * - Command table
     - The dispatch queue is in order, so a queued command of a deleted SQ
       completes with 08h only after the live commands ahead of it get
       scheduler contexts, and the SQ's BUSY bit stays set until then.
   * - Command table
     - SQID, namespace and SLBA bits 35:0 (49 bits a tag) are held both in
       the dispatch queue and in the completion context, because reading
       them from the completion context at dispatch would give that RAM a
       second reader. The scheduler's Dataset Management RAM keeps the
       namespace entry of each of its 256 contexts (86 bits each).
   * - Command table
     - An SQE that has been read from host memory but still waits in the
       fetch store behind an earlier read of its SQ, or in the arbiter while
       the command table is stalled, is not in flight, so an Abort then
       answers NOT_ABORTED = 1 and the command runs. An Abort
       that finds no answer within 48 cycles also answers 1 and changes
       nothing, which keeps the answer within 64 cycles.
   * - Exception path
     - The error log record of a failed data write gives the burst's host
       address but not its command (SQID FFh, CID FFFFh), because the write
       path holds only the command's tag, and the tag can be reused before
       the data's write response returns. A per-tag copy of SQID and CID
       would cost a 4,096 x 24-bit RAM.
   * - Host DMA engine
     - The merge entries' 16 x 256 RAM uses a quarter of each of four
       ``fakeregfile_64x64`` macros, because an entry is read and written
       whole in one cycle and 64 rows is the smallest macro. The posted-write
       table (1,024 x 61 bits) fills 95 % of its eight
       ``fakeregfile_128x64`` macros.
   * - Host DMA engine
     - The write path does not drop a segment that it has taken, so during
       a controller reset up to three slot-to-host segments taken before
       CC.EN cleared (two queued and the one being sent) are still written
       whole before the engine reports idle, with no byte strobe on the
       beats formed after the clear. That adds at most 384 W beats to the
       reset. Every other segment leaves the park as a bit bucket. With the
       host W channel paused 40 % of cycles, RDY clears 33 cycles after the
       last back-end response (``DisableLargeReadTest``).
   * - Back-end scheduler
     - Its setup slack at WC in ``make synth`` is +15.5 ps, the lowest of
       any unit, on a 31-level path from the look-ahead's ring RAM through
       the splitter's ring-head cancel check to the response stage. The
       path does not pass the splitter's offer change, and its loss
       (213 ps) is in the look-ahead and the response stage, whose RTL did
       not change but whose netlists differ from those of the tree before
       it (``doc/synthesis.rst``, Results). A change on that path must be
       timed again.
   * - SQ arbiter
     - During a controller reset, fetch reads held in the fetch store leave
       in their SQ's order rather than as soon as their beats are in, so
       RDY waits for the slowest outstanding fetch read.
   * - Allocation tracker
     - A bitmap line whose write was given up reads as all ones (written)
       until a later write of it lands, so a deallocated block on it reads
       the back end's fill, and a DULBE read of it ends with 87h only
       through the back end's no-data flag. The tracker is then in its
       fatal state (CSTS.CFS), and every re-read of the line adds an
       Unrecovered Read Error record.
   * - Allocation tracker
     - The given-up lines are held in four registers that a hard reset
       clears. Firmware must read ``FAIL_STATUS`` and ``FAIL_LINE_*`` and
       repair those lines before the reset and before ``RELOAD``. With more
       than four lines given up (``OVERFLOW``), the documented repair
       rebuilds the bitmap from the FTL, and no test runs it.
   * - Allocation tracker
     - A write is sent at most 1 + 4 x (writes ahead + 1) times, because
       every resend repeats the writes behind the failed one. The worst
       case to give up is derived as 65 x (L + 20) cycles for a write
       response latency L (3,900 at 40 cycles), not measured, so with slow
       DRAM responses a controller reset can take longer than the 5,000
       cycles of the quiescence target while CFS is set. Sixteen writes
       that always fail took 973 cycles in ``DramRetryBoundTest``.
   * - Allocation tracker
     - A hard reset in the middle of retries can leave a parent bit written
       while the failed child line is not, so earlier deallocated blocks of
       that child read as written after the reset. The back end still
       fills them, and the message model does not cover DRAM errors.
   * - Allocation tracker
     - A dirty flag one cycle old can start a second write-back of a line
       that is already clean, which rewrites the same contents at the cost
       of one DRAM write. The ports ``o_busy_lines`` and ``o_write_lines``
       of ``bnv_trk_lines`` feed only assertions and stay in the netlist.
   * - Allocation tracker
     - The pending table's free-entry count is registered and shows a freed
       entry a cycle late, and inserts pass a two-entry buffer.
       ``FirmwareFlushTest`` took 941 cycles against 876 before the change
       (``test_trk.py``), and the cause of that difference was not found.
   * - Allocation tracker
     - ``ModelWritebackRaceTest`` is not known to reach the race that the
       cache model found (no set showed the line written twice in the
       window), so it asserts only the data. ``WritebackReuseTest`` is the
       case that fails on a cache without the write-back hold, and no
       top-level test forces that race.
   * - Allocation tracker
     - Of the tracker's 16 layout parts, ``bnv_trk_lines`` is the largest at
       37,259 cells, 2,741 under the limit, so a change of its line stages
       needs a new count at the layout sizes. Its 145 glue cells are in no
       part, and several small parts have many ports for their size
       (``bnv_trk_decide`` 3,450 port bits on 9,784 cells).
   * - Allocation tracker
     - Repeated code that the split left: the function that gives a cache
       line's level is copied in five modules (``bnv_trk_cache``,
       ``bnv_trk_decide``, ``bnv_trk_fill``, ``bnv_trk_flush`` and
       ``bnv_trk_tags``), because its width follows each module's line
       parameter, ``bnv_trk_flight`` decodes its busy and written lines in
       two loops of the same shape, and ``WritebackReuseTest`` repeats the
       body of its rounds. Found by a duplicate-code scan, not changed.
   * - Command table
     - The dispatch queue learns that a command's namespace entry was
       written while the command waited in the validator's output register
       from one flop of the validator, in place of a count compare in the
       push cycle (``a_push_ns_changed`` asserts on every push that the two
       agree). No test writes an entry while a command waits there, so the
       flop is never set at a push in the suite. A bench outside the suite
       (validator and namespace table with random writes and output ready)
       compared the two over 102,177 output cycles, 1,471 pushes with the
       flop set, and found no difference.
   * - Command table
     - ``NamespaceWrapTest`` writes each namespace entry with its own
       values, so a wrong dispatch shows as a wrong status rather than as
       wrong data, and the cycle boundaries of the write window in ``sqe``
       and ``disp`` cycles are worked out by hand with no directed test at
       them. No directed test sends a Flush to an active namespace whose
       entry is all zero.
   * - Allocation tracker
     - Cold lookups that share their level 1 and level 2 lines wait for
       each other in arrival order. With fills returning out of order (0 to
       20 random extra DRAM cycles) 128 cold lookups took 317 cycles against
       306 when lookups do not wait on parked lookups, measured with a
       changed copy of ``ColdLineBurstTest`` that is not in the suite.
   * - Allocation tracker
     - A DSM command that arrives during a format waits for the format's
       DONE, because the two engines share the insert and hint ports and
       their records must not mix.
   * - Allocation tracker
     - The right part of a split that cuts an entry whose ``BE_DEALLOC``
       the back end has not accepted takes the newest insert number, so it
       waits for every insert issued before the split (at most seven), not
       only for those it comes from. An accepted entry whose number comes
       round again waits until the insert that now holds the number is
       accepted. While the back end holds its ready low, an insert waits at
       the table stage once the back-end queue is full and the pipeline
       stops behind it, so the walker, a firmware ``FLUSH`` and a write
       that splits an entry of a full table then wait for the back end.
   * - Back-end scheduler
     - An error status on the shutdown's drain flush is reported nowhere
       (no record, event or CSTS.CFS), because the back end is the
       firmware's own FTL. A back end that is slower than WD_TIMEOUT but
       answers the drain flush before the tracker's drain answer arms the
       watchdog is never flagged. A Dataset Management command that a host
       submits after CC.SHN still sends its deallocates behind the drain
       flush.
   * - PRP and SGL walker
     - The eight lanes add about 50 Kbit of flops over a single front end.
       With more SGL commands than lanes, a command reads the rest of its
       partly used descriptor block again each time it returns to a lane,
       and the blocks that its lane read ahead during its last unit are
       discarded (up to four reads a lane change). One PRP command alone
       runs at 52.4 cycles a unit (``test_walk.py``,
       ``list_read_overlap``).
   * - Host DMA engine
     - A host B response whose ID is not 0 is dropped as stale, but no test
       sends one while a write is outstanding (``StaleResponseTest`` sends
       it only when none is), so that case was checked by reading the RTL
       only.
   * - PRP and SGL walker
     - The walker's front end takes a unit request only in its idle state,
       and a unit whose command is not in a lane passes three states
       before the next request is taken, so slot bind is held to one unit
       every three cycles, below the rate of one command every two cycles.
       Found by reading the RTL while the loaded-read tail was measured,
       and not probed by a test. It fits the 0.339 slot binds a cycle
       recorded with a faster DRAM model under ``FrontendBurstTest``.
   * - Data buffer manager
     - Timed only before placement (+176.7 ps of setup slack at the slow
       corner, ``make synth``), with no wire delay across the 65 macros. A host read loses about two cycles a unit (one at each new
       slot, one before the metadata words), 0.9916 beats a cycle in
       ``test_buf.py`` RateTest.
   * - Host DMA engine
     - ``test_dma.py`` MergeStressTest reaches 123 of the 128 read tags at
       once, because the 512-beat landing queue limits reads of 16 to 17
       beats.
   * - Completion engine
     - 60,215 cells and 9,623 flops (``make synth``). The coalescing block
       (17,381 cells) and the SQ heads and map remain the largest parts
       after the CQ state. Their RAMs (coalescing counts and stamps 2,451
       bits, SQ heads and map 3,096) are below the macro size and stay
       flops. A configuration read of the CQ table waits a cycle for each
       table write that reads the RAM in its place, so 14 or more table
       writes in consecutive cycles would pass the bus's limit of 16 cycles
       for the answer. No test writes the table that fast.
   * - Back-end scheduler
     - An Abort by tag still compares the tag with all 256 contexts in one
       cycle (``bnv_sched_cam``, 3,072 flops and 15,604 cells), because a
       tag-to-context RAM would need 4,096 entries. An Abort of a parked
       command of an SQ that was deleted before it is handled by the SQ
       epoch check (``a_tag_apply_mirror`` and ``a_done_status`` assert
       the outcome in every test), but no directed test makes that case.
   * - Host DMA engine
     - A cancel in the cycle of a drain read, or in the cycle after it,
       buckets that read through a bypass. No test times a cancel into
       those cycles, so the bypass is not forced by a test.
   * - Allocation tracker
     - The cache parks an operation on a line in the cycle in which another
       operation leaves the same line. The hold flag must stay set then,
       which ``a_park_holds`` and ``a_parked_held`` assert, but no directed
       test forces that cycle.
   * - Testbenches
     - ``LargeTransferTest`` runs at queue depth 4 on 8 queues rather than
       32, because depth 32 needs about 4 million simulated cycles. It is
       the only test that sets the host model's ``host_back_to_back``
       option, because the default host model leaves two idle cycles after
       each read burst, which caps the host read channel at 88.9 %. The overlap
       tests run the back end at 600 cycles plus up to 900 of jitter to stay
       short. The end of a controller reset or a shutdown shows at no port,
       so the tests take the first cycle after it from a FW_STATUS read,
       a few cycles after the internal end. On the reduced builds
       (``test_reduced``) only the tests whose outcome depends on the omitted
       feature run, with ``OverlapTrafficTest`` on each as a traffic sample.
       Seventeen runs of six error, reset and traffic tests on the reduced
       builds were dropped to fit the CI time, and those tests still run on
       the default build. The host model never interleaves read beats of
       different AXI IDs, so the fetch store's handling of interleaved
       returns is not tested, and the pipelined fetch control has no bench
       of its own. The long top-level tests have not been shortened by
       cutting idle cycles.
   * - Testbenches
     - The DRAM model answers a write right after its last data beat, so
       ``WritebackOrderTest`` can order the line's read again only against
       that beat (4 cycles apart in its run). The bitmap write-fault tests
       run one seed on the default build, and a hard reset during retries
       and a fifth given-up line are tested only in the tracker's
       testbench.
   * - Testbenches
     - The layout build (``test_layout``) runs six tests. The tests of
       namespaces with metadata or PI, of the loaded and 4,096-command
       figures, ``DsmTest`` and the coalescing, reset, Abort and SQ deletion
       tests run on the full-size builds only, so those paths are not tested
       at the reduced sizes, and the layout build collects no coverage.
   * - Testbenches
     - ``ArbitrationTest`` checks round robin by the order of completions,
       which follows the order in which the host model returns the fetch
       reads, drawn at random between read IDs. It passes at seed 20261.
       ``ReducedFeatureTest`` on the build without WRR had the same check
       and counted 48 of 96 against 64 while its fetch reads alternated
       exactly, so it now checks the order of the fetch reads instead.
   * - Proofs
     - The proof time-outs count wall-clock time (120 s for ``xerr_reset``
       and ``buf_alloc``), and ``xerr_reset`` timed out with two proofs at
       a time on a loaded machine, so ``.ci/run`` runs the proofs alone
       before the tests.
