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
     - Misses both targets. Best figure, from this test in ``make test``:
       all 4,096 reads done in 650,432 cycles, p99.9 in-controller latency
       646,128 cycles against 600, host-write utilization 80.6 % against
       90 %. Back-end reads leave the block at about one every 150 cycles
       while slots are free, because the tracker's cache runs one operation
       at a time and replays parked operations in order behind each miss,
       so random lookups are serialized on DRAM latency. During gaps on the
       host write channel the data buffer also refuses the DMA engine's slot
       reads for hundreds of cycles, which points at its bank arbitration.
       Neither cause has been fixed after two attempts at the figure (the
       second fixed a stall in the DMA write queue).
   * - ``make formal``: ``trk_order`` bounded check
     - Fails. No engine decides step 12 of the split-versus-walker check at
       four entries within the 120-second limit, and step 12 is the first
       at which a walker clear can meet a written block. The cover task
       reaches every cover by step 16, and a planted fault is found at
       step 12 when that check runs alone. ``formal.sh`` reports it as a
       known issue.
   * - Mutants M12, M17, M26 and M28
     - Survive with no test and no finished proof (``doc/mutants.rst``).
       M12, M17 and M28 are equivalent by reading. M26 needs a test that
       observes which entry the walker retires first.
   * - Mutants of the units tested at the top level
     - The 15 rows for the register file, arbiter, command table,
       scheduler, completion engine and exception path are drawn and
       committed but have not been run. Each needs its own top-level build,
       so they are not in CI yet (``make mutants-top``).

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
   * - Coverage
     - The ``coverage`` target (90 % of lines and branches, and the test
       plan's cover points) is not built.
   * - ``make synth`` of the full design
     - No figure yet. The flow rejects four register arrays over 4,096 bits
       that are not behind the RAM wrappers (the tracker table's start and
       end arrays, the tracker cache's tags and the key table's valid bits),
       so plain ``make synth`` fails. A run that allows them as flops was
       still in technology mapping after 30 minutes. Only the exception
       path has a synthesis and timing result (``doc/synthesis.rst``).
   * - ``make pnr`` on the full design and a gate-level test of the netlist
     - Not run. The exception path alone reached global route with positive
       slack at both corners, and its detailed route was stopped for lack
       of memory.
   * - Third formal proof
     - No proof of the data buffer's slot allocator or of ``bnv_fifo`` yet.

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
   * - Back-end scheduler
     - A CQE can wait behind a queued data segment of another command whose
       back-end data has not arrived, because the DMA write queue is in
       order.
   * - Testbenches
     - The unit testbenches use cocotb without pyuvm. The top-level suite
       takes about half an hour on eight cores against the ten-minute aim.
       ``QueueDeleteTest`` never sees an 08h completion, host write errors
       are injected only on a CQE write, protection information is tested
       at the top level on type 1 with separate metadata only, weighted
       round robin is checked for urgent-first order but not for its
       weights, and the BAR0 and firmware masters apply no random
       backpressure.
