Design review
=============

The architecture was reviewed before design work by reviewers who had no
part in it and who worked concrete cases through it. A second review of the
plan added six cases, and the two protocol models of the allocation tracker
added their counterexamples. Each row gives the failing case, its severity,
the fix or the reason for none, and the test or run that covers it. Tests
are named as ``file::test`` for the unit testbenches and by their class for
the top-level tests in ``dv/tests/cocotb_top.py``. Every named test passed
in the last run of ``make test``, and both models passed in ``make model``,
except ``LoadedReadTest``, which runs to completion but misses its latency
and utilization targets (``doc/known_issues.rst``).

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
     - ``HardResetTest``, ``test_dma.py::test_stale_response``,
       ``test_dma.py::test_reset_mid_traffic``,
       ``test_trk.py::test_dram_events``
   * - DR-2
     - A DSM completes, a write into its range completes, and a hard reset
       loses the pending table and the dirty line holding the write's mark.
     - high
     - The back-end request stream is the one order of block contents. Marks
       are written through to DRAM before the CQE. Firmware reloads level 3.
     - ``HardResetTest``, ``test_trk.py::test_hard_reset``, ``make model``
       (``trk_messages.m``)
   * - DR-3
     - A data write gets SLVERR after its command's CQE and MSI-X went out on
       the same write ID.
     - high
     - An error on any posted write sets CSTS.CFS and sends an event to
       firmware.
     - ``test_dma.py::test_errors`` (event), ``HostErrorTest`` (SLVERR on a
       CQE write sets CFS). Errors on a data write and on an MSI-X write are
       not injected at the top level yet.
   * - DR-4
     - A DSM range runs past its namespace, an 80h rule matches a range that
       DMRL excludes, or 82h is returned without AD.
     - high
     - Ranges are clipped first. With the variants bit clear any excluded
       block gives 83h. Processed ranges are then checked for LBA Out of
       Range, 80h and, with AD only, 82h.
     - ``DsmTest``, ``test_trk.py::test_dsm_worked_examples``,
       ``test_trk.py::test_dsm_failures``
   * - DR-5
     - A 256-range DSM fills the table and a second DSM follows. The insert
       has no full-table rule, and a flat bitmap makes retirement slow.
     - high
     - Hierarchical bitmap, inserts wait outside the pipeline while the
       walker has priority, 256 table entries.
     - ``test_trk.py::test_dsm_256_max`` (second job measured),
       ``DsmTest``
   * - DR-6
     - After a table-filling DSM, a write lands inside range 0 and waits for
       the walker to retire a 16,384-line entry.
     - high
     - Retirement is bounded by the hierarchical bitmap.
     - ``test_trk.py::test_full_table_write`` (36 cycles)
   * - DR-7
     - An extended-LBA write puts a page boundary inside slot word 127, and
       two host reads fill that word in either order.
     - high
     - Partial words go through a merge buffer and are written once whole.
     - ``test_dma.py::test_h2c_placement``, ``ReadWriteTest``
   * - DR-8
     - Firmware reclaims flash for a block whose bitmap bit is still 0 in
       DRAM.
     - high
     - The back end reclaims only on deallocate requests in stream order.
     - ``DsmRandomTest``, ``test_trk.py::test_random_mix``
   * - DR-9
     - CQ 3 is full and its SQ keeps being fetched until every tag is parked
       on it.
     - medium
     - Replaced by CQ entry reservation before each fetch (case R2-5), so no
       completion is ever parked.
     - ``CqFullMsixTest``
   * - DR-10
     - 128 doorbells at once with a slow validator and few tracker misses
       give a p99.9 of about 900 cycles.
     - high
     - One command per two cycles through fetch, validation and dispatch;
       32 tracker misses outstanding.
     - ``LoadedReadTest``, ``test_trk.py::test_lookup_burst``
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
     - ``test_trk.py::test_overlap_one_free``, ``make model``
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
     - ``ErrorCompletionTest`` (timeout, fence and release)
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
     - The tracker lookup runs before slot grant. A slot wait counts as a
       host or back-end wait while every slot is busy with external work.
     - ``LoadedReadTest``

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
     - ``make model`` (``trk_pipeline.m``), ``test_trk.py::test_races``
   * - M-4
     - Walker steps issued every cycle squash each other.
     - medium
     - The walker has one step in flight at a time.
     - ``make model`` (``trk_pipeline.m``)
