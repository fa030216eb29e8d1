Microarchitecture
=================

The block is split into eleven units that exchange valid/ready streams. A
stream transfers when valid and ready are both high on a rising clock edge.
A sender never withdraws valid or changes the payload before the transfer.
All payload types are packed structs in ``rtl/pkg/bnv_pkg.sv``. The ports of
every unit are fixed by its top module, and ``rtl/top/bnv_top.sv`` connects
them by name. The whole block runs on ``clk`` with the synchronous active-low
``rst_n``.

Units and their top modules
---------------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Folder
   * - Register file and doorbells
     - ``bnv_regs``
     - ``rtl/regs``
   * - SQ arbiter and fetcher
     - ``bnv_sq_arb``
     - ``rtl/arb``
   * - Command table and validator
     - ``bnv_cmd_table``
     - ``rtl/cmd``
   * - PRP and SGL walker
     - ``bnv_walker``
     - ``rtl/walk``
   * - Host DMA engine
     - ``bnv_host_dma``
     - ``rtl/dma``
   * - Data buffer manager
     - ``bnv_data_buf``
     - ``rtl/buf``
   * - Back-end scheduler
     - ``bnv_be_sched``
     - ``rtl/sched``
   * - Allocation tracker
     - ``bnv_alloc_tracker``
     - ``rtl/trk``
   * - Protection engine
     - ``bnv_pi_*``, instantiated in the back-end data paths
     - ``rtl/pi``
   * - Completion engine
     - ``bnv_cpl_engine``
     - ``rtl/cpl``
   * - Exception path
     - ``bnv_exc``
     - ``rtl/exc``

Shared primitives sit in ``rtl/common``: ``bnv_fifo`` (flop FIFO),
``bnv_ram_sp`` (single-port RAM, one-cycle read, no write mask) and
``bnv_ram_1r1w`` (one read and one write port, one-cycle read, old data on a
collision). Every RAM in the design is one of these wrappers.

Controller state
----------------

``bnv_regs`` drives ``ctrl_t`` to every unit.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``enable``
     - CC.EN is set and no disable is in progress. Doorbells are accepted and
       queues are fetched.
   * - ``stop``
     - CC.EN was cleared. Units stop fetching and dispatching, drop work that
       has no back-end request outstanding without a completion, and wait for
       outstanding back-end and AXI responses. A slot that host reads are
       still filling is kept until the DMA engine is idle, and a Read
       unit's slot also until its back-end data, or a fill that had started,
       is in. Fills not yet started are dropped. A unit raises
       ``o_idle`` when it holds nothing outstanding. A fenced slot whose
       command has completed counts as idle in the scheduler and the data
       buffer (``kept``).
   * - ``clear``
     - One-cycle pulse once every unit is idle during ``stop``. Units return
       queue and command state to the reset state. The tracker keeps its
       table and cache.
   * - ``shutdown``
     - CC.SHN was written. Fetching stops and commands in flight complete.
   * - ``flush``
     - One-cycle pulse once every unit is idle during ``shutdown``. The
       scheduler sends one drain Flush through the tracker to the back end
       and pulses ``o_flush_done`` once the back end has answered it and the
       tracker has answered its drain, whose write-back DRAM has then
       acknowledged.
   * - ``ready``
     - CSTS.RDY.

``o_idle`` is the AND of every unit's idle output.

Configuration bus
-----------------

Firmware reaches every unit's tables through the firmware AXI4-Lite port,
which ``bnv_regs`` turns into a broadcast configuration bus. A write
(``o_cfg_wr_valid`` with ``cfg_wr_t``) is seen by every unit in the same
cycle. A unit may snoop a table that it does not own (the completion engine
keeps its own copy of each SQ's CQ number, for example). A read
(``o_cfg_rd_valid`` with an address) is answered by the one owning unit with
a one-cycle ``o_cfg_rd_valid`` pulse and data, at most 16 cycles later. Units
drive zero data when not answering, and the top level ORs the answers.
``bnv_regs`` answers a read of an address that no unit owns with zero and
SLVERR after 16 cycles. One read is outstanding at a time. Admin queue
registers (AQA, ASQ, ACQ) written through BAR0 are forwarded on the same bus
as writes to entry 0 of the SQ and CQ tables.

.. list-table:: Firmware address map
   :header-rows: 1

   * - Range
     - Owner
   * - 0x0000 to 0x00FF
     - Register file: identification, controller control and status,
       interrupt status and enable, mailbox
   * - 0x0100 to 0x013F
     - Command table: MDTS and validation settings
   * - 0x0140 to 0x017F
     - Back-end scheduler: slot release, status
   * - 0x0180 to 0x01BF
     - Exception path: watchdog timeout, error log, asynchronous events
   * - 0x01C0 to 0x01FF
     - Completion engine: interrupt coalescing
   * - 0x0200 to 0x03FF
     - Allocation tracker: bitmap base, DSM limits, rule tables, control
   * - 0x1000 to 0x1FFF
     - SQ table (arbiter), 16 bytes an entry, and arbitration settings
   * - 0x2000 to 0x2FFF
     - CQ table (completion engine), 16 bytes an entry
   * - 0x3000 to 0x33FF
     - Namespace table (command table), 32 bytes an entry

Command flow between units
--------------------------

Fetch
~~~~~

A doorbell write to BAR0 becomes a ``db_t`` on ``sqdb`` (SQ tail) or
``cqdb`` (CQ head). The arbiter owns SQ state and the completion engine owns
CQ state. Each checks its doorbells and reports an invalid one as an event.

Before a fetch the arbiter reserves CQ entries on ``cqres`` (CQ number and a
count of one to eight). The completion engine answers on ``cqres_rsp`` with
the number it granted, which is at most the CQ's free entries less those
already promised. A CQ entry is therefore reserved for every fetched SQE, and
the completion engine never meets a full CQ for a command it must complete.
I/O fetches also take tag credits, which ``bnv_cmd_table`` returns on
``tag_free`` with the SQ number when a tag is released. Admin SQEs take no
tag. Admin fetches take mailbox credits instead, so an admin SQE never waits
at the arbiter's output for firmware. A fetch reads up to eight SQEs in one
host read, and the fetch control starts one fetch every second cycle. The
arbiter reports each new SQ head on ``sqhead`` for the CQE build. I/O SQEs go
to the command table on ``sqe``, admin SQEs to the mailbox on ``asqe``.

Fetch reads are taken as they return. Each read has an entry in the
arbiter's outstanding-fetch table and a 16-beat entry of the DMA engine's
fetch store, and the entry number travels with the request and the beats. A
read waits in the store only while an older read of its own SQ is
outstanding, so SQEs keep fetch order within an SQ and no SQE waits for a
host read of another SQ.

The returned beats enter the arbiter through a two-entry FIFO, so the table
lookup by entry number and the release of the entry start from a flop
instead of the DMA engine's output. This adds one cycle to the fetch return
and keeps its rate of one beat a cycle.

Validation and dispatch
~~~~~~~~~~~~~~~~~~~~~~~

The command table gives each I/O SQE a tag, registers (SQID, CID) and checks
the command. A failed check ends the command at once with a ``cpl_t`` to the
completion engine and an ``err_rec_t`` to the exception path. A good command
waits in the dispatch queue and is sent on ``disp`` as a ``disp_t``, which
holds the fields the scheduler reads and the namespace entry. Every
command, including Dataset Management and Flush, goes to the back-end
scheduler. The scheduler reports the end of each command on ``done``. The
command table then builds the ``cpl_t``, releases the key and the tag when
the completion engine accepts it, and returns the tag credit.

Per-command storage
~~~~~~~~~~~~~~~~~~~

Each unit keeps the per-tag fields that it reads in a RAM of its own. All of
them are written in the one cycle in which a good command leaves the
validator, each through its RAM's single write port, and each RAM has the
one reader below:

.. list-table::
   :header-rows: 1

   * - RAM
     - Fields
     - Written by
     - Read
   * - Walker context (``u_walker.g_ctx_bank[0..7].u_ram``)
     - ``walk_ctx_t``: PSDT, PRP1 or SGL1, PRP2, MPTR, NLB, block size,
       metadata and extended-LBA flags, DSM range count, then the walk state
     - The command table on ``ctx``. The push waits while a walker lane
       writes back, because write-backs keep the port.
     - By the walker when a unit of the command is not in a lane
   * - Completion context (``u_cmd_table.u_cpl.u_context``)
     - SQID, CID, namespace, SLBA, key location
     - The command table
     - At the command end, by tag, for the CQE, the error log record and
       the key release
   * - Dispatch queue (``u_cmd_table.u_queue.u_ram``)
     - ``disp_cmd_t``: tag, SQID, opcode, namespace with its write count
       and a broadcast-Flush flag, SLBA bits 35:0, NLB, FUA, DEAC, PRACT,
       PRCHK, EILBRT, ELBAT, ELBATM, DSM fields
     - The command table, in arrival order
     - Once, at the queue head

The namespace attributes are not stored per command. The dispatch queue
reads the namespace entry by its index when a command moves into the
``disp`` output register, and the validator reads it in its decode stage. A
command whose entry was written in between completes with 0Bh, in the range
stage or at the queue head, because the walker context already holds the
older format. The namespace table (``bnv_ns_table``) keeps a 13-bit write
count and an advance flag for each entry. The validator sets the flag, a
cycle late, for each good command that leaves its range stage, and a write
advances the count only while the flag is set (or being set) and clears
it. A write while the command is still in the range stage is caught there
instead, from a per-entry write strobe, so the range stage never lets a
command out with a count that a write has already passed. Each advance is
owed to a different good command, and every advance after the first that a
waiting command sees is owed to a command queued behind it, so 4,096 tags
bound those advances to fewer than 2^13. The command table checks in simulation
that every command handed out on ``disp`` carries the entry it was
validated with (``a_disp_entry_checked``).

SQID, namespace and the low SLBA bits are held both in the dispatch queue
and in the completion context. Reading them from the completion context at
dispatch would give that RAM a second reader, and a queue entry is freed at
dispatch. The scheduler's own 256 command contexts, including
its Dataset Management RAM (``u_be_sched.u_ctl.u_dsm_ram``, 256 x 114 with
the namespace entry), are written when it takes a command from ``disp``.

.. list-table:: Per-tag RAMs, 4,096 entries each
   :header-rows: 1

   * - RAM
     - Bits before
     - Bits now
   * - Dispatch queue
     - 504 a tag (the whole ``cmd_t`` with the key location), 2,064,384
       in 256 ``fakeregfile_128x64``
     - 180 a tag, 737,280 in 96 ``fakeregfile_128x64``
   * - Walker context
     - 318 a tag, 1,302,528
     - 318 a tag, 1,302,528
   * - Completion context
     - 107 a tag, 438,272
     - 107 a tag, 438,272
   * - Total
     - 3,805,184
     - 2,478,080

The dispatch queue also keeps three flag bits a tag in two RAMs of 64 bits
a row (whether the tag is in the queue RAM, and its Abort mark), and the key
table keeps its valid bits as insert and release flags in three such RAMs,
where there were 16,384 flops before. The command table's interface
document describes how they are read and written.

Before this layout the scheduler wrote the walker context when it took the
command, from the ``cmd_t`` that the dispatch queue had kept whole, so the
data pointers, the metadata pointer and the namespace attributes were
stored twice.

A command that leaves the dispatch queue without being dispatched (marked
by an Abort, its SQ deleted, its namespace entry written, or the controller
stopping) sends only its tag
and status to the completion stage, which takes it in turn with the
scheduler's command ends and reads the completion context by tag.

Front-end rate
~~~~~~~~~~~~~~

SQEs arrive over the 256-bit read channel at two beats each, so the path from
an SQE's arrival to its unit's first back-end request must take one command
every two cycles. ``FrontendBurstTest`` (``dv/tests/cocotb_frontend.py``)
rings 16 SQs of eight 4 KiB reads whose blocks each lie in a bitmap line of
their own, so every tracker lookup misses the cache. It counts the handshakes
of each stream through the testbench hierarchy and fails when a stage takes
fewer than 0.5 transfers a cycle while its input is valid. A stage held back
by a later one shows the later stage's rate, so the first stage of a run of
low figures is where you look for the limit.

.. list-table:: ``FrontendBurstTest``, default build, seed 20261
   :header-rows: 1

   * - Stage (stream)
     - Transfers a cycle while offered
     - Transfers a cycle from first to last
   * - Arbiter hand-off (``sqe``)
     - 1.000
     - 0.447
   * - Tag and key insert (key stage to validator)
     - 1.000
     - 0.447
   * - Validation (validator output)
     - 1.000
     - 0.447
   * - Dispatch queue (``disp``)
     - 0.901
     - 0.428
   * - Dispatch queue supply (``disp`` transfers in cycles in which the
       scheduler is ready and the queue holds a command)
     - 1.000
     - 0.428
   * - Unit split (units into the lookahead ring)
     - 0.877
     - 0.426
   * - Tracker lookup (``TRK_LOOKUP`` into the tracker issue)
     - 0.703
     - 0.419
   * - Lookup answers
     - no ready
     - 0.295
   * - Slot bind
     - 0.356
     - 0.255
   * - Tracker operations (lookups and reads into the tracker)
     - 0.908
     - 0.430
   * - Back-end request
     - 1.000
     - 0.255

The first three stages see the SQEs at the rate the host returns them (0.447
a cycle, with gaps between reads) and never hold them. The tracker takes
0.908 operations a cycle while offered. Its unit queue holds eight
operations, which covers the four cycles each one holds its place, so the
table pipeline takes one operation a cycle, and operations wait for the
cache's compare stage in a 32-entry queue behind the table stage, so reads
go on to the back end while cold lookups wait. In its own testbench the
tracker takes a cold lookup and a read of each of 128 commands at 1.0
operations a cycle (``test_trk.py``, ``ColdMixBurstTest``). Here the lookup
answers leave at 0.295 a cycle over their span, because every lookup needs a bitmap line
read and the DRAM model returns one every 3.28 cycles (two idle cycles after
each single-beat read). Slot bind waits for the answers, and the 128th
back-end request leaves 321 cycles after the last SQE. With the DRAM model
set to return reads back to back (a changed copy of the testbench settings,
not in the suite), the tracker takes 1.0 operations a cycle while offered,
``SqeBurstTest`` passes, and slot bind at 0.339 a cycle while offered is the
only stage under the rate. The key stage runs at exactly one command every two cycles when it
limits, with no margin, and the dispatch queue supplies one command a cycle.

The rates of the command table's stages follow from their structure:

.. list-table:: Command table stage rates
   :header-rows: 1

   * - Stage
     - Commands a cycle
     - Limit
   * - Entry stage
     - 0.5
     - Takes an SQE only when empty, so ``sqe`` ready comes from flops. The
       SQE moves on in the next cycle when the key stage is empty.
   * - Key stage
     - 0.5
     - Takes an entry only when empty, which keeps the set compare off the
       entry stage's path. An SQE takes two beats, so this is the arrival
       rate, with no margin.
   * - Validator input
     - 0.5
     - Takes a command only into an empty decode stage.
   * - Dispatch queue
     - 1.0
     - One RAM read a cycle while the prefetch buffer has room, and one
       dispatch a cycle from the output register.
   * - Scheduler intake
     - 1.0 for single-unit commands
     - One unit a cycle, and the next command in the cycle the last unit
       leaves.

The fetch control starts one fetch every second cycle whatever its size, and a
queue is picked again once its previous fetch has issued, nine cycles after
its previous pick at the earliest. Small fetches therefore keep up while five
or more SQs have work.

The fetch-rate targets follow from the specification's budgets at 575 MHz
and a host latency of 400 cycles. SQEs cross the 256-bit read channel at one
every two cycles, so a burst of fetch reads must bring 0.5 SQEs a cycle,
which for one-SQE reads is 0.5 reads a cycle. Such a burst cannot last,
because 0.5 reads a cycle over a 400-cycle round trip would need 200 reads
outstanding against the 128 host reads of the specification. The 32 fetch
table entries allow a burst of 32 one-SQE reads, and about 0.08 reads a cycle
after that. Sustained, fetches must carry the command rate of the host link,
which at 15.75 GB/s with 4 KiB reads is 0.00669 commands a cycle. Each rate
is measured from the cycle when the last doorbell has been written, because
the 16 doorbells of a test take 49 cycles through BAR0.

``FetchSmallBurstRateTest`` rings 16 SQs of eight 4 KiB reads, first from
entry 60, where each SQ's eight SQEs split into two fetches of four at the
page end, and then with ARB.BURST 0, which gives one SQE a fetch.
``FetchOneSqeSustainTest`` rings the same 128 reads with ARB.BURST 0 on a
fresh block. Both count fetch reads on the host AR channel (``make test``).

.. list-table:: Fetch rate from the last doorbell, default build, seed 20261
   :header-rows: 1

   * - Case
     - Measured
     - Target
   * - Page split, 16 SQs from entry 60
     - 68 SQEs in 33 cycles, 2.06 SQEs a cycle
     - 0.5 SQEs a cycle
   * - ARB.BURST 0, first 32 reads
     - 17 reads in 33 cycles, 0.515 reads a cycle
     - 0.5 reads a cycle
   * - ARB.BURST 0, all 128 reads
     - 113 reads in 1,335 cycles, 0.0846 reads a cycle
     - 0.00669 reads a cycle

Fifteen of the reads in each case leave before the last doorbell. Of the
gaps between the first 32 reads, 29 are two cycles and two are four cycles,
both while fewer than five SQs have work during the first doorbells.

Units and slots
~~~~~~~~~~~~~~~

The scheduler splits a command into units, one for each 4 KiB-aligned group
of blocks (eight 512-byte blocks or one 4 KiB block). The first and last
units of a command can hold fewer blocks. A slot holds a unit in media
layout: block data packed from word 0, then 8 bytes of metadata per block
packed from word 128 (``META_WORD_BASE``). The back-end streams use the same
layout, so a unit of ``n`` blocks of 512 bytes is ``16n`` data beats followed
by ``ceil(n/4)`` metadata beats when the namespace has metadata.

Slots come from ``bnv_data_buf`` on ``alloc`` with a generation number. The
buffer increments a slot's generation when the slot is freed. Every back-end
request, data beat and response carries slot and generation, and the
scheduler drops a response or read beat whose generation does not match.

Read, Verify and Compare units do their tracker lookup before they take a
slot. The scheduler sends ``TRK_LOOKUP`` with a unit identifier and gets the
deallocated-block mask on ``trk_rsp``. It then takes a slot and sends
``TRK_READ``, which the tracker turns into a back-end read request in its
pipeline order, unless every block is deallocated or DULBE applies, in which
case no request is sent and the scheduler fills the slot itself. Write and
Write Zeroes units take a slot, have their data placed, then send
``TRK_MARK``. The tracker puts the back-end write request on the stream in
pipeline order and answers once its bitmap lines are written through to
DRAM. Flush commands send ``TRK_FLUSH``, which carries a slot and becomes
one back-end flush request. The tracker is the only source of back-end
requests.

Pending-deallocate table
~~~~~~~~~~~~~~~~~~~~~~~~

The pending-deallocate table (``bnv_trk_table``) holds 256 ranges in 16
groups of 16 entries (``bnv_trk_group``). The tracker pipeline
(``bnv_trk_pipe``) issues one operation a cycle into two compare stages and
the table stage. It takes firmware commands first, then an urgent walker
step, then the unit queue (eight entries), then inserts, and last a
background walker step. An insert writes its entry in the first compare
stage, and a mark or a walker step writes the table in the table stage and
squashes the younger operations, which replay in order.

Inserts from the DSM and format engines enter a two-entry skid buffer in
the pipe. Its ready comes from its own count, so the engines' insert
handshake starts from flops, and the issue choice reaches only the pipe's
own registers. An insert
reaches the first compare stage one cycle later than it would straight from
the port, at the same rate of one a cycle. A DSM or format job still
completes only when the back end has accepted every deallocate request of
its inserts, so the buffer changes no order that a host can see.

A mark or an insert is issued only while a free entry is left for it beside
those reserved by the marks and inserts already in the stages, and only
while fewer than two are reserved.
The table gives its free entries as a registered count, capped at three and
reduced by an allocation made in the cycle it was counted, so it never
overstates the free entries as the cycle starts. The empty flag that a
draining flush waits for is registered the same way. The valid flags
therefore reach no issue decision in the cycle they change, and a freed
entry is seen one cycle after its release.

A walker step is issued only on an entry whose deallocate requests the back
end has accepted. Every insert takes a 4-bit number from a wrapping counter
when it is issued, and its entry keeps that number in flops beside its range.
A 16-bit mask in the pipe holds the numbers of the inserts issued and not yet
accepted. Its bit is set at the issue and cleared by the back-end queue's
accept pulse, which comes in issue order. The three stages and the
four-entry back-end queue hold at most seven such inserts, so the waiting
numbers never repeat. An entry waits while the mask bit of its number is
set. The bit is read through a 16-to-1 multiplexer from flops, and the issue
choice sees it for the step's own entry, next to the valid flag.

A split gives its right part the number of the newest insert issued when
any entry that it cuts waits, and otherwise the number accepted last, which
no waiting insert holds. The newest insert is accepted after every insert
that the cut entries come from. Whether a cut entry waits is registered
during the search for the largest end, which every split waits for. The
left parts keep their numbers. An old entry whose number comes round again
waits until the insert that now holds the number is accepted, which is at
most seven accepts. An entry therefore waits only when the count of
unaccepted inserts is not zero.

The walker's scan ranks an entry by its length below a flag that the entry
waits, so a waiting entry is chosen only when no other is valid. The scan
keeps the best two entries of each sweep. When the walker's target retires
or waits, it takes the last sweep's first or second choice, the running
sweep's best two or the entry that the scan passes, and it drops a choice of
the last sweep that its probe finds retired. It therefore goes on with
accepted entries while the insert that refilled a freed entry passes the
pipeline and the back-end queue.

Allocation tracker cache
~~~~~~~~~~~~~~~~~~~~~~~~

The tracker's bitmap cache (``bnv_trk_cache``) holds 256 lines of 256 bits
in four ways of 64 sets. Level 0 lines own the lower half of the sets, level 1
the third quarter and level 2 the last quarter, so the three lines of one
path sit in different banks. Level 3 (4,096 bits) is kept in flops, in two
alike halves of eight lines (``bnv_trk_top``). An
operation passes the stages below in order. The decide stage either hands
it to the read intake or parks it, and a parked operation returns through
the replay stage once its lines are filled and the operations ahead of it
on them have left.

.. list-table:: Cache stages
   :header-rows: 1

   * - Stage
     - Module
     - Work
   * - Compare
     - ``bnv_trk_decide`` (``bnv_trk_probe``), ``bnv_trk_queue``
     - Head of the operation queue. Compares the three path lines with the
       tags and adds their DRAM addresses.
   * - Decide
     - ``bnv_trk_decide`` (``bnv_trk_hazard``, ``bnv_trk_victim``)
     - Decides hit, hold, park, victim ways and miss identifiers from
       registers, and starts the write-back of a dirty victim.
   * - Park and replay
     - ``bnv_trk_park``, ``bnv_trk_cache``
     - 48 parked operations, each waiting for its fills and for one
       predecessor on each line. The replay stage holds one operation.
   * - Read intake
     - ``bnv_trk_intake``
     - Two entries, so that the decide and replay stages hand over an
       operation on a registered ready.
   * - Read, update, write
     - ``bnv_trk_lines`` (``bnv_trk_path``)
     - Reads the lines from the banks, applies the operation, writes the
       banks, writes marks through to DRAM and queues the answer.
   * - Fill
     - ``bnv_trk_fill``, ``bnv_trk_miss``
     - 48 line reads in flight. A returned line is registered with its
       cache line before it takes a bank. Zero fills go first.
   * - Write-back
     - ``bnv_trk_flush``
     - One dirty line at a time, the drain scan and the level 3 reload.

Tags, dirty and fill flags, park tails and victim pointers sit in
``bnv_trk_tags``. Each level 3 half answers the two bit reads of the decide
stage and the bit and line reads of the update stage, and the cache picks
the half of each read by its top address bit. The answer stream and the
error log records leave the tracker through ``bnv_trk_out``, and ``bnv_trk_flight`` gives the lines that the intake
and the read, update and write stages hold and write. The rules by which operations on one line hold, park or
replay are given in the tracker protocol document, section Cache stage
rules.

Every decision of the decide stage starts from a register, so that the
decision, the load of the next operation and the writes of the tags, park
entries and miss identifiers fit in one cycle at 575 MHz. The victim ways of
the next operation are chosen a cycle ahead from the lines held in that
cycle, and the read, update and write stages keep control copies of their
operation (lines held, levels written, level 3 line), so that the operation
registers drive only their datapath. The write stage's DRAM addresses and
the write-back address are registered, and a fill takes its bank from a
register.

The cost falls on operations that collide. A miss whose only free way is
released in the same cycle waits one cycle. An operation behind a write of
its line holds until the write stage has written it. An operation on a line
under write-back holds until the DRAM write is accepted. A DRAM fill wakes
the operations parked on its line when it is taken from the read slice and
reaches its bank a cycle later, before any of them can reach the read stage,
so a cold lookup takes as many cycles as before. The read intake loses a
cycle only after two read-stage stalls without a free cycle between them.
Measured with ``test_trk.py`` (``make test``), the cold-lookup figures moved by at most a
few cycles (``LookupBurstTest`` 482 cycles instead of 494,
``ColdLineBurstTest`` 247 instead of 246, ``CacheRateTest`` 0.503 lookups a
cycle instead of 0.507), ``ColdMixBurstTest`` still takes 1.0 operations a
cycle, and the idle 4 KiB read of ``ReadWriteTest`` (``make test``) still
takes 141 cycles in the controller.

Host transfers
~~~~~~~~~~~~~~

The command table writes one ``walk_ctx_t`` per data-carrying command on
``ctx`` when it validates the command, and the scheduler sends one
``xfer_req_t`` per unit on ``xfer``, in unit order per command.
The walker answers each request with the ``seg_t`` segments of that unit, the
last one marked ``last``. A unit that fails gets one ``xfer_err_t`` and then a
closing bucket segment marked ``last``, and an SGL unit that fails part way
has sent the segments walked before the failure ahead of its error. The
scheduler discards what such a unit placed and frees its slot only after the
DMA engine reports the unit.

The walker holds up to eight commands in lanes. Each lane streams a walked
SGL unit's extents to the shared segmenter as it takes the descriptors, and
reads up to four 512-byte descriptor blocks ahead of its walk into frames of
its own RAM, following Segment descriptors as their blocks arrive. PRP units
are resolved whole before the segmenter starts them, because their extents
fit the lane's extent FIFO.

The walk state of every tag sits in eight banks of 512 x 318 bits, picked by
the upper three tag bits, 20 ``fakeregfile_128x64`` each. A walker built
with fewer tags (``TAGS``) has one bank of 512 rows per 512 tags, and one
bank of ``TAGS`` rows below that. Every write, a
context from the command table or a lane's write-back, first goes into a
write stage register and reaches its bank one cycle later. Each bank has
its own write and read address registers, so no address flop drives more
than one bank's macros. The read address is loaded as the unit request is
taken, and the bank is read in every cycle while the request waits for a
lane. A context taken in the same cycle as the unit request for its tag is
in the write stage when the bank is read, and the RAM would return the old
word. The walker then loads the lane from a copy of the write stage instead
of the RAM, so such a request still sees its context.

The walker registers ``stop`` and ``clear`` before they act. The walker's
own logic, each lane and the segmenter keep their own copies, which are
set together one cycle after the input, so everything is emptied one cycle
later than the input rises. Only the accept of a unit request looks at
the input itself, so that a request taken in the first cycle of a stop is
discarded and one taken in the first cycle after it is kept. Segments,
unit errors and list reads are masked with the registered copy, so
anything presented but not taken in the first cycle of a stop is still
withdrawn in the next cycle.

A segment moves bytes
between a host address and a byte offset of a slot. ``c2h`` segments go from
the slot to the host, others from the host into the slot. ``bucket`` marks an
SGL bit bucket, whose slot bytes are skipped. The walker splits segments at
4 KiB host page boundaries.

The DMA engine reports ``placed`` when every byte of a unit's host-to-slot
segments is written into the slot, and ``sent`` when every write beat of a
unit's slot-to-host segments has been issued on the host write channel. An
AXI read error on a placement sets ``err`` in ``placed``. Reads for the
walker return in request order and reads for the fetcher as described under
Fetch, each on its own beat stream, beats aligned to 32 bytes starting with
the beat that holds the first byte.

The DMA engine parks the slot-to-host segments of each read unit per slot
and releases a slot's segments when the scheduler reports its first
back-end or fill beat (``avail``), in that order, so a unit still waiting
for the back end never holds up another unit's data or a CQE. A timeout
cancels a slot's parked segments, which then write nothing, and the slot is
freed only after its ``sent`` report.

The scheduler streams a read unit to the host as its beats arrive. The data
buffer accepts a host-side read of data word ``w`` of a slot only after ``w``
data words have been written into that slot from the back-end side since
allocation, and of a metadata word only after the back-end side wrote the
beat marked ``last``.

Host DMA storage
~~~~~~~~~~~~~~~~

The park keeps its per-slot lists in RAM behind ``bnv_ram_1r1w``, each
with one read and one write a cycle, and only one-bit flags in flops.

.. list-table::
   :header-rows: 1

   * - RAM
     - Word
     - Read by
     - Written by
   * - ``u_park.u_store``, 256 x 112
     - Parked segment
     - Drain read
     - Commit
   * - ``u_park.u_next``, 256 x 8
     - Entry that follows in its slot's list
     - Drain read
     - Commit to a list that is not empty
   * - ``u_park.u_tail``, 128 x 8
     - Last entry of the slot's list
     - A segment moving into the commit stage
     - Every commit
   * - ``u_park.u_head``, 128 x 8
     - First entry of the slot's list
     - The drain engine as it takes a slot from the ready queue
     - Commit to an empty list
   * - ``u_rd.u_tag_info``, 128 x 11
     - Kind and return buffer base of a read tag
     - The R beat, as it is registered
     - Read issue
   * - ``u_rd.u_tag_beat``, 128 x 4
     - Beats of the read received so far
     - The R beat, as it is registered
     - The registered R beat

A slot-to-host segment is taken into a two-entry input queue together with
a park entry, which is allocated as the segment is accepted, so the queue
counts against the 256 entries of the park. The segment then moves into the
commit stage, reading the tail of its slot on the way, and is committed
there: it is written into ``u_store``, becomes the slot's tail, and is
linked behind the old tail, or becomes the head of an empty list. A commit
yields to a push of the ready queue by an avail or cancel event, as the
ready queue takes one slot a cycle. The avail, cancel and free pulses are
registered once, all three in the same cycle, so their order among
themselves and against the segments of a slot is kept.

A segment counts as parked from the cycle in which it is accepted. An avail
or cancel event therefore queues a slot whose list is still empty when one
of its segments is in the input queue or the commit stage (the three slots
there are compared with the event's slot), so slots leave in the order of
their pulses. The input queue is two registers rather than a FIFO for that
reason. A segment that arrives after its slot's avail reaches the write
queue two cycles later than with the lists in flops (input queue and
commit stage), and a segment parked before the avail one cycle later (the
registered event).

The drain engine stays on one slot until its list is empty and no segment
of the slot is on its way in, and keeps the entry that it reads next in a
register, so it reads ``u_head`` once when it takes the slot and then
follows ``u_next``, one entry a cycle. A flag per entry (``linked_r``) is
set when a successor is linked behind the entry, so the engine knows the
last entry without comparing it with the tail.

Every RAM returns the old word when a read meets a write to the same word,
so each reader handles that case itself:

- A segment that reads its tail in the cycle in which the segment ahead of
  it commits to the same slot takes that segment's entry from a register.
- The tail read and its bypass flag are loaded with the segment and held
  while the commit waits, which is safe because the commit stage is the
  only writer of ``u_tail``.
- When a commit links behind the entry that the engine reads last in the
  same cycle, commits to the slot that the engine is on while its list is
  empty, or starts the list of the slot that the engine takes from the
  ready queue in that cycle, the engine takes the committed entry directly.
- Apart from that case ``u_head`` is written at least one cycle before its
  slot leaves the ready queue, and ``u_next`` of an entry at least one
  cycle before the engine finds that entry linked, so neither read needs a
  bypass.
- A drain read in the cycle of a cancel pulse, or of the registered cancel,
  is bucketed, as the cancel flag is set only a cycle after the registered
  event.
- An R beat takes the beat count from a register when the beat ahead of
  it belongs to the same tag. A per-tag flag set at issue makes the first
  beat of a read count from zero, so ``u_tag_beat`` has one writer. The
  kind and base are read without a bypass, because a beat in the cycle of
  its tag's issue comes before the AR handshake and is stale.

Reset and ``ctrl.clear`` write no RAM, because no word is read before it
is written: a head only after its list was started, a tail only while its
list is not empty, a next word only after its entry was linked and a tag
word only after its issue. A simulation mirror of the old flops checks every
word used (``a_tail_word``, ``a_drain_word``, ``a_drain_last`` and
``a_tag_word``).

Completion ordering
~~~~~~~~~~~~~~~~~~~

The scheduler reports ``done`` for a command only after every unit has its
back-end response (or fill), every ``sent`` event has arrived and every mark
has been acknowledged. The completion engine's CQE and MSI-X writes enter the
DMA engine's posted-write queue after those data writes have been issued, on
the one host write ID.

Scheduler command contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~

``bnv_sched_ctl`` keeps the command being split in flops: its unit count
(one up for each unit into the ring, one down for each of its units that
ends) and its first error. When the split ends with units still out, the
count and status go into the end RAM, and later unit ends of that context
are counted in RAM by ``bnv_sched_count``. Per context only one-bit flags
stay in flops (live, started, error, cancelled, end queued, fin word
written), each set or cleared at one or two indices a cycle.

.. list-table::
   :header-rows: 1

   * - RAM
     - Word
     - Written
     - Read
   * - ``u_count.u_info_ram``
     - 256 x 24: tag, SQID, SQ epoch
     - when the command is taken
     - by the counting pipeline, or by an Abort lookup in its first cycle
   * - ``u_count.u_end_ram``
     - 256 x 22: units left at the end of the split, status
     - when the split ends with units left
     - by the counting pipeline
   * - ``u_count.u_fin_ram``
     - 256 x 22: units ended since the split, status
     - by the counting pipeline
     - by the counting pipeline
   * - ``u_count.u_end_fifo``
     - 256 x 33: context, tag, final status
     - when the last unit is counted
     - when ``o_done`` takes the next end

Unit ends from the slot side and from the ring head each wait in a
two-entry FIFO. In each cycle the ends of the current context go to its
flops, and one end of another context (or both, when they are for one
context) goes to the RAMs. The pipeline reads the three words in its first
cycle and writes the fin word in its second. A word written in one cycle is
read again in the next through a bypass register, because the RAM returns
the old word when a read meets a write. The fin word counts from zero and
starts from the end word's status the first time it is written after a
take, which a flag per context records, so no RAM is cleared at reset or
at ``ctrl.clear``. The end FIFO holds one entry per live context and
never fills, so counting never waits for ``o_done``. A command that ends
with no unit left when its split ends goes through a two-entry FIFO of its
own. ``o_done`` is loaded from the two FIFOs in turn, one end every two
cycles as before. A command's last unit may end its split, so the splitter
offers it to the ring only while that two-entry FIFO has room, and the
unit is counted in the cycle the ring takes it.

An Abort compares its tag with the 256 context tags in flops
(``bnv_sched_cam``), which is the one search over all contexts. Tags are
unique among live contexts. An SQ deletion compares nothing: each SQ has a
4-bit epoch that a deletion advances, and a context records its SQ's epoch
when it is taken. A context whose epoch is behind, and that is neither
started nor cancelled, counts as cancelled by the deletion wherever the
scheduler looks: at the splitter, at the ring head (a unit carries its
SQID and epoch), at the end of its count and in an Abort lookup. Because
started and cancelled never clear during a context's life and every bind
checks the epoch, this gives the same result as marking every context at
the deletion. An SQ is enabled again only after every command of it has
completed, and a deletion of an SQ not enabled since its last one leaves
the epoch alone, so an epoch cannot wrap onto a live context.

``bnv_sched_rsp`` keeps the first error of each slot's unit in
``bnv_sched_slot_status``, a packed array in flops with one write port per
status source, and the tag of each slot's unit in a 128 x 12 RAM for the
release trace.

Completion engine state
~~~~~~~~~~~~~~~~~~~~~~~

The completion engine keeps its per-queue fields in RAM behind
``bnv_ram_1r1w`` and only one-bit flags in flops. Each RAM has one read and
one write port, and each field is read by as many paths as there are RAM
copies of it.

.. list-table::
   :header-rows: 1

   * - RAM
     - Word
     - Read by
     - Written by
   * - ``u_cq_state.u_cq``, 129 x 94
     - Base address, SIZE, IV, IEN, tail, phase
     - CQE lookup, CQ table reads and writes
     - Tail advance, CQ table writes
   * - ``u_cq_state.u_view``, 129 x 32
     - SIZE and tail (a copy of ``u_cq``)
     - Head doorbells and reservations
     - Every write of ``u_cq``
   * - ``u_cq_state.u_ptr``, 129 x 32
     - Head and free count
     - Head doorbells and reservations
     - Head doorbells and reservations
   * - ``u_cq_state.u_map``, 129 x 8
     - CQ of each SQ
     - Completion stage A
     - SQ table writes (snooped)
   * - ``u_cqe_build.u_sqhead``, 129 x 16
     - SQ head
     - Completion stage A
     - ``sqhead`` reports

A completion reads ``u_map`` and ``u_sqhead`` as it is taken, and reads
its CQ's word from ``u_cq`` as it moves into the state stage. The state
stage computes the next tail and phase and writes the word back as the
entry leaves, so a CQ's word is read and written once for each CQE. The
register file returns the old word when a read and a write meet on one
address, so every reader compares its address with the last write and
takes that write's data instead. A reader that is held keeps its word in a
register and replaces it whenever a write hits its address. Consecutive
CQEs of one CQ therefore go through at one a cycle. A CQ table write from
firmware is a read-modify-write of ``u_cq`` over two cycles, which takes
the read port in the first and the write port in the second. Both stall
the CQE pipeline for that cycle, because firmware writes are rare and the
configuration bus has no ready.

Reset and ``ctrl.clear`` write no RAM. Per-CQ flags in flops mark the
fields that hold no value yet: ``attr_set_r`` (SIZE, IV and IEN read as
0 until written), ``tail_set_r`` (tail 0 and phase 1 until the first CQE
after enable or clear), ``fresh_r`` (head 0 and a free count of SIZE until
the first doorbell or reservation) and ``map_set_r`` (CQ 0 until the SQ
table entry is written). The enable bits also stay in flops, because the
state stage, the doorbell check and the reservations each read them. In
``bnv_cqe_build`` a per-SQ flag does the same for ``u_sqhead``:
``head_set_r`` gives head 0 until the SQ's first ``sqhead`` report after
reset, clear or the rise of its ``i_sq_enabled`` bit, and stage A reads it
beside the RAM.

The coalescing block keeps each vector's count (``u_count``, 129 x 8) and
timer stamp (``u_stamp``, 129 x 11) in RAM. The CQE build stage gives the
vector of the entry that it will offer in the next cycle, so the count is
read a cycle ahead, and the timer sweep reads the stamp of the vector that
it checks next. Each reader takes a write made in the cycle of its read
from a register. Both fields hold a value only while the vector's pending
bit is set, so firing and ``ctrl.clear`` write no RAM. Both RAMs are below
the size at which the wrapper uses a macro (4,096 bits), so they are flops
with one read mux each. The pending and fire bits stay in flops, because
the sweep and the CQE path read the pending bits of two vectors in one
cycle and the MSI-X block reads every fire bit in each cycle.

Exceptions
~~~~~~~~~~

Each unit reports one-cycle event pulses in an ``exc_evt_t``. The top level
ORs them into the exception path. The scheduler arms a per-slot watchdog when
a back-end request is issued, and for the shutdown's drain flush when the
tracker answers it, and disarms it on the response. A timeout is
answered by completing the unit with Internal Error and fencing the slot
until the late response arrives or firmware releases it.

A host write error has no command to report it, so the DMA engine's write
side keeps a ring of 1,024 entries beside its outstanding-burst count. Each
AW handshake writes the burst's kind and source (the data address, or the
CQ number, SQID and CID of a CQE, or the vector of a message) at the issue
pointer, and each B response reads the entry at the return pointer. The
single write ID keeps the B responses in AW order, so no search is needed.
The entry travels beside the ``host_wr_err`` pulse into the exception path's
error log record.

Bitmap DRAM writes
~~~~~~~~~~~~~~~~~~

The tracker's DRAM master (``bnv_trk_dram``) keeps every bitmap line write
in a 16-entry ring until it lands. The addresses sit in flops, because the
cache compares every line read with them, and the line data sits in a
16 by 256-bit RAM. Three pointers divide the ring: ``head_r`` (oldest write
not landed), ``send_r`` (next write to put on AW and W) and ``tail_r`` (next
free entry). All writes use AXI ID 0, so their B responses return in send
order. A 16-entry FIFO (``u_sent``) keeps the index of every entry sent, and
each B response with ID 0 belongs to the entry at its head, which outside a
rewind is ``head_r``. A B response with another ID, or one that comes while
no sent entry waits for a response, retires nothing and is dropped with a
stale pulse, so a write lands only by its own response. The RAM is read at the next
entry to send, and an entry becomes sendable a cycle after it is written,
because the RAM returns the old word when one address is written and read
in the same cycle. This adds one cycle to a mark's write.

An OKAY response retires the head entry and advances ``o_b_count``, which
the cache's answer queue compares with each mark's sequence number. An
error response on the head starts a rewind: no new entry is offered, an
entry whose AWVALID or WVALID is already up finishes its handshakes
(``offered_r``, ``aw_sent_r``, ``w_sent_r``), the B responses of the entries
already sent are counted off, and then ``send_r`` returns to ``head_r``, so
the failed write and all writes behind it go out again in their first order.
Every error response, also one counted off in a rewind, adds one to the
failure count of its own entry (``fails_r``). An entry that fails with its
count at ``RETRIES`` (4) is given up. At the head this happens at once. In a
rewind the entry is marked spent instead, the send pointer steps over it in
later passes, and it is given up when it reaches the head, with BREADY held
low for that cycle because the next response belongs to a later entry. A
write given up retires as landed, sets the fatal flag, reports the write,
and places its address in one of ``FAIL_LINES`` (4) failed-line registers,
or sets a flag that fails every read once they are full. The registers and
the flag are read by firmware through the tracker's register block. A line read whose
address matches a failed line has a bit set for its read ID, and its R beat
enters the read slice with the error flag set, so the cache sees a failed
fill. An OKAY response of a later write of the line clears the register.

While an entry is in the ring, ``o_query_pending`` stays high for its
address, so the cache issues no read of that line during the retries.
