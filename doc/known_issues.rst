Known issues
============

Each entry is one line of fact and one reason. Failing tests stay in the
suite, marked as expected failures so that CI passes, and are listed here.
A figure names the make target and the test that measured it.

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
       cycles and the first back-end requests follow over 500 cycles, 3.94
       cycles a command, 117 of the 128 past the rate-latency bound and the
       worst by 134 cycles
       (``SqeBurstTest``). The limit is the cold lookups' bitmap line reads,
       one every 3.28 cycles, because the testbench's DRAM model leaves two
       idle cycles after each single-beat read. Lookup answers therefore
       leave the tracker at 0.269 a cycle, and slot bind runs at 0.357 a
       cycle while offered
       (``FrontendBurstTest``). The tracker takes 0.895 operations a cycle
       while offered, and 1.0 in its own testbench (``ColdMixBurstTest``).
       With the DRAM model returning reads back to back, measured with a
       changed copy of the testbench settings that is not in the suite,
       ``SqeBurstTest`` passes (2.97 cycles a command, 4 cycles inside the
       bound) and ``FrontendBurstTest`` fails only at slot bind, 0.339 a
       cycle while offered.
   * - ``make synth`` of the full design
     - Fails. On this tree seven units have netlists (``doc/synthesis.rst``):
       the completion engine (+100.5 ps WC setup before its CQ state moved
       into RAM, 60,001 cells after and not timed since), data buffer (+176.7 ps),
       exception path (+730.3 ps), register file (+559.3 ps), the two
       protection-engine sides (+501.7 and +485.2 ps), and the SQ arbiter
       (+103.7 ps, after its fetch return was registered to fix a -92.4 ps
       path from ``i_fetch_beat_entry``). The
       command table, DMA engine, scheduler and tracker did not finish in
       45 minutes with their submodules kept (in ABC on ``bnv_cmd_queue``,
       ``bnv_dma_place`` and ``bnv_sched_ctl``, and in the fine passes for
       the tracker), and the walker was not run again (its two failing paths, -1,531.4 ps
       from the lane FIFO count to the context RAM address and -1,043.5 ps
       from the ``xfer_r`` lane decode, are restructured in the RTL but not
       timed again, because its own run stopped at the 30-minute limit
       under load), so the top is timed with those five as black boxes (+138.7
       ps WC setup). The runs shared eight cores at load averages of 19 to
       35, so their run times are not figures. Hold fails by 6.9 to 11.9
       ps at BC where a flop drives a macro pin directly, which the
       layout's hold repair after clock-tree synthesis fixes (``make pnr``
       of the exception path).

Not built yet
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - ``make pnr`` on every unit and a gate-level test of the netlist
     - Fails. ``make pnr`` lays out the units of at most 40,000 cells whole
       and names the others. The SQ arbiter (165,426 cells), completion
       engine (122,126), data buffer (108,907) and walker (333,865) are
       past the limit, and the command table, DMA engine, scheduler and
       tracker have no finished synthesis, so eight units wait for size
       parameters, which are not built. Of the four units under the limit,
       the register file and both protection-engine sides pass
       ``BNV_TOP=<unit> make pnr`` with the port delays taken from a flop's
       clock pin (setup +254.5, +331.3 and +372.9 ps at WC, hold +26.4,
       +31.0 and +32.4 ps at BC). The exception path passed with the
       earlier constraints. ``make gls`` fails: in the gate simulation from
       unknown values, the DMA engine's ``o_host_wvalid`` and
       ``o_sent_valid`` turn unknown in the first cycles after reset,
       because the count of the W beat FIFO ``u_wr.u_wbeat`` takes an
       unknown value from the FIFO's unreset head fields through gates in
       which the zero count does not control the pop, so the idle 4 KiB
       write and read do not run on the netlist.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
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
     - The namespace write count is 8 bits, so a command whose namespace
       entry is written a multiple of 256 times while it waits in the
       dispatch queue is dispatched with the new entry while its walker
       context holds the old format.
   * - Command table
     - The dispatch queue still keeps its queued flags and Abort marks in
       two 4,096-bit flop vectors, each read through a 4,096-way mux, so
       that an Abort is answered in the cycle it asks. With the narrower
       queue RAM, ``bnv_cmd_queue`` still hands 83,228 gates to ABC, and
       the synthesis of ``bnv_cmd_table`` reached its 75-minute limit after
       69 minutes in ABC on it, on a loaded machine (``make synth``,
       ``doc/synthesis.rst``). Moving the two vectors into a RAM
       with a read-modify-write and a bypass is the next step.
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
     - The posted-write table that names the kind and source of each write
       for its response is a 1,024 x 61-bit RAM on eight
       ``fakeregfile_128x64`` macros, and no synthesis run of the DMA
       engine has finished yet. With its six parts kept, the run stopped
       at the 30-minute limit in ABC on ``bnv_dma_park`` (27,904 gates),
       whose list heads and tails per slot, 256 next pointers and entry
       recycle FIFO are flops read through 128- and 256-way muxes, with the
       append decided from the slot flags in the same cycle. The merge
       entries' 16 x 256 RAM uses a quarter of each of four
       ``fakeregfile_64x64`` macros, because an entry is read and written
       whole in one cycle and 64 rows is the smallest macro.
   * - Host DMA engine
     - During a controller reset the engine still writes every released
       segment of a slot that holds data, with no byte strobes, before it
       reports idle. With the host W channel paused 40 % of cycles, RDY
       clears 18,577 cycles after the last back-end response
       (``DisableLargeReadTest``), which the 5,000-cycle target does not
       cover because that target assumes an unthrottled host.
   * - SQ arbiter
     - During a controller reset, fetch reads held in the fetch store leave
       in their SQ's order rather than as soon as their beats are in, so
       RDY waits for the slowest outstanding fetch read.
   * - Allocation tracker
     - A failed bitmap write still counts as acknowledged, so the DRAM copy
       of the line stays stale until it is written again. It is reported by
       an error log record and an event. After a hard reset a block on that
       line may read as deallocated, so firmware must rewrite the region.
   * - Allocation tracker
     - The cache's decide stage (victim choice over four ways for three
       levels, miss IDs and park room, tag write enables) has not been
       timed at 575 MHz, because the tracker's synthesis has not finished.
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
     - A second 256-range deallocate right behind a first takes 5,711 cycles
       in the tracker's testbench (``make test``, ``test_trk.py``), about 22
       cycles an entry, because one walker step is in flight at a time.
   * - PRP and SGL walker
     - The eight lanes add about 50 Kbit of flops over a single front end.
       With more SGL commands than lanes, a command reads the rest of its
       partly used descriptor block again each time it returns to a lane,
       and the blocks that its lane read ahead during its last unit are
       discarded (up to four reads a lane change). One PRP command alone
       runs at 52.4 cycles a unit (``test_walk.py``,
       ``list_read_overlap``).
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
     - 60,001 cells and 9,575 flops in ``make synth`` (engine alone, not
       timed), down from 122,126 cells. The coalescing block (17,412
       cells) and the SQ heads and map remain the largest parts. Their
       RAMs (coalescing counts and stamps 2,451 bits, SQ heads and map
       3,096) are below the macro size and stay flops. The coalescing
       RAMs came after that run, so the engine's current cell count is not
       measured. It has no timing figure since the change, and no test
       measures its stated rate of one completion a cycle. A configuration
       read of the CQ table waits a cycle for each table write that reads
       the RAM in its place, so 14 or more table writes in consecutive
       cycles would pass the bus's limit of 16 cycles for the answer. No
       test writes the table that fast.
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
