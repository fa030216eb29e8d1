Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it. A second review of the
plan added six cases, and the protocol models of the allocation tracker
added their counterexamples. Each row gives the failing case, its severity,
the fix or the reason for none, and the test or run that covers it. Tests
are named as ``file::test`` for the unit testbenches and by their class for
the top-level tests in ``dv/tests/``. Every named test passed in the last
run of ``make test``, and the three models passed in ``make model``, except
the tests on the expected-failure list of ``doc/known_issues.rst``, which
run to completion but miss their targets.

Review of the architecture
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - A hard reset while slot 5 has a back-end read outstanding. After
       reset the old data and response complete the reissued slot 5 with the
       wrong data. The same holds for host and DRAM AXI IDs.
     - high
     - The hard reset is asserted with the partner resets. A response for an
       ID, slot or tag with nothing outstanding is dropped and reported.
     - ``HardResetTest``, ``test_dma.py::StaleResponseTest``,
       ``test_dma.py::ResetMidTrafficTest``,
       ``test_trk.py::DramEventsTest``, ``ResetFirstCycleTest`` (stale
       transfers on every port in the first cycle after reset)
   * - DR-2
     - A DSM completes, a write into its range completes, and a hard reset
       loses the pending table and the dirty line holding the write's mark.
     - high
     - The back-end request stream is the one order of block contents. Marks
       are written through to DRAM before the CQE. Firmware reloads level 3.
     - ``HardResetTest``, ``test_trk.py::HardResetTest``, ``make model``
       (``trk_messages.m``)
   * - DR-3
     - A data write gets SLVERR after its command's CQE and MSI-X went out on
       the same write ID.
     - high
     - An error on any posted write sets CSTS.CFS and sends an event and an
       error log record to firmware.
     - ``test_dma.py::ErrorsTest`` (event and the record's kind and
       source), ``HostErrorTest`` (SLVERR on a CQE write sets CFS),
       ``HostWriteErrorTest`` (SLVERR on data, CQE and MSI-X writes, each
       record's kind, SQID, CID, index and address)
   * - DR-4
     - A DSM range runs past its namespace, an 80h rule matches a range that
       DMRL excludes, or 82h is returned without AD.
     - high
     - Ranges are clipped first. With the variants bit clear any excluded
       block gives 83h. Processed ranges are then checked for LBA Out of
       Range, 80h and, with AD only, 82h.
     - ``DsmTest``, ``test_trk.py::DsmWorkedExamplesTest``,
       ``test_trk.py::DsmFailuresTest``
   * - DR-5
     - A 256-range DSM fills the table and a second DSM follows. The insert
       has no full-table rule, and a flat bitmap makes retirement slow.
     - high
     - Hierarchical bitmap, inserts wait outside the pipeline while the
       walker has priority, 256 table entries.
     - ``test_trk.py::Dsm256MaxTest`` (second job measured),
       ``DsmTest``, ``DulbeTest`` (reads and a write across a range still
       pending behind about 180 table entries)
   * - DR-6
     - After a table-filling DSM, a write lands inside range 0 and waits for
       the walker to retire a 16,384-line entry.
     - high
     - Retirement is bounded by the hierarchical bitmap.
     - ``test_trk.py::FullTableWriteTest`` (36 cycles)
   * - DR-7
     - An extended-LBA write puts a page boundary inside slot word 127, and
       two host reads fill that word in either order.
     - high
     - Partial words go through a merge buffer and are written once whole.
     - ``test_dma.py::H2cPlacementTest``, ``test_dma.py::MergeStressTest``,
       ``ReadWriteTest``, ``SglFormatTest`` (byte-aligned SGL data blocks of
       odd lengths and extended LBAs)
   * - DR-8
     - Firmware reclaims flash for a block whose bitmap bit is still 0 in
       DRAM.
     - high
     - The back end reclaims only on deallocate requests in stream order.
     - ``DsmRandomTest``, ``test_trk.py::RandomMixTest``,
       ``OverlapTrafficTest``, ``OverlapMetaTest``, ``OverlapTableTest`` and
       ``OverlapPiTest`` (random mixes on overlapping blocks judged against
       every outcome the specification allows)
   * - DR-9
     - CQ 3 is full and its SQ keeps being fetched until every tag is parked
       on it.
     - medium
     - Replaced by CQ entry reservation before each fetch (case R2-5), so no
       completion is ever parked.
     - ``CqFullMsixTest``, ``SqDeleteTest`` (an SQ deleted while its CQ is
       held full)
   * - DR-10
     - 128 doorbells at once with a slow validator and few tracker misses
       give a p99.9 of about 900 cycles.
     - high
     - One command per two cycles through fetch, validation and dispatch;
       32 tracker misses outstanding.
     - ``LoadedReadTest``, ``test_trk.py::LookupBurstTest``,
       ``test_trk.py::CacheRateTest``, ``SqeBurstTest`` (the rate from SQE
       arrival to the first back-end request is still missed, see
       ``doc/known_issues.rst``)
   * - DR-11
     - Slot grant and release are invisible at the ports, so the slot-wait
       exclusion cannot be applied.
     - medium
     - A trace port reports slot grant and release.
     - ``ReadWriteTest`` (latency monitor), ``LoadedReadTest``

Second review of the plan
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R2-1
     - A write inside two overlapping pending entries needs two splits with
       one free entry.
     - high
     - A mark trims every entry holding its blocks to the left part and adds
       one entry for the union of the right parts.
     - ``test_trk.py::OverlapOneFreeTest``, ``make model``
       (``trk_messages.m``)
   * - R2-2
     - A Format that writes the bitmap in DRAM leaves the tracker's level 3
       and cached lines stale.
     - high
     - Firmware may write the bitmap directly only while the tracker is
       unused and must then run RELOAD. Formatting through the tracker (an
       insert of the namespace's range by firmware) is not built yet.
     - not built yet (known issue)
   * - R2-3
     - A late back-end response completes a different command after
       firmware released the fenced slot.
     - high
     - Every back-end request, data beat and response carries a slot
       generation, which changes when the slot is freed.
     - ``ErrorCompletionTest`` (timeout, fence and release),
       ``test_dma.py::CancelFenceTest``
   * - R2-4
     - A deallocate accepted by the back end is lost by a back-end reset,
       and old data reappears.
     - high
     - An accepted deallocate survives a back-end reset (interface rule).
       The back-end model applies deallocates late.
     - ``HardResetTest``
   * - R2-5
     - Full CQs take every command tag and stop all other queues.
     - high
     - The arbiter reserves CQ entries before each fetch.
     - ``CqFullMsixTest``
   * - R2-6
     - Slot waits counted as controller time break the loaded target.
     - high
     - The tracker lookup runs before slot grant. A waiting command is
       charged a cycle only while fewer commands are ahead of it in grant
       order than there are slots not held on the host or back end.
     - ``LoadedReadTest``, ``test_latency_rule.py``

Review of the load, abort and walker changes
--------------------------------------------

The rework of the tracker cache, the host write order, the data buffer
banks, the walker and the command path for Abort and SQ deletion was worked
through the same way before it landed. Severity "data" marks a case that
returns wrong block contents.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R3-1
     - A read unit whose back-end data is late holds up every later unit's
       data and CQE in the in-order posted-write queue.
     - high
     - Slot-to-host segments wait in a per-slot park and are released in
       the order in which slots see their first back-end or fill beat.
     - ``test_dma.py::C2hDataOrderRateTest``,
       ``test_dma.py::C2hAndPostedTest``, ``LoadedReadTest``,
       ``HeldReadTest``
   * - R3-2
     - A timed-out read's parked segments are released with a later unit's
       data after a late response frees the slot.
     - high
     - A timeout cancels the unit's parked segments (they become bit
       buckets), and the slot is freed only after the unit's sent report.
     - ``test_dma.py::CancelFenceTest``, ``ErrorCompletionTest``
   * - R3-3
     - A full park stalls the walker, and host-to-slot segments wait behind
       it.
     - medium
     - None needed. Every parked unit already has its back-end request
       queued at bind, so the park drains.
     - ``test_dma.py::ParkFullTest``
   * - R3-4
     - Interleaved units with unaligned segments share the 16 merge entries
       and wait for each other.
     - medium
     - A merge entry is reserved when its segment is accepted, before any
       host read is issued, so every open entry belongs to a unit whose
       segments are all accepted.
     - ``test_dma.py::MergeStressTest``
   * - R3-5
     - A lookup reads a bitmap line before the mark ahead of it has written
       it.
     - data
     - The tag and replay stages stall while an operation ahead may still
       write one of their lines.
     - ``test_trk.py::LineOrderTest``, ``make model`` (``trk_cache.m``)
   * - R3-6
     - Two operations on one line apply out of order after a fill.
     - data
     - Parked operations are chained per line and replay in order.
     - ``test_trk.py::LineOrderTest``, ``make model`` (``trk_cache.m``)
   * - R3-7
     - A fill overtakes the write-back of its own line.
     - data
     - No fill is requested while a write of the same line is outstanding.
     - ``test_trk.py::LineOrderTest``, ``make model`` (``trk_cache.m``)
   * - R3-8
     - A parked operation reads a chain tail that leaves the replay stage in
       the same cycle, and waits forever.
     - high
     - The predecessor is cleared in that cycle.
     - ``make model`` (``trk_cache.m``), ``test_trk.py::RandomMixTest``
   * - R3-9
     - The walker keeps a target chosen while the table was still filling,
       so the smallest entry is not retired first.
     - medium
     - The walker moves to each sweep's smallest entry while no step is in
       flight.
     - ``test_trk.py::WalkerSmallestFirstTest``
   * - R3-10
     - A host read that trails the back end's write of the same slot shares
       one single-port RAM with it, so both streams run at half rate.
     - high
     - Slot words are staggered across the 64 data banks, and each bank
       grants the port that has waited longest.
     - ``cocotb_buf.py::RateTest``, ``cocotb_buf.py::CollisionTest``,
       ``cocotb_buf.py::BankMapTest``
   * - R3-11
     - A walker lane's resolver waits for extent space while its beats
       block the shared in-order return stream, and another lane's unit
       waits behind them.
     - high
     - A PRP unit enters the resolver only when its extents and result
       fit, and a walked SGL unit buffers its whole descriptor block first.
     - ``test_walk.py::many_commands_random_return``,
       ``test_walk.py::list_read_rate``, assertions ``a_ext_fits`` and ``a_sgl_no_beats_due``
   * - R3-12
     - A new context for a tag whose lane still holds a dirty copy is
       overwritten by the lane's later write-back.
     - data
     - A context write drops the lane's copy, and write-backs take the RAM
       port first.
     - ``test_walk.py::context_and_unit_same_cycle``
   * - R3-13
     - A failed descriptor block read fails a different unit depending on
       whether the lane kept its block.
     - medium
     - Descriptor blocks end on 512-byte aligned boundaries.
     - ``test_walk.py::list_read_error``
   * - R3-14
     - A lane is given to another command while an SGL unit or queued units
       still use its state.
     - high
     - A lane is freed only when its front end is idle.
     - ``test_walk.py::reset_under_traffic``, assertions ``a_load_idle``
       and ``a_sgl_walk_alone``
   * - R3-15
     - An Abort is decided in the cycle in which a unit of the command
       binds a slot, so the CQE does not match the answer.
     - high
     - The cancel mask is ORed into the error flags that the lookahead
       reads in that cycle, so the bind is masked.
     - ``AbortRandomTest``, ``AbortRaceTest``
   * - R3-16
     - An Abort matches a key way whose tag is released in that cycle and
       handed out again, so the wrong command is cancelled.
     - high
     - A way released in the compare cycle counts as a miss, and the tag is
       checked against the completion stage one cycle later.
     - ``AbortRandomTest`` and ``AbortRaceTest`` exercise the race but do
       not force this cycle
   * - R3-17
     - An SQ deletion while a command sits between decode and dispatch
       escapes the cancel sweep.
     - high
     - ENABLE is checked in the validator's decode stage and again when the
       scheduler takes the command.
     - ``AbortTest``, ``QueueDeleteTest``, ``SqDeleteTest``
   * - R3-18
     - A doorbell queued at a controller reset is delivered after the next
       enable as an invalid doorbell.
     - medium
     - BAR0 discards doorbells while the controller is not ready or is
       stopping, and the doorbell queues are cleared with queue state.
     - ``DoorbellResetTest``, ``AbortTest``, ``DoorbellTest``
   * - R3-19
     - The SQ BUSY bit, the validator's own PRP1 offset check and the
       ``UNITS_ISSUED`` count were each observed by no test, so a fault in
       them survived.
     - low
     - Tests added.
     - ``QueueBusyTest``, ``PrpOffsetRejectTest``, ``UnitCountTest``

Cases found by the reset and error tests
----------------------------------------

The tests of controller resets, shutdowns, slot fencing, coalescing time
and posted-write errors found the cases below. Each was fixed and the
architecture changed with it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R4-1
     - CC.EN is cleared while 128 writes read their host data. The
       scheduler frees the slots of the dropped units at once, and a host
       read that returns later is placed into a freed slot.
     - high
     - A unit that still waits for placement keeps its slot during a stop
       until the DMA engine has been seen idle.
     - ``DisableWriteTest``
   * - R4-2
     - A Flush times out and its slot is fenced, and CC.EN is then cleared
       or CC.SHN written. The data buffer counts the fenced slot as busy,
       so RDY never clears and SHST never reaches 10b until firmware frees
       the slot.
     - high
     - The scheduler reports fenced slots of finished units, and the
       buffer's idle ignores them. The controller reset keeps them fenced,
       so the late response still frees the slot.
     - ``DisableFencedTest``, ``ShutdownFencedTest``, ``buf_alloc prove``
   * - R4-3
     - The ready of the tracker operation, DSM job, fetch beat and SQE
       streams, and of several FIFOs behind them, is high while the logic
       behind it is in reset.
     - medium
     - Every such ready is gated with ``rst_n`` at its source, and a reset
       checker is bound on every internal stream in every top-level build.
     - Every top-level test (``bnv_hs_check``), ``ResetFirstCycleTest``
   * - R4-4
     - A CQE of a vector arrives in the cycle in which the timer sweep finds
       that vector expired. The entry update wins, so the message comes one
       sweep (129 cycles) late and can miss the aggregation time.
     - medium
     - The entry fires a due vector in that cycle.
     - ``CoalesceTimeTest``
   * - R4-5
     - A posted write fails, and its error log record does not say whether
       data, a CQE or an MSI-X message was lost.
     - medium
     - The write path keeps the kind and source of every write until its
       response, and the record carries them.
     - ``HostWriteErrorTest``, ``HostErrorTest``,
       ``test_dma.py::ErrorsTest``

Review of the fetch return and the front end
--------------------------------------------

Taking SQE fetch data as each read returns, with fetch order kept only
within one SQ, was worked through the same way before its RTL was written,
with these cases: reads of one SQ returning in reverse, a failed read
between two good ones, resets and SQ deletion with fetches in flight, admin
SQEs among I/O fetches, and the budget of a burst of 128 cold lookups. The
later changes it led to (the tracker cache, streamed SGL extents and the
slot hold in a controller reset) are listed with it.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - FR-1
     - Fetch A (SQ 3) and then fetch C (SQ 5) are issued, and C returns
       first. Neither the read request nor its beats name the fetch, so C's
       SQEs are labelled SQ 3, go to SQ 3's CQ, and SQ 3 reports head 8
       before its own entries were read.
     - high
     - A 32-entry table of outstanding fetches replaces the descriptor FIFO.
       Each fetch request carries its entry number, the DMA engine returns
       it on every beat, and a read is delivered whole.
     - ``FetchOrderTest``, ``test_dma.py::FetchInOrderTest``
   * - FR-2
     - SQ 9 (SIZE 15) is fetched as entries 12 to 15 and 0 to 3, and the
       second read returns first. Delivered at once, SQHD moves back from 4
       to 0, a failed entry 0 posts a CQE with head 4 while entries 12 to 15
       are still out, and a repeated CID is charged to the earlier command.
     - high
     - Each read reserves 16 beats of the 512-beat store. A fetch is linked
       behind the youngest outstanding fetch of its SQ and delivered only
       after it. R beats are never stalled.
     - ``SqWrapOrderTest``, ``FetchOrderTest``
   * - FR-3
     - SQ 7 has fetches A, B and C out. C returns, then B with SLVERR, then
       A. If B is dropped on arrival, C waits for it forever, holds eight
       tag credits and keeps BUSY set, and CSTS.RDY never clears after the
       host clears CC.EN.
     - high
     - A failed read keeps its entry and leaves in its SQ's order with one
       fetch error and no head report. The arbiter's idle includes an empty
       fetch table.
     - ``FetchErrorOrderTest``, ``FetchResetHeldTest``,
       ``HardResetFetchTest``, ``SqDeleteFetchTest``
   * - FR-4
     - A burst of 128 reads from 16 SQs with every lookup a cold miss. With
       32 parked operations and 32 miss IDs the tracker sustains one lookup
       per 2.25 cycles when only level 0 misses, and level 0 fills of
       neighbouring lines land in one bank and hold up the reads of the
       lines just filled.
     - high
     - The cache tag stage is split into compare and decide stages, 48
       operations can be parked with 48 misses outstanding, every missing
       line of an operation is allocated in one cycle, and line bit 0
       selects the level 0 bank. The stages ahead of the tracker and the
       burst at the top level still run under one command per two cycles
       (``doc/known_issues.rst``).
     - ``test_trk.py::ColdLineBurstTest``,
       ``test_trk.py::ColdPathBurstTest``, ``FrontendBurstTest``,
       ``SqeBurstTest``, ``LoadedReadTest``
   * - FR-5
     - Firmware stops taking admin SQEs from the mailbox. The fifth admin
       SQE waits in the fetch return's only output register, and no I/O SQE
       moves until firmware pops, which puts firmware on the I/O path.
     - medium
     - Admin fetches take mailbox credits as I/O fetches take tag credits.
       Admin and I/O SQEs leave through separate output registers.
     - ``AdminMailboxStallTest``
   * - FR-6
     - The fetch control handles one fetch at a time in at least eight
       cycles, so fetches of fewer than five SQEs (ARB.BURST 0, one SQE per
       queue, or a fetch split at a page or at the ring end) cannot sustain
       one SQE per two cycles.
     - medium
     - The fetch control is a pipeline that starts one fetch every second
       cycle, with an in-flight mask per SQ and up to four CQ reservations
       outstanding. Lower classes are not picked while the admin SQ, or an
       urgent SQ, waits for its own fetch. One-SQE fetches are limited by
       the 32 fetch entries over the host round trip to about 0.08 reads a
       cycle, above the 0.00669 commands a cycle that the host link carries
       with 4 KiB reads.
     - ``FetchSmallBurstRateTest``, ``FetchOneSqeSustainTest``,
       ``ArbitrationTest``
   * - FR-7
     - The specification still says that fetch data returns in request
       order and does not say in which order SQEs of different SQs reach
       the command table, or what an Abort of an SQE held in the fetch
       store answers.
     - low
     - The arbiter, command table and DMA sections give the order within
       one SQ (fetch order), the free order across SQs, and NOT_ABORTED = 1
       for a command whose SQE is still held.
     - ``AbortFetchRaceTest``
   * - FR-8
     - An SGL unit has more data descriptors than its lane's 32-entry extent
       FIFO, and every error must be known before the unit's first segment
       is issued.
     - high
     - First fixed with a checking pass and a second streaming pass, which
       read blocks twice and retried a failed block without bound. Replaced
       by the streamed walk with descriptor prefetch (SW-1 to SW-7): the
       segmenter starts a unit before its walk ends, and a unit that fails
       part way ends with its error and a closing segment.
     - ``test_walk.py::test_walk`` (``sgl_descriptor_count``,
       ``sgl_scatter``, ``sgl_block_read_once``),
       ``SglScatterTest``, ``SglErrorTest``
   * - FR-9
     - CC.EN is cleared while Read units have their data in the slot and
       wait for their host writes. The stop freed the slot before the DMA
       engine had read it.
     - medium
     - A stopped unit that waits for its data to be sent keeps its slot
       until the DMA engine is idle in a later cycle of the stop. The data
       buffer asserts that no slot is read between its free and its next
       grant.
     - ``DisableLargeReadTest``, ``DisableStreamTest``
   * - FR-10
     - Firmware formats one namespace by writing the bitmap in DRAM while
       others carry I/O. The level 3 flops and cached lines stay stale, and
       a later write can read as deallocated after a hard reset.
     - high
     - A firmware format command puts the range through the pending table,
       the back-end request stream and the walker, like a deallocate. The
       direct write stays for bring-up only.
     - ``FormatTest``, ``test_trk.py::FormatUnderTrafficTest``,
       ``test_trk.py::FormatRaceTest``,
       ``test_trk.py::FormatHardResetTest``

Review of the streamed SGL walk
-------------------------------

The walker's streamed SGL units, per-lane descriptor prefetch and the
handling of units that fail after some of their segments were sent were
worked through before the RTL was changed, with these cases: a failed
second descriptor block and an invalid 41st descriptor in 4 KiB reads and
writes, block reads returning out of order, the closing segment at the DMA
engine and the scheduler, a command that loses its lane between units, and
the unit rate of the small-descriptor test.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SW-1
     - DPTR is a Segment descriptor whose list holds only a Segment
       descriptor that points to itself. The walk never maps data, never
       fails, and the unit at the head of the segmenter holds every lane.
     - high
     - A unit fails with Invalid SGL Descriptor when more than 1,024
       descriptors in a row map no data.
     - ``test_walk.py::test_walk`` (``sgl_empty_run_bound``)
   * - SW-2
     - The PRP list read that carries a chain pointer fails, and the lane
       follows the pointer taken from the error beat, so later units of the
       command read entries from an address the host never gave.
     - high
     - A chain pointer from a failed read is never followed. The command's
       walk state keeps the failure, and every later unit is answered with
       Data Transfer Error and no read. The prefetch never follows a Segment
       descriptor from a failed read.
     - ``test_walk.py::test_walk`` (``prp_chain_pointer_read_error``)
   * - SW-3
     - 16 SGL commands of units over 64 small data blocks share 8 lanes.
       Every unit reloads its lane and needs three blocks of its list and
       one of the next, so two frames give three serial host round trips a
       unit.
     - medium
     - Four frames a lane, so the blocks of a list and of the list it
       points to are read together, and the DMA engine's list client takes
       32 reads instead of 16. The rate is 114.8 cycles a unit against
       128.
     - ``test_walk.py::test_walk`` (``sgl_small_descriptor_rate``)
   * - SW-4
     - A lane reads blocks ahead for a command that then loses the lane,
       and the command reads them again on its next lane.
     - medium
     - A lane reads ahead only while it walks an SGL unit or holds a later
       unit of the command. The rest is stated in the walker's interface
       section as the exception to reading each block once.
     - ``test_walk.py::test_walk`` (``sgl_block_read_once``)
   * - SW-5
     - Two fields for the failure widen the per-tag walk state past five
       64-bit macro columns.
     - low
     - The walk state keeps a failed bit and a 2-bit code for the four
       statuses that a walk can end with.
     - ``make synth`` (walker RAM bits)
   * - SW-6
     - A block read ahead fails and is dropped when its command loses the
       lane. The unit that needs it reads it again, and a host whose error
       was transient answers it.
     - low
     - Stated in the walker's interface section: such a command may end with
       Data Transfer Error or succeed.
     - none
   * - SW-7
     - The prefetch counts of a lane survive a stop and discard the first
       block read of the lane's next command.
     - low
     - Stop and clear reset every prefetch count, frame and fetch position,
       as a lane reload does.
     - ``test_walk.py::test_walk`` (``stop_under_traffic``)

Review of the per-command storage change
----------------------------------------

Writing each unit's per-tag fields once, when the command is validated, and
keeping only the scheduler's fields in the dispatch queue was worked through
before its RTL landed, with these cases: a tag reused while a walker lane
still holds the old command, a walker port busy with write-backs during an
SQE burst, an Abort and an SQ deletion of commands in each place of the
queue, a controller reset with commands queued, Dataset Management, and a
namespace entry written while commands wait.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - PS-1
     - Namespace 1 has 4 KiB blocks. A Read of eight blocks is validated and
       waits in the dispatch queue, and firmware then sets 512-byte blocks.
       The walker context holds the old format and the scheduler reads the
       new one, so the walker maps a 4 KiB unit as 32 KiB and writes past
       the slot.
     - medium
     - Each namespace entry counts its writes. The count taken with the
       entry at validation travels with the command, and a command whose
       entry was written since, or whose namespace is no longer active,
       completes with 0Bh at the queue head.
     - ``NamespaceRewriteTest``
   * - PS-2
     - A broadcast Flush reads namespace 1's entry at dispatch and can no
       longer be told from a Flush of NSID 1.
     - low
     - The queue entry has a broadcast flag, and the entry sent with it is
       all zeros.
     - ``EnableTest`` (a broadcast Flush completes)
   * - PS-3
     - A good command offers its walker context while a lane write-back
       holds the port, and the controller stop in the next cycle drops the
       command, so the offer is withdrawn without a transfer.
     - low
     - The offer does not depend on the stop. A dropped command leaves the
       validator only in a cycle in which the walker takes its context.
     - ``DisableTest``, ``HardResetTest`` (assertions on the walker port)
   * - PS-4
     - The RAM sizes given for the walker context change when the walker
       state grows.
     - low
     - The documents give the walker context width of this tree.
     - Review of the RAM table

Review of the DMA park in RAM
-----------------------------

Moving the park's per-slot lists into RAM, with a registered input queue, a
commit stage and registered slot events, was worked through before it
landed, with these cases: avail pulses for several slots while a slot's
segments are on their way in, two segments of one slot back to back with
the second commit held by an event push, a cancel in the cycle of a drain
read, the drain of a list's last entry in the cycle of a commit to it, and
the latency of a segment that arrives after its slot's avail. The tests
named below were run alone on this change (``test_dma.py`` whole and the
top-level tests one by one), not through ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DM-1
     - Slots 0 and 2 have parked segments. A segment of slot 1 is accepted
       as avail pulses for slots 0, 1 and 2 follow in consecutive cycles.
       The segment has not reached its list when slot 1's event is handled,
       so the event only opens the slot, the commit then yields to slot 2's
       push, and slot 1 is released after slot 2.
     - medium
     - A segment counts as parked from its accept. An avail or cancel event
       also queues a slot that has a segment in the input queue or the
       commit stage, and the drain engine waits on such a slot for the
       commit. The input queue is two registers whose slots are compared
       with the event.
     - ``test_dma.py::ParkRaceTest`` (fails on the first RAM version of the
       park, passes on this one and on the flop version)
   * - DM-2
     - Two segments of one slot follow each other. The second reads the
       tail in the cycle in which the first commits, and its own commit is
       then held for a cycle by an event push. A bypass flag that lasts one
       cycle is lost, and the second segment links behind a stale tail.
     - high
     - The tail bypass flag and entry are loaded with the segment and held
       while it waits. The commit stage is the only writer of the tail RAM.
     - ``test_dma.py::ParkRaceTest`` with ``a_tail_word`` (a one-cycle flag
       fails it)
   * - DM-3
     - With the cancel pulse registered, a drain read in the cycle of the
       pulse and in the next cycle is released without ``bucket`` and
       writes slot data to the host.
     - low
     - The drain read compares the pulse itself and the registered event
       with its slot, as well as the cancel flag.
     - ``test_dma.py::CancelFenceTest``, which does not time a cancel into
       the cycle of a drain read, so the bypass is not forced by a test
   * - DM-4
     - A segment that arrives after its slot's avail reaches the write queue
       two cycles later than with the lists in flops, not one.
     - low
     - The figure is corrected in the microarchitecture.
     - ``ReadWriteTest`` (idle 4 KiB read in-controller latency),
       ``test_dma.py::ThroughputTest``

Review of the walker timing change
----------------------------------

Registering the walker's context RAM write, its read address and its stop
input was worked through with these cases: a context taken with the unit
request for its tag, writes to one bank in consecutive cycles, a write-back
meeting a context, a request held for a lane, a reset in the cycle after a
write, and stop and clear at each cycle around a request and an offer.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - WK-1
     - The stop boundary rules that the change rebuilds had no test. A
       request accepted on the registered stop is discarded in the first
       cycle after a one-cycle stop and never answered, and outputs left
       unmasked are still offered in the second stop cycle. Both faults,
       applied to a copy of the RTL, passed ``stop_under_traffic``,
       ``stop_request_pacing``, ``reset_under_traffic`` and
       ``context_and_unit_same_cycle``.
     - medium
     - A directed test of the four boundary cases. The RTL is unchanged.
     - ``test_walk.py::test_walk`` (``stop_boundary``), which fails on
       both faults
   * - WK-2
     - The walker's synthesis figure comes from a run whose machine load
       passed 8 in three samples, so it does not count under the project's
       rule for synthesis figures.
     - low
     - The walker was synthesized again with the other units at a load of
       2.8 to 4.6, in 10.1 minutes, with +105.1 ps of WC setup slack and
       no failing setup endpoint.
     - ``make synth`` (``doc/synthesis.rst``, Results)
   * - WK-3
     - ``o_idle`` fell for one cycle after every context taken by an idle
       walker, against its definition (no unit in progress and no list
       read outstanding).
     - low
     - The write stage is left out of ``o_idle``. Its write reaches the
       bank at the next edge even when reset is asserted, and stop and
       clear never drop it.
     - ``test_walk.py::test_walk`` (``stop_boundary``)

Review of the command table flag RAMs
-------------------------------------

Moving the dispatch queue's queued flags and Abort marks and the key table's
valid bits from flops into RAMs was worked through before its RTL landed,
with these cases: pushes and read-backs of tags of one flag row in
consecutive cycles, an Abort mark against the read-back of the same command,
a probe in each cycle of the read pipeline, a release in the cycle in which
the key stage checks its set, a stall on a full set, and reset and clear with
flags set.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CT-1
     - The Abort's first read of the push flags holds pushes into the queue
       RAM for a cycle, so push ready falls while the walker takes a
       Read's context, and the walker takes the same context again a cycle
       later.
     - high
     - Push ready is "not full" only. The read takes the first cycle
       without a push into the queue RAM, which comes within a few cycles,
       and an assertion bounds the wait to eight cycles.
     - ``QueuedAbortTest``, ``AbortRandomTest`` (assertions
       ``a_walk_ctx_with_push`` and ``a_watch_push_wait``)
   * - CT-2
     - The read path gains a flag stage. A push two cycles after the last
       read from the queue RAM sees the RAM empty and no read pending, and
       enters the prefetch buffer in the same cycle as the entry from the
       flag stage, or overtakes it.
     - high
     - A push goes into the queue RAM while a read is pending in either
       stage or the buffer is full, so the direct and prefetch paths wait
       for both stages.
     - ``DeepQueueTest``, ``FrontendBurstTest`` (assertion
       ``a_fill_one_source``)
   * - CT-3
     - The queue reports idle while an entry is in the flag stage or a mark
       waits for its write.
     - low
     - The idle flag covers the flag stage, a waiting mark and the failure
       register.
     - ``DisableTest``

Review of the scheduler's context RAMs
--------------------------------------

Moving the scheduler's unit counts and statuses into RAM with a two-stage
update, queueing command ends, and replacing the SQ compare with epochs was
worked through before its RTL landed, with these cases: unit ends of one
context in consecutive cycles, an Abort against a completion in the same
cycle, an Abort of a context freed and taken again, takes in the cycles of
an SQ deletion, and the end FIFO filling.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - SC-1
     - An Abort of a command that is not started applies in the cycle its
       last unit enters the ring, and the next command is taken in that
       cycle. The cancel status goes to the flops of the command being
       split, which are loaded with the next command, so the command ends
       with success while the Abort answers that it was aborted.
     - high
     - A cancel of the command being split in its last cycle goes into the
       end word written in that cycle and into the end record when no unit
       is left, ahead of the take.
     - ``AbortSplitTest`` (Abort swept cycle by cycle over the split of an
       eight-unit read that cannot start during it), the status mirror in
       ``bnv_sched_ctl`` checked on every command end
   * - SC-2
     - A Verify ends without a slot and its end is queued behind another
       end. An SQ deletion arrives before the end is presented. Marking
       every context at the deletion would end it with 08h, while the
       queued end keeps its own status.
     - low
     - An end queued for ``o_done`` is left alone by an Abort and by an SQ
       deletion. The rule is stated in the scheduler's interface.
     - ``SqDeleteTest``, which accepts either status for a command in
       flight at the deletion
   * - SC-3
     - An Abort of a parked Read arrives after its SQ was deleted. The tag
       cancel takes the context RAM port before the SQ epoch check is known
       and is dropped a cycle later. If the cancelled flag were set without
       that check, the command would no longer be seen as belonging to a
       deleted SQ and would complete with success instead of 08h.
     - high
     - The error and cancelled flags and the Abort's answer are set only
       with the epoch check. Only the RAM port request goes ahead without
       it.
     - Assertions ``a_tag_apply_mirror`` and ``a_done_status`` in
       ``bnv_sched_ctl``, run in every top-level test. No directed test
       deletes an SQ and then aborts one of its parked commands.

Review of the tracker's table groups and per-line cache writes
----------------------------------------------------------------

Splitting the pending table into kept groups of 16 entries, writing the
cache's tags, flags and park entries per line, and choosing victim ways a
cycle ahead was worked through before the RTL landed, with these cases: the
largest-end search over the groups while a mark is held, the operand copies
of each group through squash and replay, the free-entry pick across groups,
an insert and a mark commit in one cycle, and a park and a release of one
line in one cycle.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - TR-1
     - A split fixed at 16 groups of 16 entries does not elaborate at the
       four entries of the split-versus-walker proof, so the proof no longer
       builds.
     - medium
     - The group count and size are derived from the entry count (one group
       of four for the proof), and the search holds the mark for the same
       11 cycles at every size.
     - ``make formal`` (``trk_order``, all tasks)
   * - TR-2
     - The proof harness and ``WalkerSmallestFirstTest`` read the table's
       flat state by name (``valid_r``, ``start_r``, ``end_r``,
       ``free_idx``), which the groups remove.
     - medium
     - The table gives flat views of the group state, and the harness, the
       test and its Verilator configuration were changed together.
     - ``make formal``, ``test_trk.py`` (``WalkerSmallestFirstTest``)
   * - TR-3
     - With per-line writes, a release of a line as an operation leaves it
       after its wait could win over the park of a new operation on that
       line in the same cycle. The hold flag would clear while the new
       operation is parked, and a later write to the line could be undone by
       its walker clear.
     - medium
     - The per-line writes keep the old order (park over release), stated
       by the assertions ``a_park_holds`` and ``a_parked_held``.
     - The assertions, run in ``test_trk.py`` and every top-level test. No
       directed test forces that cycle (``doc/known_issues.rst``).

Review of the bitmap DRAM write retries
---------------------------------------

The bounded retries of the tracker's DRAM master were worked through by a
reviewer who had no part in them, after their RTL was written and before it
was merged. These cases held up: a failed level 0 write with a parent write
issued behind it, a mark whose own write lands while an older write is
retried, a walker clear of a line whose mark write is retried, a lookup of
a line whose write is in the ring, a full ring during retries, the fifth
given-up line, a controller reset and a hard reset in mid-retry, a DRAM
that fails every write, and write responses with one failure in the middle.
The rows below are the faults found, each fixed before the merge.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DW-1
     - An error response arrives while the next write has AWVALID and
       WVALID up against AWREADY and WREADY low. The rewind drops both
       valids without a handshake and later offers another address.
     - high
     - An offered entry finishes its handshakes before a rewind holds the
       send pointer (``offered_r``).
     - ``test_trk.py`` (``DramOfferHoldTest``), the bench's AW and W hold
       check in every tracker test, ``a_aw_hold``, ``a_offer_kept``
   * - DW-2
     - A failed level 3 read during ``RELOAD`` loads zeros, so every written
       block under the line reads as deallocated, and a later mark
       overwrites the real level 1 and 2 lines in DRAM.
     - high
     - A failed reload read loads ones, as every failed fill does, and
       ``RELOAD`` is refused in the fatal state (``RELOAD_REFUSED``).
     - ``test_trk.py`` (``DramReloadErrorTest``)
   * - DW-3
     - The addresses of given-up lines live only in Write Fault records,
       which can be dropped or overwritten before the hard reset that
       firmware needs for the repair.
     - medium
     - ``FAIL_STATUS`` and ``FAIL_LINE`` show the held lines and an
       overflow flag, and the repair is given for both cases.
     - ``test_trk.py`` (``DramFailRegistersTest``)
   * - DW-4
     - Failures of the writes behind a failed one are not counted, so with
       16 writes that always fail one write fails 21 times.
     - low
     - Each error response is charged to its own write through a FIFO of
       the entries sent, and a write that fails five times is never sent
       again. The worst-case time is stated in the tracker interface.
     - ``test_trk.py`` (``DramRetryBoundTest``)

Review of the layout sizes
--------------------------

The reduced sizes of ``syn/sizes.mk`` and the size parameters of every unit
were worked through before the layouts, at the layout sizes and against the
tree before the parameters, by a reviewer who had no part in them. The
cases that held up were the data buffer's bank map at 8 banks and 16 slots
(every word of every slot on its own bank row, and two streams that meet on
a bank separate again within the wait bound), the key table at 64 sets of 8
ways, the walker's state RAM at 256 tags, one walker lane, the completion
engine at 9 CQs and 9 vectors, 4 namespaces, the arbiter at 9 queues, the
tracker's set map at 16 sets, the scheduler's SQ and context checks and the
DMA engine's read IDs at 16 tags. No line was found whose behaviour at the
full sizes changed, apart from the reset of the DMA engine's FIFO control
fields, which was made on purpose. Not worked through were the scheduler's
response, count and lookahead blocks line by line, the DMA engine's write
side and placement, the tracker's park, miss and wait queues at their
reduced depths, and a 256-range DSM against 8 pending entries.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LS-1
     - At 16 host read tags and 16 fetch entries, eight 128 KiB Writes on SQ
       1 fill one key set (CIDs 0x000, 0x041, ..., 0x1C7 at 64 sets), a
       ninth command of that set waits in the key stage, and 200 more SQEs
       are rung. A fetch frees its read tag only when the arbiter has taken
       its last SQE, and the arbiter takes none behind the waiting command,
       so the fetches come to hold all 16 tags. The Writes can never read
       their data, their set never frees, and the block hangs.
     - high
     - The top stops elaboration unless the fetch entries are at most half
       of the host read tags, and the layout sizes give the arbiter 8
       entries. At full size 32 entries leave 96 of the 128 tags.
     - ``KeySetStallTest`` in the default and layout builds
   * - LS-2
     - No run simulated the top at the layout sizes, so a fault that needs
       several units at once, such as LS-1, could not show.
     - medium
     - The layout build of ``dv/tests/test_top.py`` takes the sizes of
       ``syn/sizes.mk`` and runs a set of top-level tests.
     - ``test_layout`` (``ReadWriteTest``, ``OverlapTrafficTest``,
       ``ErrorCompletionTest``, ``TagLimitTest``, ``SizeLimitTest``,
       ``KeySetStallTest``)

Review of the namespace write count
-----------------------------------

The rule that ends a command with 0Bh when its namespace entry is written
while it waits was reviewed before its RTL, against the command table, the
dispatch queue and the controller state machine, by a reviewer who had no
part in it. The cases that held up were 256 and 4,096 writes over one
waiting command, commands that fail validation, a write in the decode read
cycle, one cycle earlier, in the range stage's last cycle, while the command
waits for the walker and in the cycle it moves into the ``disp`` register,
other namespaces in between, Abort and SQ deletion, ``ctrl.stop``,
``ctrl.clear``, hard reset, and the queue RAM width. The RTL follows the
conditional advance given under Namespace entry writes in the command
table's interface document.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - NW-1
     - The first text said a command ends with 0Bh exactly when its entry
       was written in its window. A Read past NSZE, an aborted command, a
       command dropped by ``ctrl.stop`` and an inactive namespace all
       contradict it.
     - medium
     - The rule applies only to a command that fails no other check, and
       0Bh is the validator's last check.
     - ``NamespaceWrapTest``, ``ErrorCompletionTest``
   * - NW-2
     - The first test plan expected 0Bh for the command held in the
       ``disp`` register, which was loaded with the old entry and is
       correctly dispatched.
     - medium
     - The test counts ``disp`` transfers and a valid ``disp`` at the first
       write, and expects success for exactly those commands.
     - ``NamespaceWrapTest``
   * - NW-3
     - The window was given only in internal cycles, so a model could not
       tell the outcome of a command taken a few cycles before a write.
     - low
     - The interface gives the window in ``sqe`` and ``disp`` cycles as
       well, with the commands that can end either way.
     - Not covered by a directed test at the cycle boundaries
   * - NW-4
     - Bursts of up to 515 writes over a fixed set of waiting commands pass
       with a count that never stops advancing, and with the old 8-bit
       count, because only one advance happens.
     - low
     - Added a burst of 8,192 writes and rounds of 256 and 512 advances,
       each paid by a command queued after the previous write.
     - ``NamespaceWrapTest``
   * - NW-5
     - The microarchitecture RAM table, the known issue of the 8-bit count
       and this table still gave the old state.
     - low
     - Updated.
     - None needed
   * - NW-6
     - The command table told a Flush with NSID FFFFFFFFh by its all-zero
       namespace entry, so a Flush of an active namespace whose entry is all
       zero was marked ``ns_all`` as well and its entry was never checked
       at the queue head.
     - low
     - The validator sets ``ns_all`` in ``cmd_t`` from the NSID.
     - ``NamespaceWrapTest`` and every Flush test (no directed test of an
       all-zero entry)

Review of the cache pipeline with decisions from registers
----------------------------------------------------------

The tracker cache's stage plan, in which every decision of the decide stage
is made from registers of the cycle before, was worked through by a
reviewer who had no part in it, with these cases: two operations on one
line in consecutive cycles (mark then lookup, lookup then mark, mark then
mark), an eviction of a line that the operation behind needs, a fill landing
in the cycle of a release, a mark behind a lookup on a dirty line, a walker
clear and a host mark back to back on one line in both orders, a full miss
identifier pool and a full park, and a hard reset. Per-line order, the
victim choice made a cycle ahead and the hold rule held up in each of them.
The cache model was brought to the same stages at the same time and found
CP-8 independently. The control RTL was written beside the review and was
changed to every row below before it was merged.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - CP-1
     - A DRAM fill registered before its bank write wakes the operations
       parked on its line a cycle later, so every cold lookup loses a cycle
       and the idle read (141 of 150 cycles) moves toward its target.
     - medium
     - A fill wakes its waiting operations when it is taken from the read
       slice, and the read stage holds an operation on that line until the
       bank write.
     - ``ReadWriteTest`` (idle read 141 cycles before and after),
       ``ColdLineBurstTest``
   * - CP-2
     - The plan did not say when the per-stage write flags clear. A flag
       left set after a mark leaves the first intake entry holds a later
       lookup of that line at the decide stage for ever.
     - medium
     - Every stage's flags clear when the stage empties, and are reset.
       ``a_copies`` and ``a_entry_copies`` compare the copies with the
       operation they follow.
     - ``test_trk.py`` (``StageFlagTest``)
   * - CP-3
     - The plan did not say whether an operation can enter the read stage
       directly, so every operation could gain a cycle in the intake.
     - low
     - An operation goes straight into the read stage when the stage is
       free.
     - Tracker bench figures (``ColdMixBurstTest`` 1.000 operations a
       cycle)
   * - CP-4
     - The cache model still took the write-back in one step and chose
       victims in the decide cycle, so it could not find a race of the
       write-back.
     - medium
     - The model takes the write-back in steps, chooses victims from the
       cycle before and has two intake entries and the fill register.
     - ``make model`` (``trk_cache.m``)
   * - CP-5
     - The write-back takes its DRAM address from the live tag, the line
       under write-back can be chosen as a victim, and nothing holds an
       operation that uses it. With the DRAM write channel busy, the
       delayed write-back writes an older copy over a mark's write-through,
       or writes the line's contents to the DRAM address of the line that
       took its way. A written block then reads as deallocated after an
       eviction or a hard reset. The race is in the earlier cache too.
     - high
     - The write-back address is a register, the line under write-back is
       no victim, and an operation that uses it holds at the decide stage
       until the DRAM write is accepted.
     - ``test_trk.py`` (``WritebackReuseTest``, which fails on the earlier
       cache), assertions ``a_wb_addr_kept`` and ``a_wb_line_kept``
   * - CP-6
     - A level 3 reload read could pass through the new fill register and
       be written to a line bank.
     - low
     - Reload fills never enter the fill register.
     - ``test_trk.py`` (``HardResetTest``, ``FirmwareFlushTest`` and every
       case that restarts from a reloaded level 3)
   * - CP-7
     - The plan gave no layout by parts and no figures before and after.
     - low
     - The figures are in ``doc/synthesis.rst`` and the README. The parts
       are listed in ``doc/synthesis.rst``.
     - ``make synth`` (``BNV_SYNTH_BLOCKS=bnv_alloc_tracker``)
   * - CP-8
     - Found by the cache model: a miss finds only a dirty way usable and
       starts its write-back, then takes a way freed a cycle later and
       leaves. A mark or walker step right behind it hits the dirty line
       and writes it, and the write-back, which read the line before, then
       clears the dirty flag. The line is clean in the cache and newer than
       DRAM, so the write is lost at the next eviction.
     - high
     - As CP-5: an operation that uses a line whose write-back has not yet
       had its DRAM write accepted holds at the decide and replay stages.
     - ``make model`` (``trk_cache.m``, fails with the hold switched off),
       ``WritebackReuseTest``, ``ModelWritebackRaceTest`` (data checks
       only)

Review of the tracker's layout parts
------------------------------------

Moving level 3 into two halves of its own module and moving the cache's
queues, answer merge and port muxes into modules, so that the tracker can
be laid out as parts, was worked through by a reviewer who had no part in
it, against the tree before the move. A lockstep simulation of the old and
new cache on the same random inputs (13 seeds of 200,000 to 1,000,000
cycles, with resets and out-of-order DRAM answers, outside the suite) gave
no mismatch, and a copy with a deliberate fault gave mismatches at once.
These cases held up: a level 3 write while the decide stage reads either
half, write-through and a reload filling both halves, a firmware flush and
a format, a hard reset in mid-reload, a mark and a lookup in different
halves back to back, the answer merge with its record queue full, and both
engines wanting the insert port.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LP-1
     - The check that the update stage and a reload never write level 3 in
       one cycle ran inside each half after the move, so a write to line 3
       and a reload of line 11 in one cycle fired nothing.
     - low
     - ``a_one_top_write`` in ``bnv_trk_cache`` checks both enables over
       all of level 3 again.
     - The assertion, run in ``test_trk.py`` and every top-level test
   * - LP-2
     - ``a_take_valid`` in ``bnv_trk_miss`` checked ``rq_take`` against a
       term that ``rq_take`` already contains, so it could not fail.
     - low
     - It now checks that a taken line read leaves on the read port with
       the identifier of the queue head.
     - The assertion, run in ``test_trk.py``
   * - LP-3
     - The update stage's level 3 read and write, and the compare stage's
       level 3 bit, cross three part boundaries in one cycle. Each part is
       laid out alone with 30 % of the period on every port, so every part
       can pass while the path misses 575 MHz.
     - medium
     - The tracker is timed whole with its parts kept by ``make synth``,
       which times these paths end to end. The part layouts time only
       their own ports against the port budgets.
     - ``make synth`` (``BNV_SYNTH_BLOCKS=bnv_alloc_tracker``)

Cases found by the top-level probes
-----------------------------------

Directed probes at the top level, some at the reduced sizes of the layout
build, found the cases below. Each was fixed at its cause, and each test
failed before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P-1
     - The first CQE of an SQ, written before the SQ's first head report,
       carries whatever the SQ head RAM holds: a random value after a hard
       reset, or the head from before the SQ was deleted or CC.EN cleared.
     - high
     - A flag per SQ gives SQHD 0 until the SQ's first head report after
       reset, clear or enable.
     - ``SqHeadTest``
   * - P-2
     - A walked SGL unit's metadata extent takes room in the lane's extent
       FIFO that a PRP unit has already reserved, and the credit wraps.
     - high
     - A PRP unit also reserves room for the metadata extent that the
       resolver still owes.
     - ``test_walk.py`` (``sgl_metadata_between_prp_units``)
   * - P-3
     - A later unit of a failed SGL command is pushed with ``sgl`` set, and
       the resolver takes it while the front end is idle.
     - medium
     - A failed unit is marked as not walked.
     - ``test_walk.py`` (``sgl_list_read_error_later_units``)
   * - P-4
     - At a controller reset, a Read unit stops waiting for its fill, and
       its slot is freed while the fill generator still writes it.
     - high
     - A Read unit keeps its data wait through a stop while its back-end
       data or a fill already taken can still write the slot.
     - ``DisableFillTest``
   * - P-5
     - The shutdown's drain flush takes its namespace and unit fields from
       the look-ahead ring word at the head, which holds no unit.
     - medium
     - The drain flush is bound with a unit of zeros.
     - ``DrainFlushFieldsTest`` (default and layout builds)
   * - P-6
     - A format piece or a DSM range is walked while its ``BE_DEALLOC``
       waits in the tracker's queue, and after a hard reset with DRAM kept
       a written block of a piece that the back end never deallocated reads
       as fill.
     - high
     - The walker takes no step while a queued deallocate is unaccepted
       (see the review above).
     - ``FormatResetTest``, ``test_trk.py::DeallocHeldWalkerTest``
   * - P-7
     - A second Abort of a command already cancelled in the dispatch queue
       answers NOT_ABORTED 0.
     - medium
     - The queue's probe reports an already marked command, which answers
       NOT_ABORTED 1.
     - ``AbortAgainTest`` (default and layout builds)
   * - P-8
     - A read beat on the ID that the host or DRAM port is presenting on AR,
       before the AR handshake, is taken as that read's data.
     - high
     - An ID counts as outstanding from its AR handshake and stays reserved
       from issue.
     - ``test_dma.py`` (``StalePresentedTagTest``),
       ``test_trk.py::DramStalePresentedIdTest``
   * - P-9
     - SHST reaches 10b on the drain flush's back-end response while the
       drain's bitmap write-back has not landed in DRAM.
     - high
     - The shutdown also waits for the tracker's drain answer (see the
       review above).
     - ``DrainWritebackTest`` (default and layout builds)

Review of the deallocate acceptance and the shutdown order
----------------------------------------------------------

Two ordering rules were worked through by a reviewer who had no part in
them, from their plans and with the RTL as it was being changed: the walker
takes no step while a ``BE_DEALLOC`` that the tracker has queued is not yet
accepted by the back end, and a shutdown reaches SHST 10b only once both the
back end and the tracker's drain have answered the drain flush. These cases
held up: an insert and a step in one cycle, a step issued one cycle ahead of
an insert, a write that splits an entry whose deallocate is still queued, a
full table with an insert or a split waiting while the back end accepts, a
steady stream of inserts with a drain or a firmware ``FLUSH`` waiting, a DSM
and a format, bitmap writes retried or given up, a controller reset and a
hard reset in mid-format (the filed case), the count's bound of seven, the
single 256-range deallocate (563 cycles, unchanged), a back end that answers
the drain flush before the write-backs land or after the tracker, a
shutdown with an empty table, a late plain Flush answer on a slot that the
drain reuses, CC.SHN during a format, CC.EN cleared before the drain is
bound, and a hard reset in mid-drain. The tracker rows are TO and the
shutdown rows SD.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - TO-1
     - The gate also stops steps on old entries whose deallocate was
       accepted long ago. With the table full, each refill insert must be
       accepted before the next step, so the second of two 256-range
       deallocates rung together posts its CQE 4,951 cycles after its
       range list against 4,107 before, and the tracker's bench takes 6,751
       cycles for the second job against 5,696.
     - medium
     - The wait is now kept per entry, so old entries are stepped while a
       refill waits (G-1 to G-5 below). The second CQE comes 3,963 cycles
       after its range list and the bench's second job takes 5,654 cycles.
     - ``DsmPairTest`` (expected failure against 800 cycles),
       ``test_trk.py::Dsm256MaxTest``
   * - TO-2
     - A firmware ``FLUSH`` and a write that splits an entry of a full
       table now wait for the back end to accept the queued deallocates, and
       so do the lookups queued behind that write.
     - low
     - Kept where the rule needs it. With the wait per entry, a write into
       a full table waits for the back end only while every entry waits,
       and a firmware ``FLUSH`` until the last entry's deallocate is taken.
       Stated in the tracker interface (Where requests meet).
     - ``test_trk.py::DeallocHeldWalkerTest`` (``FLUSH_BUSY`` stays set
       while the back end holds its ready low)
   * - TO-3
     - The message model counted a request as accepted when the tracker
       queued it and kept every queued deallocate through a hard reset, so
       it could not show the defect or check the rule. The pipeline model's
       bound of twelve cycles for a waiting operation no longer holds.
     - medium
     - The message model holds the tracker's queue, which a hard reset
       loses, apart from the back end's accepted requests, and checks every
       walker clear against them. The pipeline model accepts queued
       deallocates in any cycle and bounds the wait from the last
       acceptance (five cycles).
     - ``make model``, M-5 to M-8 below
   * - SD-1
     - The drain slot's watchdog was armed when the tracker took the flush,
       so the walker's drain and the bitmap write-back counted as back-end
       time, and a fence stood in for the back end's answer: SHST reached
       10b although the back end never answered the flush.
     - medium
     - The drain flush is armed on the tracker's answer, and only a real
       back-end response ends the shutdown. A fenced drain keeps SHST at
       01b until its late response, and SLOT_RELEASE or a controller reset
       gives it up without ``o_flush_done``.
     - ``DrainNoResponseTest``, ``DrainLateResponseTest``,
       ``DrainWritebackTest`` (write-back held past the watchdog), and
       ``DrainWalkTimeTest`` (a full table at CC.SHN, no timeout)
   * - SD-2
     - An error status on the drain flush is reported nowhere.
     - low
     - None. The back end is the firmware's own FTL, which knows that its
       flush failed. The register file and scheduler interfaces say so.
     - none, documents only
   * - SD-3
     - With CC.EN cleared during the drain, SHST can read 10b for a few
       cycles while RDY is still 1.
     - low
     - None in the RTL. The register file interface states it.
     - none, documents only
   * - SD-4
     - A format started after the shutdown's idle point sends its
       deallocates behind the drain flush, so SHST reaches 10b with the
       range not clean.
     - low
     - ``START`` during a shutdown ends at once with ``ERROR`` 3 and sends
       nothing.
     - ``FormatShutdownTest``
   * - SD-5
     - A bitmap write given up during the drain still lets the shutdown
       reach 10b, with that line stale in DRAM.
     - low
     - None in the RTL. The tracker interface states that SHST 10b with
       CSTS.CFS or ``TRK_STATUS.FATAL`` set means the bitmap is not clean,
       so firmware reads ``FAIL_STATUS`` first.
     - ``DrainWritebackTest`` (a write-back that fails every attempt sets
       CSTS.CFS)

Protocol models
---------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - M-1
     - The walker's parent-clear write and a mark's parent-set write are in
       flight together, and the mark completes on the walker's response.
     - high
     - Every bitmap write uses one AXI write ID, so writes reach DRAM in
       issue order, and a mark completes only when every write issued up to
       its own is acknowledged.
     - ``make model`` (``trk_messages.m``)
   * - M-2
     - A read request survives a hard reset and answers a later read of the
       same block.
     - high
     - A back-end reset answers no read that it holds (interface rule).
     - ``make model`` (``trk_messages.m``), ``HardResetTest``
   * - M-3
     - An insert and a split both need the last free entry in one cycle.
     - medium
     - The wait area holds one operation per pipeline stage.
     - ``make model`` (``trk_pipeline.m``), ``test_trk.py::RacesTest``
   * - M-4
     - Walker steps issued every cycle squash each other.
     - medium
     - The walker has one step in flight at a time.
     - ``make model`` (``trk_pipeline.m``)
   * - M-5
     - A written block is deallocated with its whole line while the back
       end holds its ready low. The walker clears the parent bit, the write
       reaches DRAM, and a hard reset loses the queued deallocate. After
       ``RELOAD`` the block reads as fill although the back end still holds
       its data.
     - high
     - The walker takes no step on an entry whose deallocate waits in the
       tracker's queue.
     - ``make model`` (``trk_messages.m``, ``WALK_AFTER_ACCEPT``),
       ``FormatResetTest``, ``test_trk.py::DeallocHeldWalkerTest``
   * - M-6
     - Inserts are counted behind the walker's gate while they still wait
       for an entry. Every queued deallocate is accepted and the table is
       full, but the waiting inserts keep the walker stopped.
     - high
     - An insert is issued only with its entry reserved, so the count holds
       only inserts that own an entry.
     - ``make model`` (``trk_pipeline.m``), ``a_dealloc_wait_bound``
   * - M-7
     - A step squashed by a mark is replayed in order. The mark frees an
       entry, a waiting insert takes it, and the replayed step clears the
       insert's entry before its deallocate is accepted.
     - high
     - A squashed step goes back to the walker, which issues it again
       through the gate.
     - ``make model`` (``trk_pipeline.m``), ``test_trk.py::RacesTest``
   * - M-8
     - A step is chosen in the cycle in which a mark removes its entry, and
       an insert issued right behind it takes that entry. The step clears
       the younger insert's entry.
     - high
     - A step reads its entry as it leaves the first compare stage, and any
       table write after that squashes it.
     - ``make model`` (``trk_pipeline.m``), ``a_step_entry_old``

Review of the per-entry deallocate wait and the fill drop at a controller reset
-------------------------------------------------------------------------------

Two changes were worked through by a reviewer who had no part in them, from
their plans and the RTL, with a copy of the design that carried an exact
check of every walker step against the deallocates the back end had taken.
The walker's wait for the back end is now kept per pending-table entry: each
insert takes a 4-bit number, a 16-bit mask holds the numbers of inserts whose
``BE_DEALLOC`` is not yet accepted, and the right part of a split takes the
newest number when any entry it cuts still waits. At a controller reset, the
scheduler drops the fill requests that the read path has not taken, and the
units of those slots stop waiting for data. These cases held up: a split that
cuts a waiting and an accepted entry in one write, a right part allocated in
the cycle its container's deallocate is accepted, a step squashed by a table
write, the wrap of the 16 numbers with an old entry on an outstanding number,
a full table with every entry waiting, a hard reset with inserts in the
back-end queue, a format piece, a drain or firmware ``FLUSH`` waiting on the
table, a step in flight on an entry that a later mark splits, and a scan
whose choice starts to wait before its step issues; for the reset, a fill
taken in the cycle stop rises, a tracker answer in the first stop cycle, a
Compare with fill, a DMA segment parked for a slot whose fill is dropped, a
clear followed at once by a new enable, protection information enabled, the
layout sizes, and a back-end read whose data has not started.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 27

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - G-1
     - After a step retires an entry, the walker's choices of the last and
       the running sweep still name it, the next insert refills it, and the
       walker waits for that insert's acceptance as under the global wait.
       The bench's second job took 6,544 cycles against 5,696 before the
       wait.
     - medium
     - The walker keeps the best two entries of each sweep, and on a
       retired or waiting target it tries those of the last sweep, then
       those of the running sweep, then the entry that the scan passes. The
       second job takes 5,654 cycles.
     - ``test_trk.py::Dsm256MaxTest``, ``DsmPairTest``,
       ``test_trk.py::WalkerSmallestFirstTest``
   * - G-2
     - With the wait only in the walker, the ordering proof, which cuts the
       walker's step outputs, loses the gate, and no property states the
       per-entry rule.
     - high
     - The pipe checks the step's own entry at issue through a table port
       of its own, and the proof counts, per entry, the acceptances that it
       still waits for. The proof fails with the issue check removed or the
       split numbering weakened.
     - ``make formal`` (``trk_order``)
   * - G-3
     - No test reached a split of a waiting entry. With every right part
       numbered as accepted, the 42 tracker tests still passed.
     - medium
     - A directed test splits a waiting deallocate beside an accepted one,
       and the bench checks every walker clear against the deallocates that
       the back end has taken.
     - ``test_trk.py::DeallocHeldSplitTest``,
       ``test_trk.py::DeallocSlowPairTest``
   * - G-4
     - The Murphi models, the proof's document and the tracker documents
       stated the global wait, and one outcome at the ports changes: a write
       that splits an entry of a full table no longer waits for the back
       end unless every entry waits.
     - medium
     - Both models carry the numbers (repeating after three, so the wrap is
       reached) and fail with the rule off or the split numbering weakened.
       The documents state the per-entry rule.
     - ``make model``, tracker interface (Where requests meet)
   * - G-5
     - The walker retires the shortest entry whose deallocate is accepted,
       not the shortest entry, when the shortest one waits.
     - low
     - Kept, because a waiting entry cannot be stepped. A write that needs
       an entry waits while the walker retires the shortest entry that it
       may step, which is the shortest entry whenever none waits. Stated in
       the tracker interface (Walker).
     - ``test_trk.py::WalkerSmallestFirstTest``
   * - G-6
     - A per-entry wait bit kept in its own register would still hold the
       number of an entry's last occupant in the cycle after an insert
       refills it, so a step could issue on the new insert's entry.
     - high
     - The issue reads the entry's valid flag, and its wait from its
       number and the mask, in the cycle of issue. The scan's registered
       copy only ranks the entries.
     - ``a_step_after_accept`` in ``bnv_trk_pipe``,
       ``test_trk.py::DeallocSlowPairTest``
   * - S-1
     - Under loaded reads with a back end that streams at one beat a cycle,
       CC.EN cleared while 48 slots hold data waiting for the host: the DMA
       engine still writes every released segment without strobes, and
       RDY clears 6,431 cycles after the last back-end response against
       5,000.
     - medium
     - Every segment that leaves the park during stop is a bit bucket, so
       only the segments that the write path had taken before stop, at
       most three, are still written.
     - ``ResetStreamLoadTest``, ``test_dma.py::StopParkTest``,
       ``DisableLargeReadTest``
   * - S-2
     - The scheduler's text said that no slot is handed out during stop,
       but a pending drain flush can take a freed slot then.
     - low
     - The text is corrected. The flush moves no data, so the slot's wait
       for the DMA is unchanged.
     - documents only
