Known issues
============

Each entry is one line of fact and one reason. Failing tests stay in the
suite, marked as expected failures so that CI passes, and are listed here.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Status and reason
   * - ``LoadedReadTest`` (128 queues of 32 random 4 KiB reads)
     - Fails both targets. Best figure (``make test``): 885 of 4,096 reads
       done 800,000 cycles after the doorbells, p99.9 in-controller latency
       794,458 cycles against 600, host-write utilization 18.4 % against
       90 %. The back-end reads leave the block at about one every 150
       cycles while slots are free: the tracker's cache runs one operation
       at a time and replays parked operations in order behind each miss,
       so random lookups are serialized on DRAM latency.

Not built yet
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - Abort by SQID and CID
     - The command table has no lookup port for firmware yet.
   * - Format through the tracker
     - Firmware may write the bitmap directly only while the tracker is
       unused, followed by ``RELOAD``. An insert of a whole namespace range
       by firmware is not built.
   * - Status 08h on SQ deletion
     - Deleting an SQ stops its fetch, but commands already fetched always
       run, so no command completes with 08h.
   * - Coverage, mutants at the top level, ``make pnr`` and a gate-level
       test of the netlist
     - Not yet in CI. See the sections below.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Weakness
   * - Host DMA engine
     - At most 16 partly covered slot words are open at once. Many
       interleaved units with unaligned segments could wait for each other.
   * - Back-end scheduler
     - After a watchdog timeout a late response can free the slot while
       the DMA engine still has a host transfer queued for it. The DMA
       engine has no cancel.
   * - Back-end scheduler
     - The idle read figure (144 cycles) leaves 6 cycles of margin under
       the 150-cycle target.
   * - Allocation tracker
     - A second 256-range deallocate right behind a first one takes 16,444
       cycles in the tracker's testbench, because each retired entry costs
       about 64 cycles.
   * - Allocation tracker
     - ``o_rsp.err`` is never set. A DRAM read error makes the line read as
       written, so the back end's no-data flag decides.
   * - Command table
     - The key table keeps 8,192 valid bits in flops so that a controller
       reset empties it in one cycle, over the 4,096-bit limit for flop
       arrays.
   * - Completion engine
     - Per-CQ state is about 10,700 flops, because several paths read it in
       one cycle.
   * - Register file
     - Doorbells still queued when a controller reset completes are
       delivered afterwards and reported as invalid. CC.AMS is stored but
       not passed on: firmware selects weighted round robin in the ARB
       register.
   * - PRP and SGL walker
     - An SGL unit that needs descriptor reads fetches one 16-byte
       descriptor per host round trip and holds back the units behind it.
       A unit may use at most 31 SGL descriptors.
   * - Testbenches
     - The unit testbenches use cocotb without pyuvm. The top-level suite
       takes about half an hour against the ten-minute aim.
